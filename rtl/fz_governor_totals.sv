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

  localparam int unsigned TOTAL_W = BUDGET_W + 2;

  logic [BUDGET_W:0]    pausing_q;
  logic [TOTAL_W-1:0]   charged_add;
  logic [TOTAL_W-1:0]   charged_sub;
  logic [TOTAL_W-1:0]   pausing_add;
  logic [TOTAL_W-1:0]   pausing_sub;
  logic [TOTAL_W-1:0]   total_add;
  logic [TOTAL_W-1:0]   total_sub;
  logic [TOTAL_W-1:0]   total_next;
  logic [TOTAL_W-1:0]   charged_next;
  logic [BUDGET_W:0]    total_admitted;
  logic [BUDGET_W:0]    charged_admitted;
  logic [BUDGET_W-1:0]  live_next;
  logic                 live_update;

  // Collect the changes of this cycle. Admitted and error streams that hold their tiles are
  // charged, pausing streams are counted apart, and the total holds both.
  always_comb begin
    charged_add = '0;
    charged_sub = '0;
    pausing_add = '0;
    pausing_sub = '0;
    total_add = '0;
    total_sub = '0;
    if (resume_apply) begin
      charged_add += TOTAL_W'(resume_weight);
      total_add += TOTAL_W'(resume_weight);
    end
    if (pause_apply) begin
      charged_sub += TOTAL_W'(pause_weight);
      pausing_add += TOTAL_W'(pause_weight);
    end
    if (paused_apply) begin
      pausing_sub += TOTAL_W'(paused_weight);
      total_sub += TOTAL_W'(paused_weight);
    end
    if (timeout_valid && timeout_pausing) begin
      charged_add += TOTAL_W'(timeout_weight);
      pausing_sub += TOTAL_W'(timeout_weight);
    end
    if (release_valid) begin
      if (release_charged) begin
        charged_sub += TOTAL_W'(release_weight);
        total_sub += TOTAL_W'(release_weight);
      end else if (release_pausing) begin
        pausing_sub += TOTAL_W'(release_weight);
        total_sub += TOTAL_W'(release_weight);
      end
    end
  end

  // Add an admission's weight beside the other changes and select at the end, because the
  // admission decision itself needs most of the cycle
  assign total_next = TOTAL_W'(total_q) + total_add - total_sub;
  assign charged_next = TOTAL_W'(charged_q) + charged_add - charged_sub;
  assign total_admitted = (BUDGET_W + 1)'(total_next + TOTAL_W'(admit_weight));
  assign charged_admitted = (BUDGET_W + 1)'(charged_next + TOTAL_W'(admit_weight));

  assign pausing_weight = pausing_q[BUDGET_W-1:0];

  // Follow a raised target at once and a lower one once the totals fit
  assign live_update = !budget_pending_q || (total_q <= (BUDGET_W + 1)'(target_q));
  assign live_next = live_update ? target_q : live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_q <= '0;
      pausing_q <= '0;
      total_q <= '0;
      live_q <= '0;
    end else begin
      total_q <= admit_valid ? total_admitted : total_next[BUDGET_W:0];
      charged_q <= admit_valid ? charged_admitted : charged_next[BUDGET_W:0];
      pausing_q <= (BUDGET_W + 1)'(TOTAL_W'(pausing_q) + pausing_add - pausing_sub);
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
