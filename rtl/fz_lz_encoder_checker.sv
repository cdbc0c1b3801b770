// LZ encoder checker

`ifndef SYNTHESIS

module fz_lz_encoder_checker #(
    parameter int unsigned WINDOW = 256
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic              in_last,
    input logic              token_valid,
    input logic              token_ready,
    input logic [      22:0] fifo_out,
    input logic              step,
    input logic              fifo_in_ready,
    input logic [       1:0] input_state_q,
    input logic [       1:0] parse_state_q,
    input logic [       1:0] offset_q,
    input logic [WINDOW-1:0] here_q,
    input logic [       5:0] here_length_q,
    input logic [       5:0] later_length_q,
    input logic [       6:0] pending_q
);

  // Bytes are taken only while a session is open, and tokens hold until taken
  a_ready_run :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> (input_state_q == 2'd0));
  a_token_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_valid && !token_ready |=> token_valid && $stable(
      fifo_out
  ));

  // The pipeline steps only with room for a token at its end
  a_step_room :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> fifo_in_ready);

  // Match lengths stay within the format, and a long token start is alive
  a_here_length :
  assert property (@(posedge clk) disable iff (!rst_n) here_length_q <= 6'd34);
  a_later_length :
  assert property (@(posedge clk) disable iff (!rst_n) later_length_q <= 6'd34);
  a_long_alive :
  assert property (@(posedge clk) disable iff (!rst_n)
    (parse_state_q == 2'd0) && (offset_q == 2'd3) |-> (here_q != '0) && (here_length_q >= 6'd3));

  // Bytes waiting for a token never exceed a match and its lazy look-ahead
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q <= 7'd37);

endmodule

bind fz_lz_encoder fz_lz_encoder_checker #(
    .WINDOW(WINDOW)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_last       (in_last),
    .token_valid   (token_valid),
    .token_ready   (token_ready),
    .fifo_out      (fifo_out),
    .step          (step),
    .fifo_in_ready (fifo_in_ready),
    .input_state_q (input_state_q),
    .parse_state_q (parse_state_q),
    .offset_q      (offset_q),
    .here_q        (here_q),
    .here_length_q (here_length_q),
    .later_length_q(later_length_q),
    .pending_q     (pending_q)
);

`endif
