// LZ round trip checker

`ifndef SYNTHESIS

module fz_lz_roundtrip_checker #(
  parameter int unsigned MESSAGE_W = 96,
  parameter int unsigned CYCLE_W = 6,
  parameter int unsigned BOUND = 40
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [MESSAGE_W-1:0] message,
  input logic [MESSAGE_W-1:0] decoded_q,
  input logic                 done_q,
  input logic [CYCLE_W-1:0]   cycle_q
);

  // The decoded bytes equal the message, and decoding ends within the bound
  a_round_trip: assert property (@(posedge clk) disable iff (!rst_n)
    done_q |-> (decoded_q == message));
  a_bound: assert property (@(posedge clk) disable iff (!rst_n)
    (cycle_q == CYCLE_W'(BOUND)) |-> done_q);

endmodule

bind fz_lz_roundtrip_formal fz_lz_roundtrip_checker #(
  .MESSAGE_W(MESSAGE_W),
  .CYCLE_W  (CYCLE_W),
  .BOUND    (BOUND)
) u_checker (
  .clk      (clk),
  .rst_n    (rst_n),
  .message  (message),
  .decoded_q(decoded_q),
  .done_q   (done_q),
  .cycle_q  (cycle_q)
);

`endif
