// Port bridge ingress merge and dispatch

module fz_port_merge
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Checked packets from the test port
    input  logic                            axi_merge_valid,
    output logic                            merge_axi_ready,
    input  logic               [FLIT_W-1:0] axi_merge_data,
    input  logic                            axi_merge_head,
    input  logic                            axi_merge_tail,
    input  fz_ingress_errors_t              axi_merge_errors,

    // Checked packets from the TAP
    input  logic                            tap_merge_valid,
    output logic                            merge_tap_ready,
    input  logic               [FLIT_W-1:0] tap_merge_data,
    input  logic                            tap_merge_head,
    input  logic                            tap_merge_tail,
    input  fz_ingress_errors_t              tap_merge_errors,

    // Egress room for read responses
    input  logic [$clog2(EGRESS_WORDS+1)-1:0] egress_merge_room,
    output logic                              merge_egress_reserve,
    output logic [                       3:0] merge_egress_reserve_words,

    // Stream commands and scan data
    output logic              bridge_stream_valid,
    input  logic              stream_bridge_ready,
    output logic [FLIT_W-1:0] bridge_stream_data,
    output logic              bridge_stream_head,
    output logic              bridge_stream_tail,

    // Register accesses to the injector
    output logic              bridge_inject_valid,
    input  logic              inject_bridge_ready,
    output logic [FLIT_W-1:0] bridge_inject_data,
    output logic              bridge_inject_head,
    output logic              bridge_inject_tail,

    output fz_ingress_errors_t bridge_regs_errors
);

  localparam int unsigned SOURCE_AXI = 0;
  localparam int unsigned SOURCE_TAP = 1;
  localparam int unsigned SOURCES = 2;
  localparam int unsigned ROOM_W = $clog2(EGRESS_WORDS + 1);

  logic               [SOURCES-1:0] request;
  logic               [SOURCES-1:0] grant;
  logic                             busy_q;
  logic                             owner_q;
  logic                             to_stream_q;
  logic                             select;

  logic                             select_valid;
  logic               [ FLIT_W-1:0] select_data;
  logic                             select_head;
  logic                             select_tail;
  // Only the class and read count of a header are used here
  /* verilator lint_off UNUSEDSIGNAL */
  fz_header_t                       select_header;
  fz_ucast_addr_t                   select_address;
  fz_reg_field_t                    select_field;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             to_stream;
  logic                             read_head;
  logic                             room_ok;
  logic                             stream_load_ok;
  logic                             inject_load_ok;
  logic                             transfer;

  logic                             stream_valid_q;
  logic               [ FLIT_W-1:0] stream_data_q;
  logic                             stream_head_q;
  logic                             stream_tail_q;
  logic                             inject_valid_q;
  logic               [ FLIT_W-1:0] inject_data_q;
  logic                             inject_head_q;
  logic                             inject_tail_q;

  fz_ingress_errors_t               tap_errors_pending_q;
  fz_ingress_errors_t               tap_errors_all;
  fz_ingress_errors_t               errors_q;

  // Arbitrate whole packets between the two sources
  assign request[SOURCE_AXI] = !busy_q && axi_merge_valid && axi_merge_head;
  assign request[SOURCE_TAP] = !busy_q && tap_merge_valid && tap_merge_head;

  fz_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(transfer && !busy_q),
      .grant  (grant)
  );

  assign select = busy_q ? owner_q : grant[SOURCE_TAP];

  always_comb begin
    if (select) begin
      select_valid = busy_q ? tap_merge_valid : request[SOURCE_TAP];
      select_data  = tap_merge_data;
      select_head  = tap_merge_head;
      select_tail  = tap_merge_tail;
    end else begin
      select_valid = busy_q ? axi_merge_valid : request[SOURCE_AXI];
      select_data  = axi_merge_data;
      select_head  = axi_merge_head;
      select_tail  = axi_merge_tail;
    end
  end

  // Route by class and hold reads until their response has room
  assign select_header = fz_header_t'(select_data);
  assign select_address = fz_ucast_addr_t'(select_header.addressing);
  assign select_field = fz_reg_field_t'(select_address.field);
  assign to_stream = select_head ?
      (select_header.pkt_class inside {CLASS_STREAM, CLASS_SCAN}) : to_stream_q;
  assign read_head = select_head && (select_header.pkt_class == CLASS_UC_READ);

  // A read response is its header and count + 1 words
  assign merge_egress_reserve_words = {1'b0, select_field.count} + 4'd2;
  assign room_ok = !read_head || (egress_merge_room >= ROOM_W'(merge_egress_reserve_words));

  assign stream_load_ok = !stream_valid_q || stream_bridge_ready;
  assign inject_load_ok = !inject_valid_q || inject_bridge_ready;
  assign transfer = select_valid && room_ok && (to_stream ? stream_load_ok : inject_load_ok);

  assign merge_axi_ready = transfer && !select;
  assign merge_tap_ready = transfer && select;
  assign merge_egress_reserve = transfer && read_head;

  // Hold the owner until the tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      owner_q <= 1'b0;
      to_stream_q <= 1'b0;
    end else if (transfer) begin
      busy_q <= !select_tail;
      owner_q <= select;
      to_stream_q <= to_stream;
    end
  end

  // Output registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_q <= 1'b0;
      inject_valid_q <= 1'b0;
    end else begin
      if (stream_load_ok) begin
        stream_valid_q <= transfer && to_stream;
      end
      if (inject_load_ok) begin
        inject_valid_q <= transfer && !to_stream;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (transfer && to_stream) begin
      stream_data_q <= select_data;
      stream_head_q <= select_head;
      stream_tail_q <= select_tail;
    end
    if (transfer && !to_stream) begin
      inject_data_q <= select_data;
      inject_head_q <= select_head;
      inject_tail_q <= select_tail;
    end
  end

  assign bridge_stream_valid = stream_valid_q;
  assign bridge_stream_data = stream_data_q;
  assign bridge_stream_head = stream_head_q;
  assign bridge_stream_tail = stream_tail_q;
  assign bridge_inject_valid = inject_valid_q;
  assign bridge_inject_data = inject_data_q;
  assign bridge_inject_head = inject_head_q;
  assign bridge_inject_tail = inject_tail_q;

  // Merge error pulses. A TAP cause that meets the same test port cause waits
  // one cycle, because each cause is a single pulse bit.
  assign tap_errors_all = tap_errors_pending_q | tap_merge_errors;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_errors_pending_q <= '0;
      errors_q <= '0;
    end else begin
      tap_errors_pending_q <= tap_errors_all & axi_merge_errors;
      errors_q <= axi_merge_errors | tap_errors_all;
    end
  end

  assign bridge_regs_errors = errors_q;

endmodule
