// Governor budget properties

`ifndef SYNTHESIS

module fz_governor_props
  import fz_pkg::*;
#(
  localparam int unsigned SUM_W = BUDGET_W + STREAM_W + 1,
  localparam int unsigned QUEUE_PTR_W = $clog2(STREAMS),
  localparam int unsigned WEIGHT_STAGES = 4,
  localparam int unsigned SCAN_STAGES = 5,
  localparam int unsigned AGE_W = 3
) (
  input logic                             clk,
  input logic                             rst_n,
  // Only the budget fields of the status are checked.
  /* verilator lint_off UNUSEDSIGNAL */
  input fz_ctrl_status_t                  ctrl_regs_status,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [BUDGET_W:0]                charged_q,
  input logic [BUDGET_W:0]                pausing_q,
  input logic [BUDGET_W:0]                total_q,
  input logic [BUDGET_W-1:0]              live_q,
  input fz_stream_state_e                 state_q [STREAMS],
  input logic [STREAMS-1:0]               held_q,
  input logic [STREAMS-1:0][BUDGET_W-1:0] weight_q,
  input logic                             release_valid_q,
  input logic                             release_by_clear_q,
  input logic [STREAM_W-1:0]              release_stream_q,
  input logic [BUDGET_W-1:0]              release_weight_q,
  input logic [STREAMS-1:0]               release_onehot_q,
  input logic [STREAMS-1:0]               listed_q,
  input logic                             check_valid_q,
  input logic [STREAM_W-1:0]              check_stream_q,
  input logic [BUDGET_W-1:0]              check_weight_q,
  input logic [STREAMS-1:0]               admit_pick_q,
  input logic [WEIGHT_STAGES-1:0]         weight_stage_valid_q,
  input logic [STREAM_W-1:0]              weight_stage_stream_q [WEIGHT_STAGES],
  input logic [STREAM_W-1:0]              queue_storage_q [STREAMS],
  input logic [QUEUE_PTR_W-1:0]           queue_write_ptr_q,
  input logic [QUEUE_PTR_W-1:0]           queue_read_ptr_q,
  input logic [STREAM_W:0]                queue_count_q,
  input logic [STREAMS-1:0][STREAMS-1:0]  older_q,
  input logic [STREAMS-1:0]               pause_pick_q,
  input logic [BUDGET_W-1:0]              pause_weight_q,
  input logic [STREAMS-1:0]               paused_pick_q,
  input logic [BUDGET_W-1:0]              paused_weight_q,
  input logic [STREAMS-1:0]               resume_pick_q,
  input logic [BUDGET_W-1:0]              resume_weight_q,
  input logic                             pause_apply,
  input logic                             resume_apply,
  input logic                             admit_valid,
  input logic [STREAM_W-1:0]              timeout_stream,
  input logic [BUDGET_W-1:0]              scan_weight_q,
  input logic [BUDGET_W-1:0]              weight_result_q,
  input logic [BUDGET_W-1:0]              regs_budget,
  input logic [BUDGET_W-1:0]              target_q,
  input logic                             budget_pending_q,
  input logic [STREAMS-1:0]               weight_ok_q,
  input logic [STREAMS-1:0]               end_injected_q,
  input logic                             scan_eligible_q,
  input logic                             scan_pausing_q,
  input logic [STREAMS-1:0]               scan_onehot_q,
  input logic [STREAM_W-1:0]              scan_index_q,
  input logic [STREAM_W-1:0]              scan_stream_q [SCAN_STAGES]
);

  // Largest weight the weight unit can give: the largest tile weight times every tile
  localparam int unsigned WEIGHT_LIMIT = ((1 << WEIGHT_W) - 1) * NUM_TILES;

  logic [STREAMS-1:0] charged;
  logic [STREAMS-1:0] paused_or_pausing;
  logic [SUM_W-1:0]   charged_sum;
  logic [SUM_W-1:0]   pausing_sum;
  logic               pausing_is_sum;
  logic               total_is_both;
  logic [STREAMS-1:0] placed_once;
  logic [STREAMS-1:0] placed_queued;
  logic               budget_held;
  logic               total_in_live;
  logic               total_is_sum;
  logic               complete_charged;
  logic               held_in_error;
  logic               check_weight_current;
  logic               queue_pointers;
  logic               streams_placed;
  logic               state_known;
  logic               age_order;
  logic               pick_weights;
  logic               weights_in_range;
  logic               charged_wraps_sum;
  logic               pausing_wraps_sum;
  logic               total_wraps_both;
  logic [STREAMS-1:0] opened;
  logic [STREAMS-1:0] known;
  logic [STREAMS-1:0] in_error;
  logic               budget_before_valid_q;
  logic [BUDGET_W-1:0] budget_before_q;
  logic               target_copied;
  logic               pending_current;
  logic               weight_ok_current;
  logic               scan_current;
  logic               release_onehot_current;
  logic               one_change;

  // Count charged and pausing streams
  always_comb begin
    charged_sum = '0;
    pausing_sum = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      charged[stream] = (state_q[stream] == STREAM_ADMITTED)
                     || ((state_q[stream] == STREAM_ERROR) && held_q[stream]);
      if (charged[stream]) begin
        charged_sum += SUM_W'(weight_q[stream]);
      end
      if (state_q[stream] == STREAM_PAUSING) begin
        pausing_sum += SUM_W'(weight_q[stream]);
      end
    end
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_class
    assign paused_or_pausing[stream] = (state_q[stream] == STREAM_PAUSING)
                                    || (state_q[stream] == STREAM_PAUSED);
    assign in_error[stream] = (state_q[stream] == STREAM_ERROR);
  end

  // Valid state codes and streams opened since reset
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_known
    assign known[stream] = (state_q[stream] inside {STREAM_FREE, STREAM_QUEUED, STREAM_ADMITTED,
                                                    STREAM_PAUSING, STREAM_PAUSED, STREAM_DONE,
                                                    STREAM_ERROR});
    assign opened[stream] = (state_q[stream] != STREAM_FREE);
  end

  // Age matrix is a strict order over opened streams, so age picks are one-hot
  always_comb begin
    age_order = 1'b1;
    for (int row = 0; row < STREAMS; row++) begin
      if (older_q[row][row]) begin
        age_order = 1'b0;
      end
      for (int column = 0; column < STREAMS; column++) begin
        if ((row != column) && older_q[row][column] && older_q[column][row]) begin
          age_order = 1'b0;
        end
        if ((row != column) && opened[row] && opened[column]
            && !older_q[row][column] && !older_q[column][row]) begin
          age_order = 1'b0;
        end
      end
    end
  end

  // Registered picks carry the weight of the stream they apply to
  always_comb begin
    pick_weights = ((pause_pick_q & (pause_pick_q - 1'b1)) == '0)
                && ((paused_pick_q & (paused_pick_q - 1'b1)) == '0)
                && ((resume_pick_q & (resume_pick_q - 1'b1)) == '0)
                && ((admit_pick_q & (admit_pick_q - 1'b1)) == '0);
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (pause_pick_q[stream] && (state_q[stream] == STREAM_ADMITTED)
          && (pause_weight_q != weight_q[stream])) begin
        pick_weights = 1'b0;
      end
      if (paused_pick_q[stream] && (state_q[stream] == STREAM_PAUSING)
          && (paused_weight_q != weight_q[stream])) begin
        pick_weights = 1'b0;
      end
      if (resume_pick_q[stream] && (state_q[stream] == STREAM_PAUSED)
          && (resume_weight_q != weight_q[stream])) begin
        pick_weights = 1'b0;
      end
    end
    if (((state_q[timeout_stream] == STREAM_ADMITTED) || (state_q[timeout_stream] == STREAM_PAUSING))
        && (scan_weight_q != weight_q[timeout_stream])) begin
      pick_weights = 1'b0;
    end
  end

  assign state_known = &known;

  // One pause, resume or admission per cycle at most, which the totals select from
  assign one_change = (32'(pause_apply) + 32'(resume_apply) + 32'(admit_valid) <= 1);

  // Weights within the range of the weight unit
  always_comb begin
    weights_in_range = 1'b1;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (32'(weight_q[stream]) > WEIGHT_LIMIT) begin
        weights_in_range = 1'b0;
      end
    end
  end

  // Mark live entries of the weight queue
  logic [STREAMS-1:0] queue_live;

  always_comb begin
    for (int entry = 0; entry < STREAMS; entry++) begin
      logic [QUEUE_PTR_W-1:0] offset;
      offset = QUEUE_PTR_W'(entry) - queue_read_ptr_q;
      queue_live[entry] = ((STREAM_W + 1)'(offset) < queue_count_q);
    end
  end

  // Find each queued stream in the weight queue, the weight pipeline or the admission list
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_place
    logic [STREAM_W+1:0] places;

    always_comb begin
      places = '0;
      for (int entry = 0; entry < STREAMS; entry++) begin
        if (queue_live[entry] && (queue_storage_q[entry] == STREAM_W'(stream))) begin
          places++;
        end
      end
      for (int stage = 0; stage < WEIGHT_STAGES; stage++) begin
        if (weight_stage_valid_q[stage] && (weight_stage_stream_q[stage] == STREAM_W'(stream))) begin
          places++;
        end
      end
      if (listed_q[stream]) begin
        places++;
      end
    end

    assign placed_once[stream] = (places <= 1);
    assign placed_queued[stream] = (places == 0) || (state_q[stream] == STREAM_QUEUED);
  end

  // Budget invariant on the status the register file reads
  assign budget_held = (32'(ctrl_regs_status.admitted_weight) + 32'(ctrl_regs_status.pausing_weight)
                        <= 32'(ctrl_regs_status.live_budget));
  assign total_in_live = (32'(charged_q) + 32'(pausing_q) <= 32'(live_q));

  // Supporting invariants for induction
  assign total_is_sum = (SUM_W'(charged_q) == charged_sum);
  assign pausing_is_sum = (SUM_W'(pausing_q) == pausing_sum);
  assign total_is_both = (32'(total_q) == 32'(charged_q) + 32'(pausing_q));

  // The same three modulo the width of the totals, which the induction proves more easily.
  // With every weight in range the sums stay far below that width, so each modular form
  // gives the exact one in the same cycle.
  assign charged_wraps_sum = (charged_q == (BUDGET_W + 1)'(charged_sum));
  assign pausing_wraps_sum = (pausing_q == (BUDGET_W + 1)'(pausing_sum));
  assign total_wraps_both = (total_q == (BUDGET_W + 1)'(charged_q + pausing_q));
  assign complete_charged = !release_valid_q
                         || ((release_weight_q == weight_q[release_stream_q])
                             && (release_by_clear_q
                                 ? ((state_q[release_stream_q] == STREAM_ERROR) && held_q[release_stream_q])
                                 : (charged[release_stream_q] || paused_or_pausing[release_stream_q])));
  assign held_in_error = ((held_q & ~in_error) == '0);
  assign check_weight_current = !(check_valid_q && listed_q[check_stream_q])
                             || (check_weight_q == weight_q[check_stream_q]);
  assign queue_pointers = (queue_count_q <= (STREAM_W + 1)'(STREAMS))
                       && (queue_write_ptr_q == queue_read_ptr_q + QUEUE_PTR_W'(queue_count_q));
  assign streams_placed = (&placed_once) && (&placed_queued);

  // Keep the budget of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_before_valid_q <= 1'b0;
      budget_before_q <= '0;
    end else begin
      budget_before_valid_q <= 1'b1;
      budget_before_q <= regs_budget;
    end
  end

  // Registered copies of the budget compares
  assign target_copied = !budget_before_valid_q || (target_q == budget_before_q);
  assign pending_current = (budget_pending_q == (target_q < live_q));

  always_comb begin
    weight_ok_current = 1'b1;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (weight_ok_q[stream] != (weight_q[stream] <= live_q)) begin
        weight_ok_current = 1'b0;
      end
    end
  end

  // The release pick carries the one-hot of its stream
  assign release_onehot_current = !release_valid_q
                               || (release_onehot_q == (STREAMS'(1) << release_stream_q));

  // Count the cycles since reset, up to the depth of the scan
  logic [AGE_W-1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Nothing is weighed, listed or admitted in the first cycles after reset
  logic [STREAMS-1:0] started_state;
  logic               early_idle;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_started
    assign started_state[stream] = (state_q[stream] == STREAM_ADMITTED)
                                || (state_q[stream] == STREAM_PAUSING)
                                || (state_q[stream] == STREAM_PAUSED)
                                || ((state_q[stream] == STREAM_ERROR) && held_q[stream]);
  end

  assign early_idle = ((age_q != '0)
                       || ((queue_count_q == '0) && (scan_index_q == '0)))
                   && ((age_q > AGE_W'(1)) || (weight_stage_valid_q == '0))
                   && ((age_q > AGE_W'(2)) || ((listed_q == '0) && !check_valid_q))
                   && ((age_q > AGE_W'(3)) || (started_state == '0))
                   && ((age_q > AGE_W'(4)) || !scan_eligible_q);

  // The scan stages hold consecutive streams once they have filled
  logic scan_order;

  always_comb begin
    scan_order = 1'b1;
    for (int stage = 0; stage < SCAN_STAGES; stage++) begin
      if ((32'(age_q) > stage)
          && (scan_stream_q[stage] != scan_index_q - STREAM_W'(stage + 1))) begin
        scan_order = 1'b0;
      end
    end
  end

  // An eligible timeout names its stream by a one-hot, and the stream is still in the state
  // the join stage saw and is not being released
  assign scan_current = !scan_eligible_q
                     || ((scan_onehot_q == (STREAMS'(1) << timeout_stream))
                         && !(release_valid_q && ((release_onehot_q & scan_onehot_q) != '0))
                         && (((state_q[timeout_stream] == STREAM_ADMITTED)
                              && end_injected_q[timeout_stream])
                             || (state_q[timeout_stream] == STREAM_PAUSING))
                         && (scan_pausing_q == (state_q[timeout_stream] == STREAM_PAUSING)));

`ifdef FORMAL
  // The totals are proved in four parts, each taking all four as held in the cycle before
  // and showing its own for the cycle after. Together the parts show that the four hold
  // after any cycle in which they held, which is induction of length 1. The status part
  // then reads the budget off two of them in the same cycle.
  logic totals_before_q;
  logic total_at_most_live;

  assign total_at_most_live = (32'(total_q) <= 32'(live_q));

  initial totals_before_q = 1'b1;

  always @(posedge clk) begin
    totals_before_q <= !rst_n || (charged_wraps_sum && pausing_wraps_sum && total_wraps_both
                                  && total_at_most_live);
  end

  // Check the current state, so the induction step assumes the invariants on it. The
  // total proofs take the structural invariants as assumptions once their own proof,
  // which does not rely on the totals, has passed.
  always @* begin
    if (rst_n) begin
