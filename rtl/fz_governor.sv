// Power governor

module fz_governor
  import fz_pkg::*;
#(
  localparam int unsigned TILE_COUNT_W = $clog2(NUM_TILES + 1)
) (
  input  logic                      clk,
  input  logic                      rst_n,

  // Configuration and repair boot
  input  fz_ctrl_cfg_t              regs_ctrl_cfg,
  input  logic                      dist_gov_repair_done,

  // Stream control
  input  logic                      stream_gov_open_valid,
  input  logic [STREAM_W-1:0]       stream_gov_open_stream,
  input  fz_mcast_addr_t            stream_gov_open_addr,
  input  logic [WEIGHT_W-1:0]       stream_gov_open_weight,
  input  logic                      stream_gov_open_mbist,
  input  logic                      stream_gov_end_valid,
  input  logic [STREAM_W-1:0]       stream_gov_end_stream,
  output logic                      gov_stream_admit_valid,
  output logic [STREAM_W-1:0]       gov_stream_admit_stream,
  output logic                      gov_stream_abort_valid,
  output logic [STREAM_W-1:0]       gov_stream_abort_stream,
  output logic                      gov_stream_release_valid,
  output logic [STREAM_W-1:0]       gov_stream_release_stream,
  output logic                      gov_done_valid,
  output logic [STREAM_W-1:0]       gov_done_stream,
  output logic                      gov_error_valid,
  output logic [STREAM_W-1:0]       gov_error_stream,
  output logic                      gov_stream_pause_valid,
  output logic [STREAM_W-1:0]       gov_stream_pause_stream,
  output logic                      gov_stream_resume_valid,
  output logic [STREAM_W-1:0]       gov_stream_resume_stream,
  output logic                      gov_paused_valid,
  output logic [STREAM_W-1:0]       gov_paused_stream,
  input  logic [STREAMS-1:0]        msg_gov_paused_busy,

  // Responses
  input  logic                      sink_gov_done_valid,
  input  logic [STREAM_W-1:0]       sink_gov_done_stream,
  input  logic                      sink_gov_paused_valid,
  input  logic [STREAM_W-1:0]       sink_gov_paused_stream,
  input  logic                      sink_gov_loaded_valid,
  input  logic [TILE_INDEX_W-1:0]   sink_gov_loaded_tile,
  input  logic [3:0]                sink_gov_loaded_type,

  // Tile window
  input  fz_reg_req_t               regs_gov_req,
  output fz_reg_rsp_t               gov_regs_rsp,

  // Stream window lookups
  input  logic [STREAM_W-1:0]       stats_stream,
  output fz_stream_state_e          gov_stats_state,
  output logic                      gov_stats_held,
  output logic [8:0]                gov_stats_done_left,
  output logic [31:0]               gov_stats_admit_stamp,
  output logic [31:0]               gov_stats_end_stamp,
  output logic [31:0]               gov_stats_now,
  output logic [BUDGET_W-1:0]       gov_stats_weight,
  output logic [31:0]               gov_stats_paused_cycles,
  output logic                      gov_stats_flagged,
  input  logic                      stats_gov_clear_valid,
  input  logic [STREAM_W-1:0]       stats_gov_clear_stream,

  // Status
  output fz_ctrl_status_t           ctrl_regs_status
);

  localparam int unsigned PASS_W = 8;

  fz_stream_state_e               state_q [STREAMS];
  logic [STREAMS-1:0]             held_q;
  logic [STREAMS-1:0]             end_injected_q;
  logic [STREAMS-1:0]             mbist_q;
  fz_mcast_addr_t [STREAMS-1:0]   addr_q;
  logic [STREAMS-1:0][WEIGHT_W-1:0] tile_weight_q;
  logic [STREAMS-1:0][BUDGET_W-1:0] weight_q;
  logic [TILE_COUNT_W-1:0]        tiles_q [STREAMS];
  logic [TILE_COUNT_W-1:0]        done_left_q [STREAMS];
  logic [TILE_COUNT_W-1:0]        answer_left_q [STREAMS];
  logic [PASS_W-1:0]              pass_q [STREAMS];
  logic [STREAMS-1:0]             flag_q;
  logic [31:0]                    paused_cycles_q [STREAMS];
  logic [31:0]                    admit_stamp_q [STREAMS];
  logic [31:0]                    end_stamp_q [STREAMS];
  logic [31:0]                    now_q;
  logic [2:0]                     now_carry_q;

  logic [STREAMS-1:0]             queued;
  logic [STREAMS-1:0]             admitted;
  logic [STREAMS-1:0]             pausing;
  logic [STREAMS-1:0]             paused;
  logic [STREAMS-1:0]             error_state;
  logic [STREAMS-1:0]             weight_ok;
  logic [STREAMS-1:0]             aged;
  logic [STREAMS-1:0]             last_pass;
  logic                           admit_aging;
  logic [STREAMS-1:0]             empty_set_q;
  logic [STREAMS-1:0]             flagged;
  logic [STREAMS-1:0]             answered;
  logic [STREAMS-1:0]             finished;
  logic [STREAMS-1:0]             done_none;
  logic [STREAMS-1:0]             touched;

  logic [BUDGET_W:0]              charged_q;
  logic [BUDGET_W-1:0]            pausing_weight;
  logic [BUDGET_W:0]              total_q;
  logic [BUDGET_W-1:0]            live_q;
  logic [BUDGET_W-1:0]            target_q;
  logic                           budget_pending_q;
  logic [STREAMS-1:0]             weight_ok_q;
  logic                           budget_pending;
  logic                           resume_block;
  logic                           admit_hold;

  logic [NUM_TILES-1:0][3:0]      tiles_type;
  logic [NUM_TILES-1:0]           tiles_type_valid;
  logic [NUM_TILES-1:0]           tiles_harvested;
  logic [NUM_TILES-1:0]           tiles_busy;
  logic [NUM_TILES-1:0]           tiles_paused;

  logic                           weight_valid;
  logic [STREAM_W-1:0]            weight_stream;
  logic [TILE_COUNT_W-1:0]        weight_tiles;
  logic [BUDGET_W-1:0]            weight_value;
  logic [STREAM_W:0]              weight_queue_count;
  logic                           weight_queue_ready;

  logic                           admit_valid;
  logic [STREAM_W-1:0]            admit_stream;
  logic [BUDGET_W-1:0]            admit_weight;
  logic [STREAMS-1:0]             admit_weight_fit;
  logic                           admit_fits;
  logic                           admit_over_budget;
  logic [NUM_TILES-1:0]           admit_set;
  logic                           admit_flag_valid;
  logic [STREAM_W-1:0]            admit_flag_stream;
  logic                           admit_flag_value;
  logic [STREAMS-1:0]             admit_onehot_q;
  logic [STREAMS-1:0]             admit_older;
  logic [STREAMS-1:0]             admit_age_candidate;
  logic [STREAMS-1:0]             age_admit_pick;

  logic                           release_valid;
  logic [STREAM_W-1:0]            release_stream;
  logic [STREAMS-1:0]             release_onehot;
  logic [BUDGET_W-1:0]            release_weight;
  logic                           release_charged;
  logic                           release_pausing;
  logic                           release_error;
  logic                           release_next_valid;
  logic [STREAMS-1:0]             release_next_onehot;

  logic [STREAMS-1:0]             pause_candidate;
  logic [STREAMS-1:0]             pause_youngest;
  logic                           pause_apply;
  logic [STREAM_W-1:0]            pause_stream;
  logic [STREAMS-1:0]             pause_pick_q;
  logic [BUDGET_W-1:0]            pause_weight_q;
  logic                           paused_apply;
  logic [STREAM_W-1:0]            paused_stream;
  logic [STREAMS-1:0]             paused_pick_q;
  logic [BUDGET_W-1:0]            paused_weight_q;
  logic [STREAMS-1:0]             resume_candidate;
  logic [STREAMS-1:0]             resume_oldest;
  logic                           resume_apply;
  logic [STREAM_W-1:0]            resume_stream;
  logic [STREAMS-1:0]             resume_pick_q;
  logic [BUDGET_W-1:0]            resume_weight_q;

  logic                           timeout_valid;
  logic [STREAM_W-1:0]            timeout_stream;
  logic                           timeout_pausing;
  logic [STREAMS-1:0]             scan_onehot_q;
  logic [BUDGET_W-1:0]            scan_weight_q;

  logic [STREAMS-1:0]             open_hit;
  logic [STREAMS-1:0]             weight_hit;
  logic [STREAMS-1:0]             end_hit;
  logic [STREAMS-1:0]             admit_hit;
  logic [STREAMS-1:0]             pause_hit;
  logic [STREAMS-1:0]             paused_hit;
  logic [STREAMS-1:0]             resume_hit;
  logic [STREAMS-1:0]             timeout_hit;
  logic [STREAMS-1:0]             release_hit;
  logic [STREAMS-1:0]             done_hit;
  logic [STREAMS-1:0]             answer_hit;

  // Stream classes from the state table
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_class
    assign queued[stream] = (state_q[stream] == STREAM_QUEUED);
    assign admitted[stream] = (state_q[stream] == STREAM_ADMITTED);
    assign pausing[stream] = (state_q[stream] == STREAM_PAUSING);
    assign paused[stream] = (state_q[stream] == STREAM_PAUSED);
    assign error_state[stream] = (state_q[stream] == STREAM_ERROR);
    assign weight_ok[stream] = weight_ok_q[stream];
    assign aged[stream] = queued[stream] && (regs_ctrl_cfg.age_limit != '0)
                       && (pass_q[stream] >= regs_ctrl_cfg.age_limit);
    assign last_pass[stream] = queued[stream] && (regs_ctrl_cfg.age_limit != '0)
                            && (pass_q[stream] == PASS_W'(regs_ctrl_cfg.age_limit - 1'b1));
    assign flagged[stream] = (flag_q[stream] && queued[stream]) || (paused[stream] && !weight_ok[stream]);
  end

  // Answer and done counts at zero
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_count
    assign answered[stream] = (answer_left_q[stream] == '0);
    assign done_none[stream] = (done_left_q[stream] == '0);
    assign finished[stream] = done_none[stream] && end_injected_q[stream];
  end

  // Admission waits for repair-done, for a lower budget to take effect and for paused streams
  assign budget_pending = budget_pending_q;
  assign resume_block = ((paused & weight_ok) != '0);
  assign admit_hold = !dist_gov_repair_done || budget_pending || resume_block;

  // The admission of the previous cycle ages a stream in this one. Its pass shows a cycle
  // later, so the walk drops this cycle's pick and starts its round then.
  assign admit_aging = ((admit_older & last_pass) != '0);

  // Tile table
  fz_governor_tiles u_tiles (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_gov_req            (regs_gov_req),
    .gov_regs_rsp            (gov_regs_rsp),
    .sink_gov_loaded_valid   (sink_gov_loaded_valid),
    .sink_gov_loaded_tile    (sink_gov_loaded_tile),
    .sink_gov_loaded_type    (sink_gov_loaded_type),
    .admit_tiles_claim_valid (admit_valid),
    .admit_tiles_claim_stream(admit_stream),
    .admit_tiles_claim_set   (admit_set),
    .gov_tiles_release_valid (release_valid),
    .gov_tiles_release_stream(release_stream),
    .gov_tiles_pause_valid   (paused_apply),
    .gov_tiles_pause_stream  (paused_stream),
    .gov_tiles_resume_valid  (resume_apply),
    .gov_tiles_resume_stream (resume_stream),
    .tiles_type              (tiles_type),
    .tiles_type_valid        (tiles_type_valid),
    .tiles_harvested         (tiles_harvested),
    .tiles_busy              (tiles_busy),
    .tiles_paused            (tiles_paused)
  );

  // Weight of each opened stream, computed once the tile table is complete
  fz_governor_weight u_weight (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .stream_gov_open_valid (stream_gov_open_valid),
    .stream_gov_open_stream(stream_gov_open_stream),
    .gov_weight_hold       (!dist_gov_repair_done),
    .gov_addr              (addr_q),
    .gov_tile_weight       (tile_weight_q),
    .tiles_type            (tiles_type),
    .tiles_type_valid      (tiles_type_valid),
    .tiles_harvested       (tiles_harvested),
    .weight_valid          (weight_valid),
    .weight_stream         (weight_stream),
    .weight_tiles          (weight_tiles),
    .weight_value          (weight_value),
    .weight_queue_count    (weight_queue_count),
    .weight_queue_ready    (weight_queue_ready)
  );

  // Admission
  fz_governor_admit u_admit (
    .clk                (clk),
    .rst_n              (rst_n),
    .weight_valid       (weight_valid),
    .weight_stream      (weight_stream),
    .gov_admit_hold     (admit_hold),
    .gov_aged           (aged),
    .gov_aging          (admit_aging),
    .gov_addr           (addr_q),
    .gov_weight         (weight_q),
    .gov_weight_fit     (admit_weight_fit),
    .gov_admit_fits     (admit_fits),
    .gov_over_budget    (admit_over_budget),
    .gov_release_valid  (release_valid),
    .admit_age_candidate(admit_age_candidate),
    .age_admit_pick     (age_admit_pick),
    .tiles_type         (tiles_type),
    .tiles_type_valid   (tiles_type_valid),
    .tiles_busy         (tiles_busy),
    .tiles_paused       (tiles_paused),
    .admit_valid        (admit_valid),
    .admit_stream       (admit_stream),
    .admit_weight       (admit_weight),
    .admit_set          (admit_set),
    .admit_flag_valid   (admit_flag_valid),
    .admit_flag_stream  (admit_flag_stream),
    .admit_flag_value   (admit_flag_value)
  );

  // Age order
  fz_governor_age u_age (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .stream_gov_open_valid (stream_gov_open_valid),
    .stream_gov_open_stream(stream_gov_open_stream),
    .age_pause_candidate   (pause_candidate),
    .age_pause_youngest    (pause_youngest),
    .age_resume_candidate  (resume_candidate),
    .age_resume_oldest     (resume_oldest),
    .admit_age_candidate   (admit_age_candidate),
    .age_admit_pick        (age_admit_pick),
    .age_admit_onehot      (admit_onehot_q),
    .age_admit_older       (admit_older)
  );

  // Cycle time for stamps, counted a byte at a time. The count drives every stamp and the
  // scan, so each byte takes its carry from a flag registered a cycle ahead rather than from
  // a carry chain behind that load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      now_carry_q <= '0;
    end else begin
      now_q[7:0] <= now_q[7:0] + 8'd1;
      now_q[15:8] <= now_q[15:8] + 8'(now_carry_q[0]);
      now_q[23:16] <= now_q[23:16] + 8'(now_carry_q[1]);
      now_q[31:24] <= now_q[31:24] + 8'(now_carry_q[2]);
      now_carry_q[0] <= (now_q[7:0] == 8'hfe);
      now_carry_q[1] <= (now_q[15:0] == 16'hfffe);
      now_carry_q[2] <= (now_q[23:0] == 24'hfffffe);
    end
  end

  // Pause and resume
  fz_governor_decrease u_decrease (
    .clk                (clk),
    .rst_n              (rst_n),
    .gov_admitted       (admitted),
    .gov_pausing        (pausing),
    .gov_paused         (paused),
    .gov_mbist          (mbist_q),
    .gov_empty_set      (empty_set_q),
    .gov_end_injected   (end_injected_q),
    .gov_weight_ok      (weight_ok),
    .gov_answered       (answered),
    .gov_finished       (finished),
    .gov_weight         (weight_q),
    .gov_charged        (charged_q),
    .gov_total          (total_q),
    .gov_live_budget    (live_q),
    .gov_target         (target_q),
    .gov_budget_pending (budget_pending),
    .gov_timeout_hit    (timeout_hit),
    .gov_release_hit    (release_hit),
    .msg_gov_paused_busy(msg_gov_paused_busy),
    .gov_paused_valid   (gov_paused_valid),
    .gov_paused_stream  (gov_paused_stream),
    .pause_candidate    (pause_candidate),
    .pause_youngest     (pause_youngest),
    .resume_candidate   (resume_candidate),
    .resume_oldest      (resume_oldest),
    .pause_apply        (pause_apply),
    .pause_stream       (pause_stream),
    .pause_pick_q       (pause_pick_q),
    .pause_weight_q     (pause_weight_q),
    .paused_apply       (paused_apply),
    .paused_stream      (paused_stream),
    .paused_pick_q      (paused_pick_q),
    .paused_weight_q    (paused_weight_q),
    .resume_apply       (resume_apply),
    .resume_stream      (resume_stream),
    .resume_pick_q      (resume_pick_q),
    .resume_weight_q    (resume_weight_q)
  );

  // Release of finished and cleared streams
  fz_governor_release u_release (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .gov_admitted          (admitted),
    .gov_pausing           (pausing),
    .gov_paused            (paused),
    .gov_error             (error_state),
    .gov_held              (held_q),
    .gov_end_injected      (end_injected_q),
    .gov_done_none         (done_none),
    .gov_weight            (weight_q),
    .stats_gov_clear_valid (stats_gov_clear_valid),
    .stats_gov_clear_stream(stats_gov_clear_stream),
    .release_valid         (release_valid),
    .release_stream        (release_stream),
    .release_onehot        (release_onehot),
    .release_weight        (release_weight),
    .release_charged       (release_charged),
    .release_pausing       (release_pausing),
    .release_error         (release_error),
    .release_next_valid    (release_next_valid),
    .release_next_onehot   (release_next_onehot)
  );

  // Completion timeout
  fz_governor_timeout u_timeout (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_gov_timeout       (regs_ctrl_cfg.stream_timeout),
    .gov_admitted           (admitted),
    .gov_pausing            (pausing),
    .gov_end_injected       (end_injected_q),
    .gov_now                (now_q),
    .gov_end_stamp          (end_stamp_q),
    .gov_weight             (weight_q),
    .gov_touched            (touched),
    .gov_release_next_valid (release_next_valid),
    .gov_release_next_onehot(release_next_onehot),
    .timeout_valid          (timeout_valid),
    .timeout_stream         (timeout_stream),
    .timeout_pausing        (timeout_pausing),
    .scan_onehot_q          (scan_onehot_q),
    .scan_weight_q          (scan_weight_q)
  );

  // Streams whose state an event of this cycle may move, left to the next scan
  assign touched = pause_pick_q | paused_pick_q | resume_pick_q | release_hit | end_hit | open_hit;

  // Totals and live budget
  fz_governor_totals u_totals (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_gov_budget (regs_ctrl_cfg.budget),
    .resume_apply    (resume_apply),
    .resume_weight   (resume_weight_q),
    .pause_apply     (pause_apply),
    .pause_weight    (pause_weight_q),
    .paused_apply    (paused_apply),
    .paused_weight   (paused_weight_q),
    .timeout_valid   (timeout_valid),
    .timeout_pausing (timeout_pausing),
    .timeout_weight  (scan_weight_q),
    .release_valid   (release_valid),
    .release_charged (release_charged),
    .release_pausing (release_pausing),
    .release_weight  (release_weight),
    .admit_valid     (admit_valid),
    .admit_weight    (admit_weight),
    .gov_open_hit    (open_hit),
    .gov_weight_hit  (weight_hit),
    .gov_weight_value(weight_value),
    .gov_weight      (weight_q),
    .charged_q       (charged_q),
    .pausing_weight  (pausing_weight),
    .total_q         (total_q),
    .live_q          (live_q),
    .target_q        (target_q),
    .budget_pending_q(budget_pending_q),
    .weight_ok_q     (weight_ok_q),
    .admit_weight_fit(admit_weight_fit),
    .admit_fits      (admit_fits),
    .admit_over_budget(admit_over_budget)
  );

  // Per-stream events of this cycle
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_hit
    assign open_hit[stream] = stream_gov_open_valid && (stream_gov_open_stream == STREAM_W'(stream));
    assign weight_hit[stream] = weight_valid && (weight_stream == STREAM_W'(stream));
    assign end_hit[stream] = stream_gov_end_valid && (stream_gov_end_stream == STREAM_W'(stream));
    assign admit_hit[stream] = admit_valid && (admit_stream == STREAM_W'(stream));
    assign pause_hit[stream] = pause_apply && pause_pick_q[stream];
    assign paused_hit[stream] = paused_apply && paused_pick_q[stream];
    assign resume_hit[stream] = resume_apply && resume_pick_q[stream];
    assign timeout_hit[stream] = timeout_valid && scan_onehot_q[stream];
    assign release_hit[stream] = release_valid && release_onehot[stream];
    assign done_hit[stream] = sink_gov_done_valid && (sink_gov_done_stream == STREAM_W'(stream))
                           && (done_left_q[stream] != '0)
                           && (admitted[stream] || pausing[stream]
                               || (error_state[stream] && held_q[stream]));
    assign answer_hit[stream] = pausing[stream] && (answer_left_q[stream] != '0)
                             && (done_hit[stream]
                                 || (sink_gov_paused_valid
                                     && (sink_gov_paused_stream == STREAM_W'(stream))));
  end

  // Stream states
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_state
    logic [TILE_COUNT_W-1:0] done_left_next;

    assign done_left_next = done_left_q[stream] - TILE_COUNT_W'(done_hit[stream]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[stream] <= STREAM_FREE;
        held_q[stream] <= 1'b0;
        end_injected_q[stream] <= 1'b0;
        mbist_q[stream] <= 1'b0;
        empty_set_q[stream] <= 1'b0;
        addr_q[stream] <= '0;
        tile_weight_q[stream] <= '0;
        weight_q[stream] <= '0;
        tiles_q[stream] <= '0;
        done_left_q[stream] <= '0;
        answer_left_q[stream] <= '0;
        pass_q[stream] <= '0;
        flag_q[stream] <= 1'b0;
        paused_cycles_q[stream] <= '0;
      end else if (open_hit[stream]) begin
        state_q[stream] <= STREAM_QUEUED;
        held_q[stream] <= 1'b0;
        end_injected_q[stream] <= 1'b0;
        mbist_q[stream] <= stream_gov_open_mbist;
        empty_set_q[stream] <= 1'b0;
        addr_q[stream] <= stream_gov_open_addr;
        tile_weight_q[stream] <= stream_gov_open_weight;
        weight_q[stream] <= '0;
        tiles_q[stream] <= '0;
        done_left_q[stream] <= '0;
        answer_left_q[stream] <= '0;
        pass_q[stream] <= '0;
        flag_q[stream] <= 1'b0;
        paused_cycles_q[stream] <= '0;
      end else begin
        if (weight_hit[stream]) begin
          weight_q[stream] <= weight_value;
          tiles_q[stream] <= weight_tiles;
          empty_set_q[stream] <= (weight_tiles == '0);
        end
        if (end_hit[stream]) begin
          end_injected_q[stream] <= 1'b1;
        end

        // Done and paused answers
        done_left_q[stream] <= admit_hit[stream] ? tiles_q[stream] : done_left_next;
        if (pause_hit[stream]) begin
          answer_left_q[stream] <= done_left_next;
        end else if (answer_hit[stream]) begin
          answer_left_q[stream] <= answer_left_q[stream] - 1'b1;
        end

        // Passed over by a younger admission
        if (queued[stream] && admit_older[stream] && (pass_q[stream] != '1)) begin
          pass_q[stream] <= pass_q[stream] + 1'b1;
        end
        if (admit_hit[stream]) begin
          flag_q[stream] <= 1'b0;
        end else if (admit_flag_valid && (admit_flag_stream == STREAM_W'(stream))) begin
          flag_q[stream] <= admit_flag_value;
        end

        if (pausing[stream] || paused[stream]) begin
          paused_cycles_q[stream] <= paused_cycles_q[stream] + 32'd1;
        end

        // State moves, at most one per stream and cycle
        if (admit_hit[stream]) begin
          state_q[stream] <= STREAM_ADMITTED;
        end else if (timeout_hit[stream]) begin
          state_q[stream] <= STREAM_ERROR;
          held_q[stream] <= 1'b1;
        end else if (release_hit[stream]) begin
          held_q[stream] <= 1'b0;
          if (state_q[stream] != STREAM_ERROR) begin
            state_q[stream] <= STREAM_DONE;
          end
        end else if (pause_hit[stream]) begin
          state_q[stream] <= STREAM_PAUSING;
        end else if (paused_hit[stream]) begin
          state_q[stream] <= STREAM_PAUSED;
        end else if (resume_hit[stream]) begin
          state_q[stream] <= STREAM_ADMITTED;
        end
      end
    end
  end

  // Stamps: the timeout counts from the end marker, from the pause, or from the resume
  always_ff @(posedge clk) begin
    if (admit_valid) begin
      admit_stamp_q[admit_stream] <= now_q;
    end
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (end_hit[stream] || pause_hit[stream] || resume_hit[stream] || release_hit[stream]) begin
        end_stamp_q[stream] <= now_q;
      end
    end
  end

  // Admission one-hot for the pass counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_onehot_q <= '0;
    end else begin
      admit_onehot_q <= admit_hit;
    end
  end

  // Stream events and commands to stream control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gov_stream_admit_valid <= 1'b0;
      gov_stream_admit_stream <= '0;
      gov_stream_abort_valid <= 1'b0;
      gov_stream_abort_stream <= '0;
      gov_stream_release_valid <= 1'b0;
      gov_stream_release_stream <= '0;
      gov_done_valid <= 1'b0;
      gov_done_stream <= '0;
      gov_error_valid <= 1'b0;
      gov_error_stream <= '0;
      gov_stream_pause_valid <= 1'b0;
      gov_stream_pause_stream <= '0;
      gov_stream_resume_valid <= 1'b0;
      gov_stream_resume_stream <= '0;
      gov_paused_valid <= 1'b0;
      gov_paused_stream <= '0;
    end else begin
      gov_stream_admit_valid <= admit_valid;
      gov_stream_admit_stream <= admit_stream;
      gov_stream_abort_valid <= timeout_valid;
      gov_stream_abort_stream <= timeout_stream;
      gov_stream_release_valid <= release_valid;
      gov_stream_release_stream <= release_stream;
      gov_done_valid <= release_valid && !release_error;
      gov_done_stream <= release_stream;
      gov_error_valid <= timeout_valid;
      gov_error_stream <= timeout_stream;
      gov_stream_pause_valid <= pause_apply;
      gov_stream_pause_stream <= pause_stream;
      gov_stream_resume_valid <= resume_apply;
      gov_stream_resume_stream <= resume_stream;
      gov_paused_valid <= paused_apply;
      gov_paused_stream <= paused_stream;
    end
  end

  // Stream window lookups
  assign gov_stats_state = state_q[stats_stream];
  assign gov_stats_held = held_q[stats_stream];
  assign gov_stats_done_left = 9'(done_left_q[stats_stream]);
  assign gov_stats_admit_stamp = admit_stamp_q[stats_stream];
  assign gov_stats_end_stamp = end_stamp_q[stats_stream];
  assign gov_stats_now = now_q;
  assign gov_stats_weight = weight_q[stats_stream];
  assign gov_stats_paused_cycles = paused_cycles_q[stats_stream];
  assign gov_stats_flagged = flagged[stats_stream];

  // Status
  always_comb begin
    ctrl_regs_status = '0;
    ctrl_regs_status.live_budget = live_q;
    ctrl_regs_status.admitted_weight = charged_q[BUDGET_W-1:0];
    ctrl_regs_status.pausing_weight = pausing_weight;
    ctrl_regs_status.budget_pending = budget_pending;
    ctrl_regs_status.repair_done = dist_gov_repair_done;
    ctrl_regs_status.admission_held = !dist_gov_repair_done;
    ctrl_regs_status.stream_flagged = (flagged != '0);
    ctrl_regs_status.stream_error = (error_state != '0);
  end

endmodule
