// Governor checker

`ifndef SYNTHESIS

module fz_governor_checker
  import fz_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input fz_ctrl_status_t       ctrl_regs_status,
  input logic [BUDGET_W:0]     charged_q,
  input logic                  resume_apply,
  input logic                  admit_hold,
  input logic                  admit_valid,
  input logic [NUM_TILES-1:0]  admit_set,
  input logic [NUM_TILES-1:0]  tiles_busy,
  input logic                  stream_gov_open_valid,
  input logic [STREAM_W:0]     weight_queue_count,
  input logic                  weight_queue_ready,
  input logic                  weight_valid,
  input logic [STREAM_W-1:0]   weight_stream,
  input logic [STREAMS-1:0]    queued,
  input logic [STREAMS-1:0]    listed_q,
  input logic [STREAM_W-1:0]   admit_stream,
  input logic [STREAMS-1:0]    age_admit_pick,
  input logic [STREAMS-1:0]    admit_age_candidate,
  input logic                  dist_gov_repair_done,
  input fz_reg_req_t           regs_gov_req,
  input fz_reg_rsp_t           gov_regs_rsp
);

  // Power invariant: admitted and pausing totals within the live budget every cycle
  // Skip the first clock edge: a start with the reset already low gives the flops
  // no reset event before it. Testbench code, so the start value is declared.
  logic started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_budget: assert property (@(posedge clk) disable iff (!rst_n) started_q |->
    32'(ctrl_regs_status.admitted_weight) + 32'(ctrl_regs_status.pausing_weight)
      <= 32'(ctrl_regs_status.live_budget));

  // Resume before any admission
  a_no_admit_with_resume: assert property (@(posedge clk) disable iff (!rst_n)
    resume_apply |-> !admit_valid);

  // Admission only when allowed, and only onto free tiles
  a_admit_hold: assert property (@(posedge clk) disable iff (!rst_n)
    admit_valid |-> !admit_hold && dist_gov_repair_done);
  a_admit_disjoint: assert property (@(posedge clk) disable iff (!rst_n)
    admit_valid |-> ((admit_set & tiles_busy) == '0));

  // No admission before repair-done, so nothing is charged then
  a_nothing_before_repair: assert property (@(posedge clk) disable iff (!rst_n)
    !dist_gov_repair_done |-> (charged_q == '0));

  // Weight queue takes every OPEN, from the first cycle after reset on
  a_weight_queue: assert property (@(posedge clk) disable iff (!rst_n)
    stream_gov_open_valid |-> weight_queue_count < (STREAM_W + 1)'(STREAMS));
  a_weight_queue_ready: assert property (@(posedge clk) disable iff (!rst_n)
    stream_gov_open_valid |-> weight_queue_ready);

  // Weights go to queued streams not yet listed, and only listed streams are admitted
  a_weight_queued: assert property (@(posedge clk) disable iff (!rst_n)
    weight_valid |-> queued[weight_stream] && !listed_q[weight_stream]);
  a_admit_listed: assert property (@(posedge clk) disable iff (!rst_n)
    admit_valid |-> queued[admit_stream] && listed_q[admit_stream]);
  a_listed_queued: assert property (@(posedge clk) disable iff (!rst_n)
    (listed_q & ~queued) == '0);

  // One stream picked for the walk at a time
  a_pick_one: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(age_admit_pick));

  // Any candidate has an oldest one, which the walk takes as found without the age pick
  a_candidate_picked: assert property (@(posedge clk) disable iff (!rst_n)
    (admit_age_candidate != '0) == (age_admit_pick != '0));

  // Register window answers once per request
  a_tile_answer: assert property (@(posedge clk) disable iff (!rst_n)
    gov_regs_rsp.ready |=> !gov_regs_rsp.ready);
  a_tile_answer_requested: assert property (@(posedge clk) disable iff (!rst_n)
    gov_regs_rsp.ready |-> $past(regs_gov_req.valid));

endmodule

bind fz_governor fz_governor_checker u_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .ctrl_regs_status     (ctrl_regs_status),
  .charged_q            (charged_q),
  .resume_apply         (resume_apply),
  .admit_hold           (admit_hold),
  .admit_valid          (admit_valid),
  .admit_set            (admit_set),
  .tiles_busy           (tiles_busy),
  .stream_gov_open_valid(stream_gov_open_valid),
  .weight_queue_count   (weight_queue_count),
  .weight_queue_ready   (weight_queue_ready),
  .weight_valid         (weight_valid),
  .weight_stream        (weight_stream),
  .queued               (queued),
  .listed_q             (u_admit.listed_q),
  .admit_stream         (admit_stream),
  .age_admit_pick       (age_admit_pick),
  .admit_age_candidate  (admit_age_candidate),
  .dist_gov_repair_done (dist_gov_repair_done),
  .regs_gov_req         (regs_gov_req),
  .gov_regs_rsp         (gov_regs_rsp)
);

`endif
