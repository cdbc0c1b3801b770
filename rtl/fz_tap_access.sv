// TAP register access crossing

module fz_tap_access
  import fz_pkg::*;
(
    // Test clock side
    input  logic                   tck,
    input  logic                   tap_rst_n,
    input  logic                   rst_tck_n,
    input  logic                   core_ready_tck,
    input  logic                   dr_access_start,
    // The start bit has been decoded already
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_tap_access_update_t  dr_access_update,
    /* verilator lint_on UNUSEDSIGNAL */
    output fz_tap_access_capture_t access_dr_capture,


    // Core clock side
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tap_ready_clk,
    output fz_reg_req_t tap_regs_req,
    input  fz_reg_rsp_t regs_tap_rsp
);

  localparam int unsigned REQUEST_W = 1 + APB_ADDR_W + 32;
  localparam int unsigned RESPONSE_W = 1 + 32;
  localparam int unsigned CROSSING_DEPTH = 2;

  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } access_request_t;

  typedef struct packed {
    logic        error;
    logic [31:0] rdata;
  } access_response_t;

  // Test clock side
  logic                              busy_q;
  logic                              error_q;
  logic                              write_q;
  logic             [APB_ADDR_W-1:0] addr_q;
  logic             [          31:0] rdata_q;
  logic                              request_push;
  logic                              request_room;
  access_request_t                   request_in;
  logic                              response_valid;
  access_response_t                  response_out;
  logic             [RESPONSE_W-1:0] response_out_bits;
  logic                              accept;

  // Core clock side
  logic                              request_valid;
  logic                              request_pop;
  access_request_t                   request_out;
  logic             [ REQUEST_W-1:0] request_out_bits;
  logic                              pending_q;
  logic                              orphan_q;
  fz_reg_req_t                       regs_req_q;
  logic                              response_push;
  logic                              response_room;
  access_response_t                  response_in;

  // Take a new access only when idle. With the core in reset it ends at once
  // with the error status and nothing is sent.
  assign accept = dr_access_start && !busy_q;
  assign request_push = accept && core_ready_tck && request_room;
  assign request_in.write = dr_access_update.write;
  assign request_in.addr = dr_access_update.addr;
  assign request_in.wdata = dr_access_update.wdata;

  always_ff @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      busy_q  <= 1'b0;
      error_q <= 1'b0;
      write_q <= 1'b0;
      addr_q  <= '0;
      rdata_q <= '0;
    end else if (accept) begin
      busy_q  <= request_push;
      error_q <= !request_push;
      write_q <= dr_access_update.write;
      addr_q  <= dr_access_update.addr;
      rdata_q <= '0;
    end else if (busy_q && !core_ready_tck) begin
      busy_q  <= 1'b0;
      error_q <= 1'b1;
    end else if (busy_q && response_valid) begin
      busy_q  <= 1'b0;
      error_q <= response_out.error;
      rdata_q <= (write_q || response_out.error) ? '0 : response_out.rdata;
    end
  end

  assign access_dr_capture.error = error_q;
  assign access_dr_capture.busy  = busy_q;
  assign access_dr_capture.write = write_q;
  assign access_dr_capture.addr  = addr_q;
  assign access_dr_capture.rdata = rdata_q;

  // Requests to the core clock
  fz_async_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(CROSSING_DEPTH)
  ) u_request_fifo (
      .wr_clk       (tck),
      .wr_rst_n     (tap_rst_n),
      .wr_peer_rst_n(rst_tck_n),
      .wr_valid     (request_push),
      .wr_ready     (request_room),
      .wr_data      (request_in),
      .rd_clk       (clk),
      .rd_rst_n     (rst_n),
      .rd_peer_rst_n(tap_rst_n),
      .rd_valid     (request_valid),
      .rd_ready     (request_pop),
      .rd_data      (request_out_bits)
  );

  assign request_out = access_request_t'(request_out_bits);

  // Hold one request on the register port until it is answered. A TAP reset
  // cannot withdraw it, so its answer is thrown away instead.
  assign request_pop = request_valid && !pending_q && tap_ready_clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= 1'b0;
      orphan_q   <= 1'b0;
      regs_req_q <= '0;
    end else begin
      if (request_pop) begin
        pending_q <= 1'b1;
        regs_req_q.valid <= 1'b1;
        regs_req_q.write <= request_out.write;
        regs_req_q.addr <= request_out.addr;
        regs_req_q.wdata <= request_out.wdata;
      end else if (pending_q && regs_tap_rsp.ready) begin
        pending_q <= 1'b0;
        regs_req_q.valid <= 1'b0;
      end

      if (request_pop || (pending_q && regs_tap_rsp.ready)) begin
        orphan_q <= 1'b0;
      end else if (pending_q && !tap_ready_clk) begin
        orphan_q <= 1'b1;
      end
    end
  end

  assign tap_regs_req = regs_req_q;

  // Answers to the test clock
  assign response_push = pending_q && regs_tap_rsp.ready && !orphan_q && tap_ready_clk &&
                         response_room;
  assign response_in.error = regs_tap_rsp.error;
  assign response_in.rdata = regs_tap_rsp.rdata;

  fz_async_fifo #(
      .WIDTH(RESPONSE_W),
      .DEPTH(CROSSING_DEPTH)
  ) u_response_fifo (
      .wr_clk       (clk),
      .wr_rst_n     (rst_n),
      .wr_peer_rst_n(tap_rst_n),
      .wr_valid     (response_push),
      .wr_ready     (response_room),
      .wr_data      (response_in),
      .rd_clk       (tck),
      .rd_rst_n     (tap_rst_n),
      .rd_peer_rst_n(rst_tck_n),
      .rd_valid     (response_valid),
      .rd_ready     (1'b1),
      .rd_data      (response_out_bits)
  );

  assign response_out = access_response_t'(response_out_bits);

endmodule
