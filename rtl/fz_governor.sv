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

  localparam int unsigned SCAN_STAGES = 5;
  localparam int unsigned TOTAL_W = BUDGET_W + 2;
  localparam int unsigned PASS_W = 8;

  // One-hot to stream number
  function automatic logic [STREAM_W-1:0] encode(input logic [STREAMS-1:0] onehot);
    logic [STREAM_W-1:0] stream_number;
    stream_number = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (onehot[stream]) begin
        stream_number |= STREAM_W'(stream);
      end
    end
    return stream_number;
  endfunction

  // Weight of a one-hot stream
  function automatic logic [BUDGET_W-1:0] pick_weight(input logic [STREAMS-1:0] onehot,
                                                      input logic [STREAMS-1:0][BUDGET_W-1:0] weights);
    logic [BUDGET_W-1:0] weight;
    weight = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      weight |= weights[stream] & {BUDGET_W{onehot[stream]}};
    end
    return weight;
  endfunction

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
  logic [STREAMS-1:0]             complete_ready;
  logic [STREAMS-1:0]             complete_first;
  logic                           complete_pick_valid_q;
  logic [STREAM_W-1:0]            complete_pick_stream_q;
  logic [STREAMS-1:0]             complete_pick_onehot_q;
  logic [BUDGET_W-1:0]            complete_pick_weight_q;

  logic [STREAMS-1:0]             queued;
  logic [STREAMS-1:0]             admitted;
  logic [STREAMS-1:0]             pausing;
  logic [STREAMS-1:0]             paused;
  logic [STREAMS-1:0]             error_state;
  logic [STREAMS-1:0]             weight_ok;
  logic [STREAMS-1:0]             weight_ok_q;
  logic [STREAMS-1:0]             aged;
  logic [STREAMS-1:0]             flagged;

  logic [31:0]                    now_q;
  logic [BUDGET_W:0]              charged_q;
  logic [BUDGET_W:0]              pausing_q;
  logic [BUDGET_W:0]              total_q;
  logic [BUDGET_W-1:0]            live_q;
  logic [BUDGET_W-1:0]            live_next;
  logic                           live_update;
  logic [BUDGET_W-1:0]            target_q;
  logic                           budget_pending_q;
  logic [BUDGET_W-1:0]            target;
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
  logic                           release_by_clear;
  logic                           clear_pending_q;
  logic [STREAM_W-1:0]            clear_stream_q;
  logic                           clear_ready;
  logic                           clear_pick_valid_q;
  logic [STREAM_W-1:0]            clear_pick_stream_q;
  logic [STREAMS-1:0]             clear_pick_onehot_q;
  logic [BUDGET_W-1:0]            clear_pick_weight_q;

  logic [STREAMS-1:0]             pause_candidate;
  logic [STREAMS-1:0]             pause_youngest;
  logic                           pause_over;
  logic [TOTAL_W-1:0]             pause_remaining;
  logic                           pause_pick_valid_q;
  logic [STREAMS-1:0]             pause_pick_q;
  logic [BUDGET_W-1:0]            pause_weight_q;
  logic                           pause_apply;
  logic [STREAM_W-1:0]            pause_stream;

  logic [STREAMS-1:0]             paused_ready;
  logic [STREAMS-1:0]             paused_first;
  logic                           paused_pick_valid_q;
  logic [STREAMS-1:0]             paused_pick_q;
  logic [BUDGET_W-1:0]            paused_weight_q;
  logic                           paused_apply;
  logic [STREAM_W-1:0]            paused_stream;

  logic [STREAMS-1:0]             resume_candidate;
  logic [STREAMS-1:0]             resume_oldest;
  logic                           resume_pick_valid_q;
  logic [STREAMS-1:0]             resume_pick_q;
  logic [BUDGET_W-1:0]            resume_weight_q;
  logic                           resume_fits;
  logic                           resume_event_busy;
  logic                           resume_apply;
  logic [STREAM_W-1:0]            resume_stream;

  logic [STREAM_W-1:0]            scan_index_q;
  logic [SCAN_STAGES-1:0]         scan_valid_q;
  logic [STREAM_W-1:0]            scan_stream_q [SCAN_STAGES];
  logic [31:0]                    scan_stamp_q;
  logic [16:0]                    scan_low_q;
  logic [15:0]                    scan_high_q;
  logic [31:0]                    scan_age_q;
  logic                           scan_high_greater_q;
  logic                           scan_high_equal_q;
  logic                           scan_low_greater_q;
  logic [BUDGET_W-1:0]            scan_weight_q;
  logic                           scan_touched;
  logic                           scan_eligible_q;
  logic                           scan_pausing_q;
  logic [STREAMS-1:0]             scan_onehot_q;
  logic                           timeout_valid;
  logic [STREAM_W-1:0]            timeout_stream;
  logic                           timeout_pausing;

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

  logic [TOTAL_W-1:0]             charged_add;
  logic [TOTAL_W-1:0]             charged_sub;
  logic [TOTAL_W-1:0]             pausing_add;
  logic [TOTAL_W-1:0]             pausing_sub;
  logic [TOTAL_W-1:0]             total_add;
  logic [TOTAL_W-1:0]             total_sub;
  logic [TOTAL_W-1:0]             total_next;
  logic [TOTAL_W-1:0]             charged_next;
  logic [BUDGET_W:0]              total_admitted;
  logic [BUDGET_W:0]              charged_admitted;
  logic [BUDGET_W-1:0]            release_weight;
  logic [STREAMS-1:0]             release_onehot;
  logic                           release_charged;
  logic                           release_pausing;
  logic                           release_error;

  assign target = target_q;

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
    assign flagged[stream] = (flag_q[stream] && queued[stream]) || (paused[stream] && !weight_ok[stream]);
  end

  // Admission waits for repair-done, for a lower budget to take effect and for paused streams
  assign budget_pending = budget_pending_q;
  assign resume_block = ((paused & weight_ok) != '0);
  assign admit_hold = !dist_gov_repair_done || budget_pending || resume_block;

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
    .gov_addr           (addr_q),
    .gov_weight         (weight_q),
    .gov_charged_total  (total_q),
    .gov_live_budget    (live_q),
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

  // Cycle time for stamps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 32'd1;
    end
  end

  // Decrease: pick the youngest stream that may pause while the others stay over the target.
  // The pick of the previous cycle is applied now, so its weight is taken off here.
  assign pause_candidate = admitted & (mbist_q | ~end_injected_q) & ~pause_pick_q;
  assign pause_remaining = TOTAL_W'(charged_q) - (pause_pick_valid_q ? TOTAL_W'(pause_weight_q) : '0);
  assign pause_over = (pause_remaining > TOTAL_W'(target));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_pick_valid_q <= 1'b0;
      pause_pick_q <= '0;
      pause_weight_q <= '0;
    end else begin
      pause_pick_valid_q <= budget_pending && pause_over && (pause_youngest != '0);
      pause_pick_q <= (budget_pending && pause_over) ? pause_youngest : '0;
      pause_weight_q <= pick_weight(pause_youngest, weight_q);
    end
  end

  assign pause_apply = pause_pick_valid_q && budget_pending
                    && ((pause_pick_q & admitted & ~timeout_hit & ~release_hit) != '0);
  assign pause_stream = encode(pause_pick_q);

  // Pausing streams whose every tile has answered become paused, one per cycle
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_paused_ready
    assign paused_ready[stream] = pausing[stream] && (answer_left_q[stream] == '0)
                               && !((done_left_q[stream] == '0) && end_injected_q[stream])
                               && !paused_pick_q[stream];
  end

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
      paused_weight_q <= pick_weight(paused_first, weight_q);
    end
  end

  assign paused_apply = paused_pick_valid_q
                     && ((paused_pick_q & pausing & ~timeout_hit & ~release_hit) != '0);
  assign paused_stream = encode(paused_pick_q);

  // Resume: the oldest paused stream within the live budget, once no decrease is pending. The
  // pick of the previous cycle is applied only while it is still the oldest, so a stream that
  // became paused meanwhile is never overtaken.
  assign resume_candidate = paused & weight_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_pick_valid_q <= 1'b0;
      resume_pick_q <= '0;
      resume_weight_q <= '0;
    end else begin
      resume_pick_valid_q <= (resume_oldest != '0);
      resume_pick_q <= resume_oldest;
      resume_weight_q <= pick_weight(resume_oldest, weight_q);
    end
  end

  // Hold a resume until the stream's paused event has left, so its events keep their order
  assign resume_fits = (TOTAL_W'(total_q) + TOTAL_W'(resume_weight_q) <= TOTAL_W'(live_q));
  assign resume_event_busy = ((resume_pick_q & msg_gov_paused_busy) != '0)
                          || (gov_paused_valid && (gov_paused_stream == resume_stream));
  assign resume_apply = resume_pick_valid_q && !budget_pending && resume_fits && !resume_event_busy
                     && ((resume_pick_q & resume_oldest & ~release_hit) != '0);
  assign resume_stream = encode(resume_pick_q);

  // Streams with every done response in. The lowest stream number is picked a cycle ahead
  // with its weight, so the release that follows reaches the totals from registers.
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_complete
    assign complete_ready[stream] = (done_left_q[stream] == '0)
                                 && (((admitted[stream] || pausing[stream] || paused[stream])
                                      && end_injected_q[stream])
                                     || (error_state[stream] && held_q[stream]))
                                 && !release_hit[stream];
  end

  always_comb begin
    complete_first = '0;
    for (int stream = STREAMS - 1; stream >= 0; stream--) begin
      if (complete_ready[stream]) begin
        complete_first = '0;
        complete_first[stream] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_pick_valid_q <= 1'b0;
      complete_pick_stream_q <= '0;
      complete_pick_onehot_q <= '0;
      complete_pick_weight_q <= '0;
    end else begin
      complete_pick_valid_q <= (complete_ready != '0);
      complete_pick_stream_q <= encode(complete_first);
      complete_pick_onehot_q <= complete_first;
      complete_pick_weight_q <= pick_weight(complete_first, weight_q);
    end
  end

  // Release by a write of 0 to the state word, when no finished stream is picked. The
  // pick is made a cycle ahead as well, and nothing can release or reopen the stream
  // in between, because it stays in error and held.
  assign clear_ready = clear_pending_q && !stats_gov_clear_valid
                    && (state_q[clear_stream_q] == STREAM_ERROR) && held_q[clear_stream_q]
                    && !release_hit[clear_stream_q] && (complete_ready == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pick_valid_q <= 1'b0;
      clear_pick_stream_q <= '0;
      clear_pick_onehot_q <= '0;
      clear_pick_weight_q <= '0;
    end else begin
      clear_pick_valid_q <= clear_ready;
      clear_pick_stream_q <= clear_stream_q;
      clear_pick_onehot_q <= STREAMS'(1) << clear_stream_q;
      clear_pick_weight_q <= weight_q[clear_stream_q];
    end
  end

  always_comb begin
    release_valid = complete_pick_valid_q || clear_pick_valid_q;
    release_by_clear = !complete_pick_valid_q && clear_pick_valid_q;
    release_stream = release_by_clear ? clear_pick_stream_q : complete_pick_stream_q;
    release_onehot = release_by_clear ? clear_pick_onehot_q : complete_pick_onehot_q;
    release_weight = release_by_clear ? clear_pick_weight_q : complete_pick_weight_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= 1'b0;
      clear_stream_q <= '0;
    end else if (stats_gov_clear_valid) begin
      clear_pending_q <= 1'b1;
      clear_stream_q <= stats_gov_clear_stream;
    end else if ((release_by_clear && (clear_pick_stream_q == clear_stream_q))
                 || !held_q[clear_stream_q]) begin
      clear_pending_q <= 1'b0;
    end
  end

  // Completion timeout, one stream per cycle. The age subtract and the compare are split
  // into 16-bit halves over two stages each to keep the carry chains short.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index_q <= '0;
      scan_valid_q <= '0;
      scan_stamp_q <= '0;
      scan_low_q <= '0;
      scan_high_q <= '0;
      scan_age_q <= '0;
      scan_high_greater_q <= 1'b0;
      scan_high_equal_q <= 1'b0;
      scan_low_greater_q <= 1'b0;
      scan_weight_q <= '0;
      scan_onehot_q <= '0;
      scan_eligible_q <= 1'b0;
      scan_pausing_q <= 1'b0;
      for (int stage = 0; stage < SCAN_STAGES; stage++) begin
        scan_stream_q[stage] <= '0;
      end
    end else begin
      scan_index_q <= scan_index_q + 1'b1;

      // Read the stamp
      scan_valid_q[0] <= (admitted[scan_index_q] && end_injected_q[scan_index_q])
                      || pausing[scan_index_q];
      scan_stream_q[0] <= scan_index_q;
      scan_stamp_q <= end_stamp_q[scan_index_q];

      // Subtract the halves
      scan_valid_q[1] <= scan_valid_q[0];
      scan_stream_q[1] <= scan_stream_q[0];
      scan_low_q <= {1'b0, now_q[15:0]} - {1'b0, scan_stamp_q[15:0]};
      scan_high_q <= now_q[31:16] - scan_stamp_q[31:16];

      // Take the borrow
      scan_valid_q[2] <= scan_valid_q[1];
      scan_stream_q[2] <= scan_stream_q[1];
      scan_age_q <= {scan_high_q - 16'(scan_low_q[16]), scan_low_q[15:0]};

      // Compare the halves
      scan_valid_q[3] <= scan_valid_q[2] && (regs_ctrl_cfg.stream_timeout != '0);
      scan_stream_q[3] <= scan_stream_q[2];
      scan_high_greater_q <= (scan_age_q[31:16] > regs_ctrl_cfg.stream_timeout[31:16]);
      scan_high_equal_q <= (scan_age_q[31:16] == regs_ctrl_cfg.stream_timeout[31:16]);
      scan_low_greater_q <= (scan_age_q[15:0] > regs_ctrl_cfg.stream_timeout[15:0]);

      // Join, and take the stream's state for the next cycle
      scan_valid_q[4] <= scan_valid_q[3]
                      && (scan_high_greater_q || (scan_high_equal_q && scan_low_greater_q));
      scan_stream_q[4] <= scan_stream_q[3];
      scan_onehot_q <= STREAMS'(1) << scan_stream_q[3];
      scan_weight_q <= weight_q[scan_stream_q[3]];
      scan_eligible_q <= ((admitted[scan_stream_q[3]] && end_injected_q[scan_stream_q[3]])
                          || pausing[scan_stream_q[3]])
                      && !scan_touched;
      scan_pausing_q <= pausing[scan_stream_q[3]];
    end
  end

  // The state taken in the join stage holds in the next cycle unless an event of that cycle
  // may move the stream. Such a stream is left to the next scan, when its stamp has been
  // renewed or its state check sees the move. Every pick is counted, applied or not, because
  // the apply decisions come late in the cycle.
  assign scan_touched = pause_pick_q[scan_stream_q[3]] || paused_pick_q[scan_stream_q[3]]
                     || resume_pick_q[scan_stream_q[3]] || release_hit[scan_stream_q[3]]
                     || end_hit[scan_stream_q[3]] || open_hit[scan_stream_q[3]];

  // A timed-out stream is decided from registers, apart from its own release in this cycle
  assign timeout_stream = scan_stream_q[4];
  assign timeout_pausing = scan_pausing_q;
  assign timeout_valid = scan_valid_q[4] && scan_eligible_q
                      && !(release_valid && ((release_onehot & scan_onehot_q) != '0));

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

  // Totals: admitted and error streams that hold their tiles, and pausing streams
  // Class of the released stream, from its registered one-hot rather than a read of the state
  // table by number
  assign release_charged = ((release_onehot & (admitted | error_state)) != '0);
  assign release_pausing = ((release_onehot & pausing) != '0);
  assign release_error = ((release_onehot & error_state) != '0);

  always_comb begin
    charged_add = '0;
    charged_sub = '0;
    pausing_add = '0;
    pausing_sub = '0;
    total_add = '0;
    total_sub = '0;
    if (resume_apply) begin
      charged_add += TOTAL_W'(resume_weight_q);
      total_add += TOTAL_W'(resume_weight_q);
    end
    if (pause_apply) begin
      charged_sub += TOTAL_W'(pause_weight_q);
      pausing_add += TOTAL_W'(pause_weight_q);
    end
    if (paused_apply) begin
      pausing_sub += TOTAL_W'(paused_weight_q);
      total_sub += TOTAL_W'(paused_weight_q);
    end
    if (timeout_valid && timeout_pausing) begin
      charged_add += TOTAL_W'(scan_weight_q);
      pausing_sub += TOTAL_W'(scan_weight_q);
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

  // The live budget follows a raise at once and a lower target once the totals fit
  assign live_update = !budget_pending || (total_q <= (BUDGET_W + 1)'(target));
  assign live_next = live_update ? target : live_q;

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
        live_q <= target;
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
      target_q <= regs_ctrl_cfg.budget;
      budget_pending_q <= (regs_ctrl_cfg.budget < live_next);
    end
  end

  // Compare each stream's next weight with the next live budget, so that the resume pick and
  // the admission hold start from registers
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_weight_ok
    logic [BUDGET_W-1:0] weight_next;

    assign weight_next = open_hit[stream] ? '0 : (weight_hit[stream] ? weight_value : weight_q[stream]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight_ok_q[stream] <= 1'b1;
      end else begin
        weight_ok_q[stream] <= (weight_next <= live_next);
      end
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
    ctrl_regs_status.pausing_weight = pausing_q[BUDGET_W-1:0];
    ctrl_regs_status.budget_pending = budget_pending;
    ctrl_regs_status.repair_done = dist_gov_repair_done;
    ctrl_regs_status.admission_held = !dist_gov_repair_done;
    ctrl_regs_status.stream_flagged = (flagged != '0);
    ctrl_regs_status.stream_error = (error_state != '0);
  end

endmodule