`ifdef FZ_GOVERNOR_CHARGED
      f_charged_wraps_sum: assert (charged_wraps_sum);
      a_totals_before: assume (totals_before_q);
`elsif FZ_GOVERNOR_PAUSING
      f_pausing_wraps_sum: assert (pausing_wraps_sum);
      a_totals_before: assume (totals_before_q);
`elsif FZ_GOVERNOR_BOTH
      f_total_wraps_both: assert (total_wraps_both);
      a_totals_before: assume (totals_before_q);
`elsif FZ_GOVERNOR_LIVE
      f_total_at_most_live: assert (total_at_most_live);
      a_totals_before: assume (totals_before_q);
`elsif FZ_GOVERNOR_BUDGET
      f_budget: assert (budget_held);
      f_total_in_live: assert (total_in_live);
      f_total_is_sum: assert (total_is_sum);
      f_pausing_is_sum: assert (pausing_is_sum);
      f_total_is_both: assert (total_is_both);
      a_charged_wraps_sum: assume (charged_wraps_sum);
      a_pausing_wraps_sum: assume (pausing_wraps_sum);
      a_total_wraps_both: assume (total_wraps_both);
      a_total_at_most_live: assume (total_at_most_live);
`elsif FZ_GOVERNOR_ALL
      f_budget: assert (budget_held);
      f_total_in_live: assert (total_in_live);
      f_total_is_sum: assert (total_is_sum);
      f_pausing_is_sum: assert (pausing_is_sum);
      f_total_is_both: assert (total_is_both);
