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
  output logic [STREAMS-1:0]               weight_ok_q
);

  localparam int unsigned TOTAL_W = BUDGET_W + 1;

  logic [BUDGET_W:0]    pausing_q;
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
  assign live_update = !budget_pending_q || (total_q <= (BUDGET_W + 1)'(target_q));
  assign live_next = live_update ? target_q : live_q;
  assign pausing_weight = pausing_q[BUDGET_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_q <= '0;
      pausing_q <= '0;
      total_q <= '0;
      live_q <= '0;
    end else begin
      // Select the charged total
      if (pause_apply) begin
        charged_q <= charged_paused;
      end else if (resume_apply) begin
        charged_q <= charged_resumed;
      end else if (admit_valid) begin
        charged_q <= charged_admitted;
      end else begin
        charged_q <= charged_kept;
      end

      // Select the pausing total
      case ({pause_apply, paused_apply})
        2'b10: pausing_q <= pausing_added;
        2'b01: pausing_q <= pausing_left;
        2'b11: pausing_q <= pausing_both;
        default: pausing_q <= pausing_kept;
      endcase

      // Select the total of both
      if (resume_apply) begin
        total_q <= paused_apply ? total_resumed_paused : total_resumed;
      end else if (admit_valid) begin
        total_q <= paused_apply ? total_admitted_paused : total_admitted;
      end else begin
        total_q <= paused_apply ? total_kept_paused : total_kept;
      end

      if (live_update) begin
        live_q <= target_q;
      end
    end
  end

  // Take the target a cycle after the register file, so that the pending flag is a register
  // set from the next target and live budget. The pause, resume and admission decisions read
  // it late in the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
      budget_pending_q <= 1'b0;
    end else begin
      target_q <= regs_gov_budget;
      budget_pending_q <= (regs_gov_budget < live_next);
    end
  end

  // Compare each stream's next weight with the next live budget, so that the resume pick and
  // the admission hold start from registers
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_weight_ok
    logic [BUDGET_W-1:0] weight_next;

    assign weight_next = gov_open_hit[stream] ? '0
                       : (gov_weight_hit[stream] ? gov_weight_value : gov_weight[stream]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight_ok_q[stream] <= 1'b1;
      end else begin
        weight_ok_q[stream] <= (weight_next <= live_next);
      end
    end
  end

endmodule
