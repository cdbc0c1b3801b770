// Governor totals and live budget

module fz_governor_totals
  import fz_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,

  // Budget register
  input  logic [BUDGET_W-1:0]              regs_gov_budget,

  // Moves of this cycle and their weights
  input  logic                             resume_apply,
  input  logic [BUDGET_W-1:0]              resume_weight,
  input  logic                             pause_apply,
  input  logic [BUDGET_W-1:0]              pause_weight,
  input  logic                             paused_apply,
  input  logic [BUDGET_W-1:0]              paused_weight,
  input  logic                             timeout_valid,
  input  logic                             timeout_pausing,
  input  logic [BUDGET_W-1:0]              timeout_weight,
  input  logic                             release_valid,
  input  logic                             release_charged,
  input  logic                             release_pausing,
  input  logic [BUDGET_W-1:0]              release_weight,
  input  logic                             admit_valid,
  input  logic [BUDGET_W-1:0]              admit_weight,

  // Stream weights, for the registered fit against the live budget
  input  logic [STREAMS-1:0]               gov_open_hit,
  input  logic [STREAMS-1:0]               gov_weight_hit,
  input  logic [BUDGET_W-1:0]              gov_weight_value,
  input  logic [STREAMS-1:0][BUDGET_W-1:0] gov_weight,

  // Totals and budget
  output logic [BUDGET_W:0]                charged_q,
  output logic [BUDGET_W-1:0]              pausing_weight,
  output logic [BUDGET_W:0]                total_q,
  output logic [BUDGET_W-1:0]              live_q,
  output logic [BUDGET_W-1:0]              target_q,
  output logic                             budget_pending_q,
  output logic [STREAMS-1:0]               weight_ok_q,

  // Admission checks of the examined stream and of every stream's weight
  output logic [STREAMS-1:0]               admit_weight_fit,
  output logic                             admit_fits,
  output logic                             admit_over_budget
);

  logic [BUDGET_W:0]    pausing_q;
  logic [BUDGET_W:0]    charged_next;
  logic [BUDGET_W:0]    pausing_next;
  logic [BUDGET_W:0]    total_next;
  logic                 live_update;
  logic                 pending_next;
  logic [STREAMS-1:0]   weight_ok_next;

  // Sums and compares, kept as a unit of their own
  fz_governor_fit u_fit (
    .regs_gov_budget       (regs_gov_budget),
    .totals_fit_live       (live_q),
    .totals_fit_target     (target_q),
    .totals_fit_pending    (budget_pending_q),
    .totals_fit_charged    (charged_q),
    .totals_fit_pausing    (pausing_q),
    .totals_fit_total      (total_q),
    .resume_apply          (resume_apply),
    .resume_weight         (resume_weight),
    .pause_apply           (pause_apply),
    .pause_weight          (pause_weight),
    .paused_apply          (paused_apply),
    .paused_weight         (paused_weight),
    .timeout_valid         (timeout_valid),
    .timeout_pausing       (timeout_pausing),
    .timeout_weight        (timeout_weight),
    .release_valid         (release_valid),
    .release_charged       (release_charged),
    .release_pausing       (release_pausing),
    .release_weight        (release_weight),
    .admit_valid           (admit_valid),
    .admit_weight          (admit_weight),
    .gov_open_hit          (gov_open_hit),
    .gov_weight_hit        (gov_weight_hit),
    .gov_weight_value      (gov_weight_value),
    .gov_weight            (gov_weight),
    .fit_totals_charged    (charged_next),
    .fit_totals_pausing    (pausing_next),
    .fit_totals_total      (total_next),
    .fit_totals_live_update(live_update),
    .fit_totals_pending    (pending_next),
    .fit_totals_weight_ok  (weight_ok_next),
    .fit_admit_weight_fit  (admit_weight_fit),
    .fit_admit_fits        (admit_fits),
    .fit_admit_over_budget (admit_over_budget)
  );

  assign pausing_weight = pausing_q[BUDGET_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_q <= '0;
      pausing_q <= '0;
      total_q <= '0;
      live_q <= '0;
    end else begin
      charged_q <= charged_next;
      pausing_q <= pausing_next;
      total_q <= total_next;
      if (live_update) begin
        live_q <= target_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
      budget_pending_q <= 1'b0;
    end else begin
      target_q <= regs_gov_budget;
      budget_pending_q <= pending_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_ok_q <= '1;
    end else begin
      weight_ok_q <= weight_ok_next;
    end
  end

endmodule