`endif
`ifndef FZ_GOVERNOR_STRUCTURE
      a_complete_charged: assume (complete_charged);
      a_streams_placed: assume (streams_placed);
      a_held_in_error: assume (held_in_error);
      a_check_weight: assume (check_weight_current);
      a_queue_pointers: assume (queue_pointers);
      a_state_known: assume (state_known);
      a_age_order: assume (age_order);
      a_pick_weights: assume (pick_weights);
      a_weights_in_range: assume (weights_in_range);
      a_target_copied: assume (target_copied);
      a_pending_current: assume (pending_current);
      a_weight_ok_current: assume (weight_ok_current);
      a_scan_current: assume (scan_current);
      a_early_idle: assume (early_idle);
      a_scan_order: assume (scan_order);
      a_release_onehot: assume (release_onehot_current);
      a_one_change: assume (one_change);
`else
      f_complete_charged: assert (complete_charged);
      f_streams_placed: assert (streams_placed);
      f_held_in_error: assert (held_in_error);
      f_check_weight: assert (check_weight_current);
      f_queue_pointers: assert (queue_pointers);
      f_state_known: assert (state_known);
      f_age_order: assert (age_order);
      f_pick_weights: assert (pick_weights);
      f_weights_in_range: assert (weights_in_range);
      f_target_copied: assert (target_copied);
      f_pending_current: assert (pending_current);
      f_weight_ok_current: assert (weight_ok_current);
      f_scan_current: assert (scan_current);
      f_early_idle: assert (early_idle);
      f_scan_order: assert (scan_order);
      f_release_onehot: assert (release_onehot_current);
      f_one_change: assert (one_change);
`endif
      // The weight unit's result is cut free in the proofs, within the unit's range
      a_weight_result: assume (32'(weight_result_q) <= WEIGHT_LIMIT);
    end
  end
`else
  p_budget: assert property (@(posedge clk) disable iff (!rst_n) budget_held);
  p_total_in_live: assert property (@(posedge clk) disable iff (!rst_n) total_in_live);
  p_total_is_sum: assert property (@(posedge clk) disable iff (!rst_n) total_is_sum);
  p_pausing_is_sum: assert property (@(posedge clk) disable iff (!rst_n) pausing_is_sum);
  p_total_is_both: assert property (@(posedge clk) disable iff (!rst_n) total_is_both);
  p_complete_charged: assert property (@(posedge clk) disable iff (!rst_n) complete_charged);
  p_streams_placed: assert property (@(posedge clk) disable iff (!rst_n) streams_placed);
  p_held_in_error: assert property (@(posedge clk) disable iff (!rst_n) held_in_error);
  p_check_weight: assert property (@(posedge clk) disable iff (!rst_n) check_weight_current);
  p_queue_pointers: assert property (@(posedge clk) disable iff (!rst_n) queue_pointers);
  p_state_known: assert property (@(posedge clk) disable iff (!rst_n) state_known);
  p_age_order: assert property (@(posedge clk) disable iff (!rst_n) age_order);
  p_pick_weights: assert property (@(posedge clk) disable iff (!rst_n) pick_weights);
  p_charged_wraps_sum: assert property (@(posedge clk) disable iff (!rst_n) charged_wraps_sum);
  p_pausing_wraps_sum: assert property (@(posedge clk) disable iff (!rst_n) pausing_wraps_sum);
  p_total_wraps_both: assert property (@(posedge clk) disable iff (!rst_n) total_wraps_both);
  p_total_at_most_live: assert property (@(posedge clk) disable iff (!rst_n)
                                         32'(total_q) <= 32'(live_q));
  p_weights_in_range: assert property (@(posedge clk) disable iff (!rst_n) weights_in_range);
  p_target_copied: assert property (@(posedge clk) disable iff (!rst_n) target_copied);
  p_pending_current: assert property (@(posedge clk) disable iff (!rst_n) pending_current);
  p_weight_ok_current: assert property (@(posedge clk) disable iff (!rst_n) weight_ok_current);
  p_scan_current: assert property (@(posedge clk) disable iff (!rst_n) scan_current);
  p_early_idle: assert property (@(posedge clk) disable iff (!rst_n) early_idle);
  p_scan_order: assert property (@(posedge clk) disable iff (!rst_n) scan_order);
  p_release_onehot: assert property (@(posedge clk) disable iff (!rst_n) release_onehot_current);
  p_one_change: assert property (@(posedge clk) disable iff (!rst_n) one_change);
  p_weight_result: assert property (@(posedge clk) disable iff (!rst_n)
                                    32'(weight_result_q) <= WEIGHT_LIMIT);
`endif

endmodule

bind fz_governor fz_governor_props u_props (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .ctrl_regs_status      (ctrl_regs_status),
  .charged_q             (charged_q),
  .pausing_q             (u_totals.pausing_q),
  .total_q               (total_q),
  .live_q                (live_q),
  .state_q               (state_q),
  .held_q                (held_q),
  .weight_q              (weight_q),
  .release_valid_q       (u_release.release_valid_q),
  .release_by_clear_q    (u_release.release_by_clear_q),
  .release_stream_q      (u_release.release_stream_q),
  .release_weight_q      (u_release.release_weight_q),
  .release_onehot_q      (u_release.release_onehot_q),
  .listed_q              (u_admit.listed_q),
  .check_valid_q         (u_admit.check_valid_q),
  .check_stream_q        (u_admit.check_stream_q),
  .check_weight_q        (u_admit.check_weight_q),
  .admit_pick_q          (u_admit.pick_onehot_q),
  .weight_stage_valid_q  (u_weight.stage_valid_q),
  .weight_stage_stream_q (u_weight.stage_stream_q),
  .queue_storage_q       (u_weight.u_queue.storage_q),
  .queue_write_ptr_q     (u_weight.u_queue.write_ptr_q),
  .queue_read_ptr_q      (u_weight.u_queue.read_ptr_q),
  .queue_count_q         (u_weight.u_queue.count_q),
  .older_q               (u_age.older_q),
  .pause_pick_q          (pause_pick_q),
  .pause_weight_q        (pause_weight_q),
  .paused_pick_q         (paused_pick_q),
  .paused_weight_q       (paused_weight_q),
  .resume_pick_q         (resume_pick_q),
  .resume_weight_q       (resume_weight_q),
  .pause_apply           (pause_apply),
  .resume_apply          (resume_apply),
  .admit_valid           (admit_valid),
  .timeout_stream        (timeout_stream),
  .scan_weight_q         (scan_weight_q),
  .weight_result_q       (u_weight.result_weight_q),
  .regs_budget           (regs_ctrl_cfg.budget),
  .target_q              (target_q),
  .budget_pending_q      (budget_pending_q),
  .weight_ok_q           (weight_ok_q),
  .end_injected_q        (end_injected_q),
  .scan_eligible_q       (u_timeout.scan_eligible_q),
  .scan_pausing_q        (u_timeout.scan_pausing_q),
  .scan_onehot_q         (scan_onehot_q),
  .scan_index_q          (u_timeout.scan_index_q),
  .scan_stream_q         (u_timeout.scan_stream_q)
);

`endif
