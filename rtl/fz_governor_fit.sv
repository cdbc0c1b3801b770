// Governor weight arithmetic

module fz_governor_fit
  import fz_pkg::*;
(
  // Budget register and registered budgets
  input  logic [BUDGET_W-1:0]              regs_gov_budget,
  input  logic [BUDGET_W-1:0]              totals_fit_live,
  input  logic [BUDGET_W-1:0]              totals_fit_target,
  input  logic                             totals_fit_pending,

  // Registered totals
  input  logic [BUDGET_W:0]                totals_fit_charged,
  input  logic [BUDGET_W:0]                totals_fit_pausing,
  input  logic [BUDGET_W:0]                totals_fit_total,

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

  // Stream weights, and the weight written this cycle
  input  logic [STREAMS-1:0]               gov_open_hit,
  input  logic [STREAMS-1:0]               gov_weight_hit,
  input  logic [BUDGET_W-1:0]              gov_weight_value,
  input  logic [STREAMS-1:0][BUDGET_W-1:0] gov_weight,

  // Next totals and budget flags
  output logic [BUDGET_W:0]                fit_totals_charged,
  output logic [BUDGET_W:0]                fit_totals_pausing,
  output logic [BUDGET_W:0]                fit_totals_total,
  output logic                             fit_totals_live_update,
  output logic                             fit_totals_pending,
  output logic [STREAMS-1:0]               fit_totals_weight_ok,

  // Admission checks against the live budget
  output logic [STREAMS-1:0]               fit_admit_weight_fit,
  output logic                             fit_admit_fits,
  output logic                             fit_admit_over_budget
);

  localparam int unsigned TOTAL_W = BUDGET_W + 1;

  logic [BUDGET_W:0]    charged_q;
  logic [BUDGET_W:0]    pausing_q;
  logic [BUDGET_W:0]    total_q;
  logic [BUDGET_W-1:0]  live_q;
  logic [BUDGET_W-1:0]  target_q;
  logic [TOTAL_W-1:0]   release_charged_weight;
  logic [TOTAL_W-1:0]   release_pausing_weight;
  logic [TOTAL_W-1:0]   timeout_move;
  logic [TOTAL_W-1:0]   charged_kept;
  logic [TOTAL_W-1:0]   charged_paused;
  logic [TOTAL_W-1:0]   charged_resumed;
  logic [TOTAL_W-1:0]   charged_admitted;
  logic [TOTAL_W-1:0]   pausing_kept;
  logic [TOTAL_W-1:0]   pausing_added;
  logic [TOTAL_W-1:0]   pausing_left;
  logic [TOTAL_W-1:0]   pausing_both;
  logic [TOTAL_W-1:0]   total_kept;
  logic [TOTAL_W-1:0]   total_resumed;
  logic [TOTAL_W-1:0]   total_admitted;
  logic [TOTAL_W-1:0]   total_kept_paused;
  logic [TOTAL_W-1:0]   total_resumed_paused;
  logic [TOTAL_W-1:0]   total_admitted_paused;
  logic [BUDGET_W-1:0]  live_next;
  logic                 live_update;
  logic [BUDGET_W:0]    free_budget;
  logic [BUDGET_W+1:0]  needed;

  // Registers of the totals unit, under their own names
  assign charged_q = totals_fit_charged;
  assign pausing_q = totals_fit_pausing;
  assign total_q = totals_fit_total;
  assign live_q = totals_fit_live;
  assign target_q = totals_fit_target;

  // Take the changes that registers decide. A release leaves the total of its class, and a
  // timeout while pausing moves the stream back to the charged total.
  assign release_charged_weight = (release_valid && release_charged) ? TOTAL_W'(release_weight) : '0;
  assign release_pausing_weight = (release_valid && release_pausing) ? TOTAL_W'(release_weight) : '0;
  assign timeout_move = (timeout_valid && timeout_pausing) ? TOTAL_W'(timeout_weight) : '0;

  // Add every outcome of the pause, paused, resume and admission decisions beside each other
  // and select at the end, because those decisions need most of the cycle. A pause, a resume
  // and an admission never meet in one cycle: a pause needs a pending decrease and a resume
  // a paused stream that waits, and either holds admission.
  assign charged_kept = TOTAL_W'(charged_q) + timeout_move - release_charged_weight;
  assign charged_paused = TOTAL_W'(charged_q) + timeout_move - release_charged_weight
                        - TOTAL_W'(pause_weight);
  assign charged_resumed = TOTAL_W'(charged_q) + timeout_move - release_charged_weight
                         + TOTAL_W'(resume_weight);
  assign charged_admitted = TOTAL_W'(charged_q) + timeout_move - release_charged_weight
                          + TOTAL_W'(admit_weight);

  assign pausing_kept = TOTAL_W'(pausing_q) - timeout_move - release_pausing_weight;
  assign pausing_added = TOTAL_W'(pausing_q) - timeout_move - release_pausing_weight
                       + TOTAL_W'(pause_weight);
  assign pausing_left = TOTAL_W'(pausing_q) - timeout_move - release_pausing_weight
                      - TOTAL_W'(paused_weight);
  assign pausing_both = TOTAL_W'(pausing_q) - timeout_move - release_pausing_weight
                      + TOTAL_W'(pause_weight) - TOTAL_W'(paused_weight);

  assign total_kept = TOTAL_W'(total_q) - release_charged_weight - release_pausing_weight;
  assign total_resumed = TOTAL_W'(total_q) - release_charged_weight - release_pausing_weight
                       + TOTAL_W'(resume_weight);
  assign total_admitted = TOTAL_W'(total_q) - release_charged_weight - release_pausing_weight
                        + TOTAL_W'(admit_weight);
  assign total_kept_paused = TOTAL_W'(total_q) - release_charged_weight - release_pausing_weight
                           - TOTAL_W'(paused_weight);
  assign total_resumed_paused = TOTAL_W'(total_q) - release_charged_weight
                              - release_pausing_weight + TOTAL_W'(resume_weight)
                              - TOTAL_W'(paused_weight);
  assign total_admitted_paused = TOTAL_W'(total_q) - release_charged_weight
                               - release_pausing_weight + TOTAL_W'(admit_weight)
                               - TOTAL_W'(paused_weight);

  // Follow a raised target at once and a lower one once the totals fit
  assign live_update = !totals_fit_pending || (total_q <= (BUDGET_W + 1)'(target_q));
  assign live_next = live_update ? target_q : live_q;

  // Select the next totals
  always_comb begin
    if (pause_apply) begin
      fit_totals_charged = charged_paused;
    end else if (resume_apply) begin
      fit_totals_charged = charged_resumed;
    end else if (admit_valid) begin
      fit_totals_charged = charged_admitted;
    end else begin
      fit_totals_charged = charged_kept;
    end

    case ({pause_apply, paused_apply})
      2'b10: fit_totals_pausing = pausing_added;
      2'b01: fit_totals_pausing = pausing_left;
      2'b11: fit_totals_pausing = pausing_both;
      default: fit_totals_pausing = pausing_kept;
    endcase

    if (resume_apply) begin
      fit_totals_total = paused_apply ? total_resumed_paused : total_resumed;
    end else if (admit_valid) begin
      fit_totals_total = paused_apply ? total_admitted_paused : total_admitted;
    end else begin
      fit_totals_total = paused_apply ? total_kept_paused : total_kept;
    end
  end

  assign fit_totals_live_update = live_update;
  assign fit_totals_pending = (regs_gov_budget < live_next);

  // Compare each stream's next weight with the next live budget, so that the resume pick and
  // the admission hold start from registers
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_weight_ok
    logic [BUDGET_W-1:0] weight_next;

    assign weight_next = gov_open_hit[stream] ? '0
                       : (gov_weight_hit[stream] ? gov_weight_value : gov_weight[stream]);
    assign fit_totals_weight_ok[stream] = (weight_next <= live_next);
  end

  // Streams that fit the budget left, by weight alone
  assign free_budget = ((BUDGET_W + 1)'(live_q) >= total_q)
                     ? (BUDGET_W + 1)'(live_q) - total_q : '0;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_fit
    assign fit_admit_weight_fit[stream] = ((BUDGET_W + 1)'(gov_weight[stream]) <= free_budget);
  end

  // Examined stream against the totals and the live budget
  assign needed = (BUDGET_W + 2)'(total_q) + (BUDGET_W + 2)'(admit_weight);
  assign fit_admit_fits = (needed <= (BUDGET_W + 2)'(live_q));
  assign fit_admit_over_budget = (admit_weight > live_q);

endmodule
