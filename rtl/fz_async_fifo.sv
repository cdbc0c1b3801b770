// Dual-clock FIFO

module fz_async_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W = ADDR_W + 1
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_peer_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    input  logic             rd_peer_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic wr_both_rst_n;
  logic rd_both_rst_n;
  logic wr_side_rst_n;
  logic rd_side_rst_n;
  logic wr_active_q;
  logic rd_active_q;
  logic [PTR_W-1:0] wr_bin_q;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] wr_bin_next;
  logic [PTR_W-1:0] rd_bin_q;
  logic [PTR_W-1:0] rd_gray_q;
  logic [PTR_W-1:0] rd_bin_next;
  logic [PTR_W-1:0] rd_gray_wr_sync;
  logic [PTR_W-1:0] wr_gray_rd_sync;
  logic [PTR_W-1:0] full_gray;

  localparam logic [PTR_W-1:0] FULL_FLIP = PTR_W'(3) << (PTR_W - 2);
  logic push;
  logic pop;

  // A reset on either side empties the whole FIFO. Both pointers restart at zero,
  // so neither side can see a stale pointer from the other. Each side takes the
  // other side's reset on a net of its own (the peer input), so that no reset net
  // reaches the flops of both clocks.
  assign wr_both_rst_n = wr_rst_n && wr_peer_rst_n;
  assign rd_both_rst_n = rd_rst_n && rd_peer_rst_n;

  fz_reset_sync u_wr_reset_sync (
      .clk        (wr_clk),
      .async_rst_n(wr_both_rst_n),
      .sync_rst_n (wr_side_rst_n)
  );

  fz_reset_sync u_rd_reset_sync (
      .clk        (rd_clk),
      .async_rst_n(rd_both_rst_n),
      .sync_rst_n (rd_side_rst_n)
  );

  // Cross pointers in Gray code
  fz_sync #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk     (wr_clk),
      .rst_n   (wr_side_rst_n),
      .async_in(rd_gray_q),
      .sync_out(rd_gray_wr_sync)
  );

  fz_sync #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk     (rd_clk),
      .rst_n   (rd_side_rst_n),
      .async_in(wr_gray_q),
      .sync_out(wr_gray_rd_sync)
  );

  // Write side
  assign full_gray = rd_gray_wr_sync ^ FULL_FLIP;
  assign wr_ready = wr_active_q && (wr_gray_q != full_gray);
  assign push = wr_valid && wr_ready;
  assign wr_bin_next = wr_bin_q + 1'b1;

  always_ff @(posedge wr_clk) begin
    if (push) begin
      storage_q[wr_bin_q[ADDR_W-1:0]] <= wr_data;
    end
  end

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_active_q <= 1'b0;
      wr_bin_q <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_active_q <= 1'b1;
      if (push) begin
        wr_bin_q <= wr_bin_next;
        wr_gray_q <= wr_bin_next ^ (wr_bin_next >> 1);
      end
    end
  end

  // Read side
  assign rd_valid = rd_active_q && (rd_gray_q != wr_gray_rd_sync);
  assign pop = rd_valid && rd_ready;
  assign rd_bin_next = rd_bin_q + 1'b1;
  assign rd_data = storage_q[rd_bin_q[ADDR_W-1:0]];

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_active_q <= 1'b0;
      rd_bin_q <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_active_q <= 1'b1;
      if (pop) begin
        rd_bin_q <= rd_bin_next;
        rd_gray_q <= rd_bin_next ^ (rd_bin_next >> 1);
      end
    end
  end

endmodule
