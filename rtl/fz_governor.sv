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

  // Responses
  input  logic                      sink_gov_done_valid,
  input  logic [STREAM_W-1:0]       sink_gov_done_stream,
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
  input  logic                      stats_gov_clear_valid,
  input  logic [STREAM_W-1:0]       stats_gov_clear_stream,

  // Status
  output fz_ctrl_status_t           ctrl_regs_status
);

  localparam int unsigned SCAN_STAGES = 3;

  fz_stream_state_e               state_q [STREAMS];
  logic [STREAMS-1:0]             held_q;
  logic [STREAMS-1:0]             end_injected_q;
  fz_mcast_addr_t [STREAMS-1:0]   addr_q;
  logic [STREAMS-1:0][WEIGHT_W-1:0] tile_weight_q;
  logic [STREAMS-1:0][BUDGET_W-1:0] weight_q;
  logic [TILE_COUNT_W-1:0]        tiles_q [STREAMS];
  logic [TILE_COUNT_W-1:0]        done_left_q [STREAMS];
  logic [31:0]                    admit_stamp_q [STREAMS];
  logic [31:0]                    end_stamp_q [STREAMS];
  logic [STREAMS-1:0]             complete_q;
  logic [STREAMS-1:0]             error_state;

  logic [31:0]                    now_q;
  logic [BUDGET_W:0]              charged_q;
  logic [BUDGET_W-1:0]            live_q;
  logic                           budget_lower;
  logic                           admit_hold;

  logic [NUM_TILES-1:0][3:0]      tiles_type;
  logic [NUM_TILES-1:0]           tiles_type_valid;
  logic [NUM_TILES-1:0]           tiles_harvested;
  logic [NUM_TILES-1:0]           tiles_busy;

  logic                           weight_valid;
  logic                           weight_ready;
  logic [STREAM_W-1:0]            weight_stream;
  logic [TILE_COUNT_W-1:0]        weight_tiles;
  logic [BUDGET_W-1:0]            weight_value;
  logic [STREAM_W:0]              weight_queue_count;

  logic                           admit_valid;
  logic [STREAM_W-1:0]            admit_stream;
  logic [NUM_TILES-1:0]           admit_set;

  logic                           release_valid;
  logic [STREAM_W-1:0]            release_stream;
  logic                           release_by_clear;
  logic                           clear_pending_q;
  logic [STREAM_W-1:0]            clear_stream_q;

  logic [STREAM_W-1:0]            scan_index_q;
  logic [SCAN_STAGES-1:0]         scan_valid_q;
  logic [STREAM_W-1:0]            scan_stream_q [SCAN_STAGES];
  logic [31:0]                    scan_stamp_q;
  logic [31:0]                    scan_age_q;
  logic                           timeout_valid;

  logic [BUDGET_W:0]              charge_add;
  logic [BUDGET_W:0]              charge_sub;

  // Admission is held until repair-done and while a lower budget waits to take effect
  assign budget_lower = (regs_ctrl_cfg.budget < live_q);
  assign admit_hold = !dist_gov_repair_done || budget_lower;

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
    .tiles_type              (tiles_type),
    .tiles_type_valid        (tiles_type_valid),
    .tiles_harvested         (tiles_harvested),
    .tiles_busy              (tiles_busy)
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
    .weight_ready          (weight_ready),
    .weight_stream         (weight_stream),
    .weight_tiles          (weight_tiles),
    .weight_value          (weight_value),
    .weight_queue_count    (weight_queue_count)
  );

  // Admission
  fz_governor_admit u_admit (
    .clk              (clk),
    .rst_n            (rst_n),
    .weight_valid     (weight_valid),
    .weight_ready     (weight_ready),
    .weight_stream    (weight_stream),
    .gov_admit_hold   (admit_hold),
    .gov_addr         (addr_q),
    .gov_weight       (weight_q),
    .gov_charged_total(charged_q),
    .gov_live_budget  (live_q),
    .tiles_type       (tiles_type),
    .tiles_type_valid (tiles_type_valid),
    .tiles_busy       (tiles_busy),
    .admit_valid      (admit_valid),
    .admit_stream     (admit_stream),
    .admit_set        (admit_set)
  );

  // Cycle time for stamps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 32'd1;
    end
  end

  // Streams with every done response in, oldest number first
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_complete
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        complete_q[stream] <= 1'b0;
      end else begin
        complete_q[stream] <= (done_left_q[stream] == '0)
                           && (((state_q[stream] == STREAM_ADMITTED) && end_injected_q[stream])
                               || ((state_q[stream] == STREAM_ERROR) && held_q[stream]))
                           && !(release_valid && (release_stream == STREAM_W'(stream)));
      end
    end
    assign error_state[stream] = (state_q[stream] == STREAM_ERROR);
  end

  always_comb begin
    release_valid = 1'b0;
    release_stream = '0;
    release_by_clear = 1'b0;
    for (int stream = STREAMS - 1; stream >= 0; stream--) begin
      if (complete_q[stream]) begin
        release_valid = 1'b1;
        release_stream = STREAM_W'(stream);
      end
    end
    if (!release_valid && clear_pending_q && (state_q[clear_stream_q] == STREAM_ERROR)
        && held_q[clear_stream_q]) begin
      release_valid = 1'b1;
      release_stream = clear_stream_q;
      release_by_clear = 1'b1;
    end
  end

  // Release by a write of 0 to the state word, after any release of the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= 1'b0;
      clear_stream_q <= '0;
    end else if (stats_gov_clear_valid) begin
      clear_pending_q <= 1'b1;
      clear_stream_q <= stats_gov_clear_stream;
    end else if (release_by_clear || !held_q[clear_stream_q]) begin
      clear_pending_q <= 1'b0;
    end
  end

  // Completion timeout, one stream per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index_q <= '0;
      scan_valid_q <= '0;
      scan_stamp_q <= '0;
      scan_age_q <= '0;
      for (int stage = 0; stage < SCAN_STAGES; stage++) begin
        scan_stream_q[stage] <= '0;
      end
    end else begin
      scan_index_q <= scan_index_q + 1'b1;
      scan_valid_q[0] <= (state_q[scan_index_q] == STREAM_ADMITTED) && end_injected_q[scan_index_q];
      scan_stream_q[0] <= scan_index_q;
      scan_stamp_q <= end_stamp_q[scan_index_q];
      scan_valid_q[1] <= scan_valid_q[0];
      scan_stream_q[1] <= scan_stream_q[0];
      scan_age_q <= now_q - scan_stamp_q;
      scan_valid_q[2] <= scan_valid_q[1] && (regs_ctrl_cfg.stream_timeout != '0)
                      && (scan_age_q > regs_ctrl_cfg.stream_timeout);
      scan_stream_q[2] <= scan_stream_q[1];
    end
  end

  assign timeout_valid = scan_valid_q[2] && (state_q[scan_stream_q[2]] == STREAM_ADMITTED)
                      && !(release_valid && (release_stream == scan_stream_q[2]));

  // Stream states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        state_q[stream] <= STREAM_FREE;
        done_left_q[stream] <= '0;
        tiles_q[stream] <= '0;
      end
      held_q <= '0;
      end_injected_q <= '0;
      addr_q <= '0;
      tile_weight_q <= '0;
      weight_q <= '0;
    end else begin
      if (stream_gov_open_valid) begin
        state_q[stream_gov_open_stream] <= STREAM_QUEUED;
        held_q[stream_gov_open_stream] <= 1'b0;
        end_injected_q[stream_gov_open_stream] <= 1'b0;
        addr_q[stream_gov_open_stream] <= stream_gov_open_addr;
        tile_weight_q[stream_gov_open_stream] <= stream_gov_open_weight;
        weight_q[stream_gov_open_stream] <= '0;
        tiles_q[stream_gov_open_stream] <= '0;
        done_left_q[stream_gov_open_stream] <= '0;
      end
      if (weight_valid && weight_ready) begin
        weight_q[weight_stream] <= weight_value;
        tiles_q[weight_stream] <= weight_tiles;
      end
      if (stream_gov_end_valid) begin
        end_injected_q[stream_gov_end_stream] <= 1'b1;
      end
      if (sink_gov_done_valid && (done_left_q[sink_gov_done_stream] != '0)
          && ((state_q[sink_gov_done_stream] == STREAM_ADMITTED)
              || ((state_q[sink_gov_done_stream] == STREAM_ERROR) && held_q[sink_gov_done_stream]))) begin
        done_left_q[sink_gov_done_stream] <= done_left_q[sink_gov_done_stream] - 1'b1;
      end
      if (admit_valid) begin
        state_q[admit_stream] <= STREAM_ADMITTED;
        done_left_q[admit_stream] <= tiles_q[admit_stream];
      end
      if (timeout_valid) begin
        state_q[scan_stream_q[2]] <= STREAM_ERROR;
        held_q[scan_stream_q[2]] <= 1'b1;
      end
      if (release_valid) begin
        held_q[release_stream] <= 1'b0;
        if (state_q[release_stream] == STREAM_ADMITTED) begin
          state_q[release_stream] <= STREAM_DONE;
        end
      end
    end
  end

  // Stamps
  always_ff @(posedge clk) begin
    if (admit_valid) begin
      admit_stamp_q[admit_stream] <= now_q;
    end
    if (stream_gov_end_valid) begin
      end_stamp_q[stream_gov_end_stream] <= now_q;
    end
    if (release_valid) begin
      end_stamp_q[release_stream] <= now_q;
    end
  end

  // Charged total: admitted streams and streams in error that still hold their tiles
  assign charge_add = admit_valid ? (BUDGET_W + 1)'(weight_q[admit_stream]) : '0;
  assign charge_sub = release_valid ? (BUDGET_W + 1)'(weight_q[release_stream]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_q <= '0;
      live_q <= '0;
    end else begin
      charged_q <= charged_q + charge_add - charge_sub;
      if (!budget_lower || (charged_q + charge_add <= (BUDGET_W + 1)'(regs_ctrl_cfg.budget))) begin
        live_q <= regs_ctrl_cfg.budget;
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
    end else begin
      gov_stream_admit_valid <= admit_valid;
      gov_stream_admit_stream <= admit_stream;
      gov_stream_abort_valid <= timeout_valid;
      gov_stream_abort_stream <= scan_stream_q[2];
      gov_stream_release_valid <= release_valid;
      gov_stream_release_stream <= release_stream;
      gov_done_valid <= release_valid && (state_q[release_stream] == STREAM_ADMITTED);
      gov_done_stream <= release_stream;
      gov_error_valid <= timeout_valid;
      gov_error_stream <= scan_stream_q[2];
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

  // Status
  always_comb begin
    ctrl_regs_status = '0;
    ctrl_regs_status.live_budget = live_q;
    ctrl_regs_status.admitted_weight = charged_q[BUDGET_W-1:0];
    ctrl_regs_status.pausing_weight = '0;
    ctrl_regs_status.budget_pending = budget_lower;
    ctrl_regs_status.repair_done = dist_gov_repair_done;
    ctrl_regs_status.admission_held = !dist_gov_repair_done;
    ctrl_regs_status.stream_flagged = 1'b0;
    ctrl_regs_status.stream_error = (error_state != '0);
  end

endmodule
