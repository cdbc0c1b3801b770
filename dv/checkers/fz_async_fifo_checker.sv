// Dual-clock FIFO checker

module fz_async_fifo_checker #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input logic             wr_clk,
    input logic             wr_side_rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [PTR_W-1:0] wr_bin_q,
    input logic [PTR_W-1:0] wr_gray_q,
    input logic [PTR_W-1:0] rd_gray_wr_sync,
    input logic             rd_clk,
    input logic             rd_side_rst_n,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [PTR_W-1:0] rd_bin_q,
    input logic [PTR_W-1:0] rd_gray_q,
    input logic [PTR_W-1:0] wr_gray_rd_sync
);

  logic wr_out_of_reset_q;
  logic rd_out_of_reset_q;

  // Track reset per side, including pulses that fall between two edges
  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_out_of_reset_q <= 1'b0;
    end else begin
      wr_out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_out_of_reset_q <= 1'b0;
    end else begin
      rd_out_of_reset_q <= 1'b1;
    end
  end

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Gray pointers match their binary copies
  wr_gray_consistent :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) gray_to_bin(wr_gray_q) == wr_bin_q)
  else $error("fz_async_fifo: write Gray pointer out of step");

  rd_gray_consistent :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) gray_to_bin(rd_gray_q) == rd_bin_q)
  else $error("fz_async_fifo: read Gray pointer out of step");

  // One bit changes per crossing pointer step
  wr_gray_one_step :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n)
      wr_out_of_reset_q |-> $countones(wr_gray_q ^ $past(wr_gray_q)) <= 1)
  else $error("fz_async_fifo: write Gray pointer changed more than one bit");

  rd_gray_one_step :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n)
      rd_out_of_reset_q |-> $countones(rd_gray_q ^ $past(rd_gray_q)) <= 1)
  else $error("fz_async_fifo: read Gray pointer changed more than one bit");

  // Occupancy seen from each side stays within depth
  wr_no_overfill :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n)
      (wr_bin_q - gray_to_bin(rd_gray_wr_sync)) <= PTR_W'(DEPTH))
  else $error("fz_async_fifo: write side holds more than depth");

  wr_refused_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n)
      ((wr_bin_q - gray_to_bin(rd_gray_wr_sync)) == PTR_W'(DEPTH)) |-> !wr_ready)
  else $error("fz_async_fifo: write accepted while full");

  rd_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n)
      (gray_to_bin(wr_gray_rd_sync) - rd_bin_q) <= PTR_W'(DEPTH))
  else $error("fz_async_fifo: read side ahead of write side");

  rd_empty_not_valid :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n)
      (wr_gray_rd_sync == rd_gray_q) |-> !rd_valid)
  else $error("fz_async_fifo: valid while empty");

  // Head word holds until read
  rd_head_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n)
      rd_out_of_reset_q && $past(rd_valid && !rd_ready) |-> rd_valid && $stable(rd_data))
  else $error("fz_async_fifo: head word changed before read");

  // Nothing moves while a side is in reset. The first edge is skipped because a reset
  // held from time zero reaches flops started from random values only at that edge.
  wr_closed_in_reset :
  assert property (@(posedge wr_clk) !wr_side_rst_n ##1 !wr_side_rst_n |-> !wr_ready)
  else $error("fz_async_fifo: write ready during reset");

  rd_closed_in_reset :
  assert property (@(posedge rd_clk) !rd_side_rst_n ##1 !rd_side_rst_n |-> !rd_valid)
  else $error("fz_async_fifo: read valid during reset");

  write_backpressure_seen :
  cover property (@(posedge wr_clk) disable iff (!wr_side_rst_n) wr_valid && !wr_ready);

endmodule

bind fz_async_fifo fz_async_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fz_async_fifo_checker (
    .wr_clk         (wr_clk),
    .wr_side_rst_n  (wr_side_rst_n),
    .wr_valid       (wr_valid),
    .wr_ready       (wr_ready),
    .wr_bin_q       (wr_bin_q),
    .wr_gray_q      (wr_gray_q),
    .rd_gray_wr_sync(rd_gray_wr_sync),
    .rd_clk         (rd_clk),
    .rd_side_rst_n  (rd_side_rst_n),
    .rd_valid       (rd_valid),
    .rd_ready       (rd_ready),
    .rd_data        (rd_data),
    .rd_bin_q       (rd_bin_q),
    .rd_gray_q      (rd_gray_q),
    .wr_gray_rd_sync(wr_gray_rd_sync)
);
