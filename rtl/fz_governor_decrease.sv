// Governor pause and resume picks

module fz_governor_decrease
  import fz_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,

  // Stream classes and flags
  input  logic [STREAMS-1:0]               gov_admitted,
  input  logic [STREAMS-1:0]               gov_pausing,
  input  logic [STREAMS-1:0]               gov_paused,
  input  logic [STREAMS-1:0]               gov_mbist,
  input  logic [STREAMS-1:0]               gov_empty_set,
  input  logic [STREAMS-1:0]               gov_end_injected,
  input  logic [STREAMS-1:0]               gov_weight_ok,
  input  logic [STREAMS-1:0]               gov_answered,
  input  logic [STREAMS-1:0]               gov_finished,
  input  logic [STREAMS-1:0][BUDGET_W-1:0] gov_weight,

  // Budget
  input  logic [BUDGET_W:0]                gov_charged,
  input  logic [BUDGET_W:0]                gov_total,
  input  logic [BUDGET_W-1:0]              gov_live_budget,
  input  logic [BUDGET_W-1:0]              gov_target,
  input  logic                             gov_budget_pending,

  // Moves of this cycle that win over a pause or resume
  input  logic [STREAMS-1:0]               gov_timeout_hit,
  input  logic [STREAMS-1:0]               gov_release_hit,

  // Paused events still on their way to egress
  input  logic [STREAMS-1:0]               msg_gov_paused_busy,
  input  logic                             gov_paused_valid,
  input  logic [STREAM_W-1:0]              gov_paused_stream,

  // Age order
  output logic [STREAMS-1:0]               pause_candidate,
  input  logic [STREAMS-1:0]               pause_youngest,
  output logic [STREAMS-1:0]               resume_candidate,
  input  logic [STREAMS-1:0]               resume_oldest,

  // Moves
  output logic                             pause_apply,
  output logic [STREAM_W-1:0]              pause_stream,
  output logic [STREAMS-1:0]               pause_pick_q,
  output logic [BUDGET_W-1:0]              pause_weight_q,
  output logic                             paused_apply,
  output logic [STREAM_W-1:0]              paused_stream,
  output logic [STREAMS-1:0]               paused_pick_q,
  output logic [BUDGET_W-1:0]              paused_weight_q,
  output logic                             resume_apply,
  output logic [STREAM_W-1:0]              resume_stream,
  output logic [STREAMS-1:0]               resume_pick_q,
  output logic [BUDGET_W-1:0]              resume_weight_q
);

  localparam int unsigned TOTAL_W = BUDGET_W + 2;

  logic                 pause_pick_valid_q;
  logic                 pause_over;
  logic [TOTAL_W-1:0]   pause_remaining;
  logic [STREAMS-1:0]   paused_ready;
  logic [STREAMS-1:0]   paused_first;
  logic                 paused_pick_valid_q;
  logic                 resume_pick_valid_q;
  logic                 resume_fits;
  logic                 resume_event_busy;

  // Pick the youngest stream that may pause while the others stay over the target. The
  // pick of the previous cycle is applied now, so its weight is taken off here. A stream with
  // an empty tile set is never paused, because no tile answers for it and its paused event
  // could leave ahead of the admitted or resumed event of a marker still waiting for the link.
  assign pause_candidate = gov_admitted & (gov_mbist | ~gov_end_injected) & ~gov_empty_set
                        & ~pause_pick_q;
  assign pause_remaining = TOTAL_W'(gov_charged) - (pause_pick_valid_q ? TOTAL_W'(pause_weight_q) : '0);
  assign pause_over = (pause_remaining > TOTAL_W'(gov_target));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_pick_valid_q <= 1'b0;
      pause_pick_q <= '0;
      pause_weight_q <= '0;
    end else begin
      pause_pick_valid_q <= gov_budget_pending && pause_over && (pause_youngest != '0);
      pause_pick_q <= (gov_budget_pending && pause_over) ? pause_youngest : '0;
      pause_weight_q <= onehot_weight(pause_youngest, gov_weight);
    end
  end

  assign pause_apply = pause_pick_valid_q && gov_budget_pending
                    && ((pause_pick_q & gov_admitted & ~gov_timeout_hit & ~gov_release_hit) != '0);
  assign pause_stream = onehot_stream(pause_pick_q);

  // Move pausing streams whose every tile has answered to paused, one per cycle
  assign paused_ready = gov_pausing & gov_answered & ~gov_finished & ~paused_pick_q;

  always_comb begin
    paused_first = '0;
    for (int stream = STREAMS - 1; stream >= 0; stream--) begin
      if (paused_ready[stream]) begin
        paused_first = '0;
        paused_first[stream] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paused_pick_valid_q <= 1'b0;
      paused_pick_q <= '0;
      paused_weight_q <= '0;
    end else begin
      paused_pick_valid_q <= (paused_ready != '0);
      paused_pick_q <= paused_first;
      paused_weight_q <= onehot_weight(paused_first, gov_weight);
    end
  end

  assign paused_apply = paused_pick_valid_q
                     && ((paused_pick_q & gov_pausing & ~gov_timeout_hit & ~gov_release_hit) != '0);
  assign paused_stream = onehot_stream(paused_pick_q);

  // Resume the oldest paused stream within the live budget once no decrease is pending. The
  // pick of the previous cycle is applied only while it is still the oldest, so a stream that
  // became paused meanwhile is never overtaken.
  assign resume_candidate = gov_paused & gov_weight_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_pick_valid_q <= 1'b0;
      resume_pick_q <= '0;
      resume_weight_q <= '0;
    end else begin
      resume_pick_valid_q <= (resume_oldest != '0);
      resume_pick_q <= resume_oldest;
      resume_weight_q <= onehot_weight(resume_oldest, gov_weight);
    end
  end

  // Hold a resume until the stream's paused event has left, so its events keep their order
  assign resume_fits = (TOTAL_W'(gov_total) + TOTAL_W'(resume_weight_q) <= TOTAL_W'(gov_live_budget));
  assign resume_event_busy = ((resume_pick_q & msg_gov_paused_busy) != '0)
                          || (gov_paused_valid && (gov_paused_stream == resume_stream));
  assign resume_apply = resume_pick_valid_q && !gov_budget_pending && resume_fits && !resume_event_busy
                     && ((resume_pick_q & resume_oldest & ~gov_release_hit) != '0);
  assign resume_stream = onehot_stream(resume_pick_q);

endmodule
