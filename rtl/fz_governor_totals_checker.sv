// Governor totals checker

`ifndef SYNTHESIS

module fz_governor_totals_checker
  import fz_pkg::*;
(
  input logic                             clk,
  input logic                             rst_n,
  input logic [BUDGET_W:0]                charged_q,
  input logic [BUDGET_W:0]                pausing_q,
  input logic [BUDGET_W:0]                total_q,
  input logic [BUDGET_W-1:0]              live_q,
  input logic [BUDGET_W-1:0]              target_q,
  input logic                             budget_pending_q,
  input logic [STREAMS-1:0]               weight_ok_q,
  input logic [STREAMS-1:0][BUDGET_W-1:0] gov_weight,
  input logic                             pause_apply,
  input logic                             resume_apply,
  input logic                             admit_valid
);

  // Admitted and pausing totals within the live budget, and the total their sum
  a_total_width: assert property (@(posedge clk) disable iff (!rst_n)
    32'(charged_q) + 32'(pausing_q) <= 32'(live_q));
  a_total_sum: assert property (@(posedge clk) disable iff (!rst_n)
    32'(total_q) == 32'(charged_q) + 32'(pausing_q));

  // Registered compares match the registers they were set from
  a_pending_registered: assert property (@(posedge clk) disable iff (!rst_n)
    budget_pending_q == (target_q < live_q));
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_weight_ok
    a_weight_ok_registered: assert property (@(posedge clk) disable iff (!rst_n)
      weight_ok_q[stream] == (gov_weight[stream] <= live_q));
  end

  // At most one of a pause, a resume and an admission per cycle, which the total selects
  // rely on
  a_one_change: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({pause_apply, resume_apply, admit_valid}));

endmodule

bind fz_governor_totals fz_governor_totals_checker u_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .charged_q       (charged_q),
  .pausing_q       (pausing_q),
  .total_q         (total_q),
  .live_q          (live_q),
  .target_q        (target_q),
  .budget_pending_q(budget_pending_q),
  .weight_ok_q     (weight_ok_q),
  .gov_weight      (gov_weight),
  .pause_apply     (pause_apply),
  .resume_apply    (resume_apply),
  .admit_valid     (admit_valid)
);

`endif
