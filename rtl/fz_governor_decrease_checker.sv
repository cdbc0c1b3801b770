// Governor pause and resume checker

`ifndef SYNTHESIS

module fz_governor_decrease_checker
  import fz_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               gov_budget_pending,
  input logic               pause_apply,
  input logic               paused_apply,
  input logic               resume_apply,
  input logic [STREAMS-1:0] pause_pick_q,
  input logic [STREAMS-1:0] paused_pick_q,
  input logic [STREAMS-1:0] resume_pick_q
);

  // Pause only while a decrease is pending and resume only after it
  a_pause_pending: assert property (@(posedge clk) disable iff (!rst_n)
    pause_apply |-> gov_budget_pending);
  a_resume_not_pending: assert property (@(posedge clk) disable iff (!rst_n)
    resume_apply |-> !gov_budget_pending);
  a_one_move: assert property (@(posedge clk) disable iff (!rst_n)
    !(pause_apply && resume_apply));

  // One stream per pick
  a_pause_pick_one: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(pause_pick_q));
  a_paused_pick_one: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(paused_pick_q));
  a_resume_pick_one: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(resume_pick_q));

endmodule

bind fz_governor_decrease fz_governor_decrease_checker u_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .gov_budget_pending(gov_budget_pending),
  .pause_apply       (pause_apply),
  .paused_apply      (paused_apply),
  .resume_apply      (resume_apply),
  .pause_pick_q      (pause_pick_q),
  .paused_pick_q     (paused_pick_q),
  .resume_pick_q     (resume_pick_q)
);

`endif
