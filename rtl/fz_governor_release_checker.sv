// Governor release checker

`ifndef SYNTHESIS

module fz_governor_release_checker
  import fz_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                release_valid,
  input logic [STREAM_W-1:0] release_stream,
  input logic [STREAMS-1:0]  release_onehot,
  input logic                release_charged,
  input logic                release_pausing,
  input logic                release_by_clear_q,
  input logic [STREAMS-1:0]  gov_error,
  input logic [STREAMS-1:0]  gov_held
);

  // The released stream's one-hot matches its number
  a_release_onehot: assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> (release_onehot == (STREAMS'(1) << release_stream)));

  // A released stream is charged or pausing, never both
  a_release_class: assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> !(release_charged && release_pausing));

  // A release by a state word write finds its stream still in error and held
  a_clear_held: assert property (@(posedge clk) disable iff (!rst_n)
    release_valid && release_by_clear_q |-> gov_error[release_stream] && gov_held[release_stream]);

endmodule

bind fz_governor_release fz_governor_release_checker u_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .release_valid        (release_valid),
  .release_stream       (release_stream),
  .release_onehot       (release_onehot),
  .release_charged      (release_charged),
  .release_pausing      (release_pausing),
  .release_by_clear_q   (release_by_clear_q),
  .gov_error            (gov_error),
  .gov_held             (gov_held)
);

`endif
