// FIFO checker

module fz_fifo_checker #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [WIDTH-1:0]   out_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;
  logic out_of_reset_q;

  // Track the first edge after reset, which a short reset pulse between edges also restarts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Occupancy bounds
  if (((1 << COUNT_W) - 1) > DEPTH) begin : g_count_range
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
    else $error("fz_fifo: count %0d above depth %0d", count, DEPTH);
  end

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == COUNT_W'(DEPTH)) |-> !in_ready)
  else $error("fz_fifo: ready while full");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid)
  else $error("fz_fifo: valid while empty");

  ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && (count < COUNT_W'(DEPTH)) |-> in_ready)
  else $error("fz_fifo: not ready below depth");

  // Skip the first clock edge: a start with the reset already low gives the flops
  // no reset event before it. Testbench code, so the start value is declared.
  logic started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  closed_in_reset :
  assert property (@(posedge clk) !rst_n && started_q |-> !in_ready && !out_valid)
  else $error("fz_fifo: handshake open during reset");

  valid_unless_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count != '0) |-> out_valid)
  else $error("fz_fifo: not valid with words stored");

  // Count follows the transfers. Sampled with the reset tracker because a reset pulse
  // between two edges is not seen by every simulator's disable iff.
  count_tracks_transfers :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> count == $past(count) + COUNT_W'($past(push)) - COUNT_W'($past(pop)))
  else $error("fz_fifo: count does not follow push and pop");

  // Head word holds until popped
  head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && $past(out_valid && !out_ready) |-> out_valid && $stable(out_data))
  else $error("fz_fifo: head word changed before pop");

endmodule

bind fz_fifo fz_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fz_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
