// Governor completion timeout checker

`ifndef SYNTHESIS

module fz_governor_timeout_checker
  import fz_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic [STREAMS-1:0]  gov_admitted,
  input logic [STREAMS-1:0]  gov_pausing,
  input logic [STREAMS-1:0]  gov_end_injected,
  input logic                timeout_valid,
  input logic [STREAM_W-1:0] timeout_stream,
  input logic                timeout_pausing,
  input logic [STREAMS-1:0]  scan_onehot_q
);

  // A timeout decided from the registered state meets the stream in that state
  a_timeout_state: assert property (@(posedge clk) disable iff (!rst_n)
    timeout_valid |-> ((gov_admitted[timeout_stream] && gov_end_injected[timeout_stream])
                       || gov_pausing[timeout_stream])
                      && (timeout_pausing == gov_pausing[timeout_stream]));

  // The timed-out stream's one-hot matches its number
  a_timeout_onehot: assert property (@(posedge clk) disable iff (!rst_n)
    timeout_valid |-> (scan_onehot_q == (STREAMS'(1) << timeout_stream)));

endmodule

bind fz_governor_timeout fz_governor_timeout_checker u_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .gov_admitted    (gov_admitted),
  .gov_pausing     (gov_pausing),
  .gov_end_injected(gov_end_injected),
  .timeout_valid   (timeout_valid),
  .timeout_stream  (timeout_stream),
  .timeout_pausing (timeout_pausing),
  .scan_onehot_q   (scan_onehot_q)
);

`endif
