// Governor testbench

module tb_governor;
  import fz_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 300000;

  logic                    clk;
  logic                    rst_n;
  fz_ctrl_cfg_t            cfg;
  logic                    repair_done;
  logic                    open_valid;
  logic [STREAM_W-1:0]     open_stream;
  fz_mcast_addr_t          open_addr;
  logic [WEIGHT_W-1:0]     open_weight;
  logic                    end_valid;
  logic [STREAM_W-1:0]     end_stream;
  logic                    admit_valid;
  logic [STREAM_W-1:0]     admit_stream;
  logic                    abort_valid;
  logic [STREAM_W-1:0]     abort_stream;
  logic                    release_valid;
  logic [STREAM_W-1:0]     release_stream;
  logic                    done_event_valid;
  logic [STREAM_W-1:0]     done_event_stream;
  logic                    error_event_valid;
  logic [STREAM_W-1:0]     error_event_stream;
  logic                    done_valid;
  logic [STREAM_W-1:0]     done_stream;
  logic                    loaded_valid;
  logic [TILE_INDEX_W-1:0] loaded_tile;
  logic [3:0]              loaded_type;
  fz_reg_req_t             tile_req;
  fz_reg_rsp_t             tile_rsp;
  logic [STREAM_W-1:0]     look_stream;
  fz_stream_state_e        look_state;
  logic                    look_held;
  logic [8:0]              look_done_left;
  logic [31:0]             look_admit_stamp;
  logic [31:0]             look_end_stamp;
  logic [31:0]             look_now;
  logic [BUDGET_W-1:0]     look_weight;
  logic                    clear_valid;
  logic [STREAM_W-1:0]     clear_stream;
  fz_ctrl_status_t         status;
  logic                    open_mbist;
  logic                    pause_valid;
  logic [STREAM_W-1:0]     pause_stream;
  logic                    resume_valid;
  logic [STREAM_W-1:0]     resume_stream;
  logic                    paused_event_valid;
  logic [STREAM_W-1:0]     paused_event_stream;
  logic [STREAMS-1:0]      paused_busy;
  logic                    paused_valid;
  logic [STREAM_W-1:0]     paused_stream;
  logic [31:0]             look_paused_cycles;
  logic                    look_flagged;

  fz_governor u_dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_ctrl_cfg            (cfg),
    .dist_gov_repair_done     (repair_done),
    .stream_gov_open_valid    (open_valid),
    .stream_gov_open_stream   (open_stream),
    .stream_gov_open_addr     (open_addr),
    .stream_gov_open_weight   (open_weight),
    .stream_gov_open_mbist    (open_mbist),
    .stream_gov_end_valid     (end_valid),
    .stream_gov_end_stream    (end_stream),
    .gov_stream_admit_valid   (admit_valid),
    .gov_stream_admit_stream  (admit_stream),
    .gov_stream_abort_valid   (abort_valid),
    .gov_stream_abort_stream  (abort_stream),
    .gov_stream_release_valid (release_valid),
    .gov_stream_release_stream(release_stream),
    .gov_done_valid           (done_event_valid),
    .gov_done_stream          (done_event_stream),
    .gov_error_valid          (error_event_valid),
    .gov_error_stream         (error_event_stream),
    .gov_stream_pause_valid   (pause_valid),
    .gov_stream_pause_stream  (pause_stream),
    .gov_stream_resume_valid  (resume_valid),
    .gov_stream_resume_stream (resume_stream),
    .gov_paused_valid         (paused_event_valid),
    .gov_paused_stream        (paused_event_stream),
    .msg_gov_paused_busy      (paused_busy),
    .sink_gov_done_valid      (done_valid),
    .sink_gov_done_stream     (done_stream),
    .sink_gov_paused_valid    (paused_valid),
    .sink_gov_paused_stream   (paused_stream),
    .sink_gov_loaded_valid    (loaded_valid),
    .sink_gov_loaded_tile     (loaded_tile),
    .sink_gov_loaded_type     (loaded_type),
    .regs_gov_req             (tile_req),
    .gov_regs_rsp             (tile_rsp),
    .stats_stream             (look_stream),
    .gov_stats_state          (look_state),
    .gov_stats_held           (look_held),
    .gov_stats_done_left      (look_done_left),
    .gov_stats_admit_stamp    (look_admit_stamp),
    .gov_stats_end_stamp      (look_end_stamp),
    .gov_stats_now            (look_now),
    .gov_stats_weight         (look_weight),
    .gov_stats_paused_cycles  (look_paused_cycles),
    .gov_stats_flagged        (look_flagged),
    .stats_gov_clear_valid    (clear_valid),
    .stats_gov_clear_stream   (clear_stream),
    .ctrl_regs_status         (status)
  );

  // Reference model
  int unsigned          cycle;
  int unsigned          checks;
  int unsigned          errors;
  int unsigned          seed;
  logic [3:0]           tile_type[NUM_TILES];
  bit                   tile_harvested[NUM_TILES];
  bit                   model_busy[NUM_TILES];
  int                   model_owner[NUM_TILES];
  fz_mcast_addr_t       model_addr[STREAMS];
  int unsigned          model_weight[STREAMS];
  int unsigned          model_tiles[STREAMS];
  int unsigned          model_charged;
  bit                   model_admitted[STREAMS];
  bit                   model_live[STREAMS];
  int unsigned          admit_order[$];
  int unsigned          admit_cycle[STREAMS];
  int unsigned          release_count[STREAMS];
  int unsigned          release_cycle[STREAMS];
  int unsigned          done_events[STREAMS];
  int unsigned          error_events[STREAMS];
  int unsigned          abort_count[STREAMS];
  fz_stream_state_e     model_state[STREAMS];
  int unsigned          model_pausing;
  bit                   model_end[STREAMS];
  bit                   model_mbist[STREAMS];
  int unsigned          open_seq[STREAMS];
  int unsigned          model_pass[STREAMS];
  int unsigned          open_counter;
  int unsigned          model_done_left[STREAMS];
  int unsigned          model_answers[STREAMS];
  int unsigned          pause_cycle[STREAMS];
  int unsigned          model_paused_cycles[STREAMS];
  int unsigned          pause_order[$];
  int unsigned          pause_at[$];
  int unsigned          resume_order[$];
  int unsigned          paused_events[STREAMS];
  int unsigned          prev_live;
  bit                   prev_pending;
  int unsigned          prev_target;
  int unsigned          gov_target;
  int unsigned          admit_order_after[$];
  int unsigned          prev_total;
  bit                   prev_run;
  bit                   round_clean;
  int unsigned          order_checks;
  int unsigned          order_exempt;
  int unsigned          order_after_release;
  int unsigned          last_release;
  bit                   release_cycle_valid;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // Tile set and weight from the rectangle, the type and the tile table
  function automatic bit in_set(input fz_mcast_addr_t addr, input int tile);
    int tx;
    int ty;
    tx = tile % TILE_GRID_DIM;
    ty = tile / TILE_GRID_DIM;
    return (tx >= addr.tx0) && (tx <= addr.tx1) && (ty >= addr.ty0) && (ty <= addr.ty1)
        && ((addr.tile_type == 4'hf) || (addr.tile_type == tile_type[tile]));
  endfunction

  // An aged stream blocks younger ones unless it is over the live budget or a tile of its set
  // is held by a pausing or paused stream
  function automatic bit blocks(input int stream, input int live);
    if ((cfg.age_limit == '0) || (model_pass[stream] < int'(cfg.age_limit))) return 1'b0;
    if (model_weight[stream] > live) return 1'b0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (in_set(model_addr[stream], tile) && model_busy[tile]
          && (model_state[model_owner[tile]] != STREAM_ADMITTED)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Check that every tile of the set is free and the weight fits in what the live budget leaves
  function automatic bit fits_now(input int stream, input int live);
    if (model_charged + model_pausing + model_weight[stream] > live) return 1'b0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (in_set(model_addr[stream], tile) && model_busy[tile]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A stream with an empty tile set never pauses
  function automatic bit pausable(input int stream);
    return model_admitted[stream] && (model_state[stream] == STREAM_ADMITTED) && (model_tiles[stream] != 0)
        && (model_mbist[stream] || !model_end[stream]);
  endfunction

  // Every admission, pause, resume and release is checked against the rules. Pulses seen at
  // one edge belong to the cycle before, so the budget of that cycle is kept in prev_*.
  always @(posedge clk) begin
    if (rst_n && admit_valid) begin
      int stream;
      stream = int'(admit_stream);
      check(repair_done, "admission only after repair-done");
      check(!model_admitted[stream], "admitted once");
      check(model_charged + model_pausing + model_weight[stream] <= status.live_budget,
            $sformatf("stream %0d weight %0d fits (charged %0d, pausing %0d, live %0d)", stream,
                      model_weight[stream], model_charged, model_pausing, status.live_budget));
      check(!prev_pending, "no admission while a decrease is pending");

      // Check that no older queued stream fits. Only rounds that began at a release or an
      // admission are checked, because a raise, a resume or the end of a decrease changes the
      // room without starting a round.
      if (round_clean) begin
        order_checks++;
        if (release_cycle_valid && (cycle - last_release <= 3)) order_after_release++;
        foreach (model_state[other]) begin
          if ((other != stream) && model_live[other] && !model_admitted[other]
              && (model_state[other] == STREAM_QUEUED) && (open_seq[other] < open_seq[stream])
              && fits_now(other, (prev_live < int'(status.live_budget)) ? prev_live
                                                                        : int'(status.live_budget))) begin
            check(1'b0, $sformatf("stream %0d admitted %0d cycles after the last release, ahead of the older stream %0d that fits",
                                  stream, cycle - last_release, other));
          end
        end
      end else begin
        order_exempt++;
      end

      // Check the older aged streams, then count their passes
      foreach (model_state[other]) begin
        if ((other != stream) && model_live[other] && !model_admitted[other]
            && (model_state[other] == STREAM_QUEUED) && (open_seq[other] < open_seq[stream])) begin
          check(!blocks(other, prev_live),
                $sformatf("stream %0d admitted past the aged stream %0d (%0d passes)", stream, other,
                          model_pass[other]));
          if (model_pass[other] < 255) model_pass[other]++;
        end
      end

      foreach (model_state[other]) begin
        if (model_admitted[other] && (model_state[other] == STREAM_PAUSED)
            && (model_weight[other] <= prev_live)) begin
          check(1'b0, $sformatf("stream %0d admitted while paused stream %0d waits to resume", stream, other));
        end
      end
      for (int tile = 0; tile < NUM_TILES; tile++) begin
        if (in_set(model_addr[stream], tile)) begin
          check(!model_busy[tile], $sformatf("tile %0d of stream %0d free at admission", tile, stream));
          model_busy[tile] = 1'b1;
          model_owner[tile] = stream;
        end
      end
      model_admitted[stream] = 1'b1;
      model_state[stream] = STREAM_ADMITTED;
      model_done_left[stream] = model_tiles[stream];
      model_charged += model_weight[stream];
      admit_order.push_back(stream);
      admit_order_after.push_back(stream);
      admit_cycle[stream] = cycle;
    end
    if (rst_n && pause_valid) begin
      int stream;
      stream = int'(pause_stream);
      check(prev_pending, $sformatf("stream %0d paused only while a decrease is pending", stream));
      check(pausable(stream), $sformatf("stream %0d may pause", stream));
      check(model_charged > prev_target, $sformatf("stream %0d paused while the admitted total %0d is over %0d",
            stream, model_charged, prev_target));
      foreach (model_state[other]) begin
        if ((other != stream) && pausable(other) && (open_seq[other] > open_seq[stream])) begin
          check(1'b0, $sformatf("stream %0d paused before the younger stream %0d", stream, other));
        end
      end
      model_state[stream] = STREAM_PAUSING;
      model_charged -= model_weight[stream];
      model_pausing += model_weight[stream];
      model_answers[stream] = model_done_left[stream];
      pause_cycle[stream] = cycle;
      pause_order.push_back(stream);
      pause_at.push_back(cycle);
    end
    if (rst_n && paused_event_valid) begin
      int stream;
      stream = int'(paused_event_stream);
      check(model_state[stream] == STREAM_PAUSING, $sformatf("stream %0d paused from pausing", stream));
      check(model_answers[stream] == 0, $sformatf("stream %0d paused once every tile answered", stream));
      model_state[stream] = STREAM_PAUSED;
      model_pausing -= model_weight[stream];
      paused_events[stream]++;
    end
    if (rst_n && resume_valid) begin
      int stream;
      stream = int'(resume_stream);
      check(model_state[stream] == STREAM_PAUSED, $sformatf("stream %0d resumed from paused", stream));
      check(!prev_pending, "no resume while a decrease is pending");
      check(model_charged + model_pausing + model_weight[stream] <= prev_live,
            $sformatf("resumed stream %0d fits", stream));
      // Skip a stream whose paused event is seen at this edge, because it was still pausing
      // when the resume was chosen
      foreach (model_state[other]) begin
        if ((other != stream) && model_admitted[other] && (model_state[other] == STREAM_PAUSED)
            && !(paused_event_valid && (int'(paused_event_stream) == other))
            && (model_weight[other] <= prev_live) && (open_seq[other] < open_seq[stream])) begin
          check(1'b0, $sformatf("stream %0d resumed before the older paused stream %0d", stream, other));
        end
      end
      model_state[stream] = STREAM_ADMITTED;
      model_charged += model_weight[stream];
      model_paused_cycles[stream] += cycle - pause_cycle[stream];
      resume_order.push_back(stream);
    end
    if (rst_n && release_valid) begin
      int stream;
      stream = int'(release_stream);
      check(model_admitted[stream], "release of an admitted stream");
      for (int tile = 0; tile < NUM_TILES; tile++) begin
        if (model_busy[tile] && (model_owner[tile] == stream)) model_busy[tile] = 1'b0;
      end
      if (model_state[stream] == STREAM_PAUSING) begin
        model_pausing -= model_weight[stream];
      end else if (model_state[stream] != STREAM_PAUSED) begin
        model_charged -= model_weight[stream];
      end
      if (model_state[stream] inside {STREAM_PAUSING, STREAM_PAUSED}) begin
        model_paused_cycles[stream] += cycle - pause_cycle[stream];
      end
      model_admitted[stream] = 1'b0;
      model_live[stream] = 1'b0;
      model_state[stream] = STREAM_DONE;
      release_count[stream]++;
      release_cycle[stream] = cycle;
      last_release = cycle;
      release_cycle_valid = 1'b1;
    end
    if (rst_n && done_event_valid) done_events[done_event_stream]++;
    if (rst_n && error_event_valid) begin
      int stream;
      stream = int'(error_event_stream);
      error_events[stream]++;
      // A pausing stream that times out is charged again until its nodes answer the abort
      if (model_state[stream] == STREAM_PAUSING) begin
        model_pausing -= model_weight[stream];
        model_charged += model_weight[stream];
        model_paused_cycles[stream] += cycle - pause_cycle[stream];
      end
      model_state[stream] = STREAM_ERROR;
    end
    if (rst_n && abort_valid) abort_count[abort_stream]++;
    if (rst_n) begin
      check(32'(status.admitted_weight) + 32'(status.pausing_weight) <= 32'(status.live_budget),
            "admitted weight within the live budget");
      check(status.admitted_weight == 16'(model_charged),
            $sformatf("admitted weight %0d matches the model %0d", status.admitted_weight, model_charged));
      check(status.pausing_weight == 16'(model_pausing),
            $sformatf("pausing weight %0d matches the model %0d", status.pausing_weight, model_pausing));
      check(status.budget_pending == (gov_target < status.live_budget), "pending bit");
      // The live budget follows a raise at once and a lower target once the totals fit
      if (!prev_run) begin
        check(status.live_budget == '0, "live budget 0 in the first cycle after reset");
      end else if (prev_target >= prev_live) begin
        check(status.live_budget == 16'(prev_target), "raise takes effect at once");
      end else if (prev_total > prev_target) begin
        check(status.live_budget == 16'(prev_live), "live budget kept while the totals do not fit");
      end
    end

    // Track whether the current admission round saw only releases and admissions
    if (rst_n && (admit_valid || release_valid)) round_clean = 1'b1;
    if (!rst_n || !repair_done || paused_event_valid || resume_valid
        || (int'(status.live_budget) > prev_live) || (prev_pending && !status.budget_pending)) begin
      round_clean = 1'b0;
    end

    prev_live = int'(status.live_budget);
    prev_pending = status.budget_pending;
    // The governor takes the target a cycle after the register file
    prev_target = gov_target;
    gov_target = rst_n ? int'(cfg.budget) : 0;
    prev_total = model_charged + model_pausing;
    prev_run = rst_n;
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Budget writes land between clock edges
  task automatic set_budget(input int value);
    @(negedge clk);
    cfg.budget = 16'(value);
  endtask

  // Stimulus, driven between clock edges
  task automatic open(input int stream, input fz_mcast_addr_t addr, input int weight,
                      input bit mbist = 1'b0);
    int unsigned live;
    live = 0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (in_set(addr, tile) && !tile_harvested[tile]) live++;
    end
    model_addr[stream] = addr;
    model_tiles[stream] = 0;
    for (int tile = 0; tile < NUM_TILES; tile++) model_tiles[stream] += in_set(addr, tile);
    model_weight[stream] = live * weight;
    model_live[stream] = 1'b1;
    if (model_weight[stream] > 65535) model_weight[stream] = 65535;
    model_state[stream] = STREAM_QUEUED;
    model_end[stream] = 1'b0;
    model_mbist[stream] = mbist;
    model_paused_cycles[stream] = 0;
    paused_events[stream] = 0;
    open_seq[stream] = ++open_counter;
    model_pass[stream] = 0;
    @(negedge clk);
    open_valid = 1'b1;
    open_stream = STREAM_W'(stream);
    open_addr = addr;
    open_weight = WEIGHT_W'(weight);
    open_mbist = mbist;
    @(negedge clk);
    open_valid = 1'b0;
    open_mbist = 1'b0;
  endtask

  task automatic end_stream_now(input int stream);
    @(negedge clk);
    model_end[stream] = 1'b1;
    end_valid = 1'b1;
    end_stream = STREAM_W'(stream);
    @(negedge clk);
    end_valid = 1'b0;
  endtask

  task automatic send_dones(input int stream, input int count);
    for (int index = 0; index < count; index++) begin
      @(negedge clk);
      done_valid = 1'b1;
      done_stream = STREAM_W'(stream);
      if (model_done_left[stream] > 0) model_done_left[stream]--;
      if ((model_state[stream] == STREAM_PAUSING) && (model_answers[stream] > 0)) model_answers[stream]--;
      @(negedge clk);
      done_valid = 1'b0;
    end
  endtask

  // Paused responses of nodes that reached the pause marker
  task automatic send_paused(input int stream, input int count);
    for (int index = 0; index < count; index++) begin
      @(negedge clk);
      paused_valid = 1'b1;
      paused_stream = STREAM_W'(stream);
      if ((model_state[stream] == STREAM_PAUSING) && (model_answers[stream] > 0)) model_answers[stream]--;
      @(negedge clk);
      paused_valid = 1'b0;
    end
  endtask

  // Finish an admitted stream the way its nodes would
  task automatic complete(input int stream);
    end_stream_now(stream);
    wait_cycles($urandom_range(0, 20));
    send_dones(stream, model_tiles[stream]);
    wait_cycles(8);
    check(!model_admitted[stream], $sformatf("stream %0d released after every done", stream));
    check(done_events[stream] > 0, $sformatf("done event for stream %0d", stream));
  endtask

  task automatic wait_admitted(input int stream, input int limit);
    int unsigned deadline;
    deadline = cycle + limit;
    while (!model_admitted[stream] && (cycle < deadline)) @(posedge clk);
  endtask

  function automatic fz_mcast_addr_t rect(input int tx0, input int ty0, input int tx1, input int ty1,
                                          input int tile_type_value);
    fz_mcast_addr_t addr;
    addr.tx0 = 4'(tx0);
    addr.ty0 = 4'(ty0);
    addr.tx1 = 4'(tx1);
    addr.ty1 = 4'(ty1);
    addr.tile_type = 4'(tile_type_value);
    return addr;
  endfunction

  function automatic fz_mcast_addr_t random_rect();
    int a;
    int b;
    int c;
    int d;
    a = $urandom_range(TILE_GRID_DIM - 1);
    b = $urandom_range(TILE_GRID_DIM - 1);
    c = $urandom_range(TILE_GRID_DIM - 1);
    d = $urandom_range(TILE_GRID_DIM - 1);
    return rect((a < b) ? a : b, (c < d) ? c : d, (a < b) ? b : a, (c < d) ? d : c,
                ($urandom_range(3) == 0) ? 15 : $urandom_range(3));
  endfunction

  // Tile window access
  task automatic tile_access(input bit write, input int tile, input logic [31:0] wdata,
                             output logic [31:0] rdata, output logic error);
    @(negedge clk);
    tile_req.valid = 1'b1;
    tile_req.write = write;
    tile_req.addr = REG_TILE_WINDOW + APB_ADDR_W'(4 * tile);
    tile_req.wdata = wdata;
    do @(posedge clk); while (!tile_rsp.ready);
    rdata = tile_rsp.rdata;
    error = tile_rsp.error;
    @(negedge clk);
    tile_req = '0;
  endtask

  // Repair-loaded responses fill the type column
  task automatic load_types();
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      @(negedge clk);
      loaded_valid = 1'b1;
      loaded_tile = TILE_INDEX_W'(tile);
      loaded_type = tile_type[tile];
    end
    @(negedge clk);
    loaded_valid = 1'b0;
  endtask

  task automatic reset_model();
    foreach (model_busy[tile]) model_busy[tile] = 1'b0;
    foreach (model_admitted[stream]) begin
      model_admitted[stream] = 1'b0;
      model_live[stream] = 1'b0;
      release_count[stream] = 0;
      done_events[stream] = 0;
      error_events[stream] = 0;
      abort_count[stream] = 0;
    end
    foreach (model_state[stream]) begin
      model_state[stream] = STREAM_FREE;
      model_end[stream] = 1'b0;
      model_done_left[stream] = 0;
      model_answers[stream] = 0;
      model_pass[stream] = 0;
    end
    model_charged = 0;
    model_pausing = 0;
    admit_order.delete();
    pause_order.delete();
    pause_at.delete();
    resume_order.delete();
  endtask

  // Pull the core reset low and clear the model, the repair-done and the harvested tiles
  task automatic start_core_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repair_done = 1'b0;
    wait_cycles(3);
    reset_model();
    foreach (tile_harvested[tile]) tile_harvested[tile] = 1'b0;
  endtask

  // Phase 1: a stream opened in the first cycle after reset waits for repair-done
  task automatic phase_reset_hold();
    logic [31:0] value;
    logic        error;
    $display("phase 1: stream opened in the first cycle after reset, admission held until repair-done");
    set_budget(32'hffff);
    @(negedge clk);
    rst_n = 1'b1;
    open(5, rect(0, 0, 1, 1, 15), 3);
    wait_cycles(200);
    check(!model_admitted[5], "no admission before repair-done");
    check(status.admission_held, "status shows admission held");
    load_types();
    tile_access(1'b0, 1, '0, value, error);
    check(!error && (value[3:0] == tile_type[1]) && value[5] && !value[4], "tile window type and valid");
    @(negedge clk);
    repair_done = 1'b1;
    wait_admitted(5, 200);
    check(model_admitted[5], "admitted after repair-done");
    look_stream = 5;
    #1;
    check(look_weight == 16'(model_weight[5]) && model_weight[5] == 12, $sformatf("charged weight %0d, expected %0d",
          look_weight, model_weight[5]));
    check(look_done_left == 9'(model_tiles[5]), "done responses outstanding equal the tile count");
    complete(5);
    check(status.admitted_weight == 0, "tokens returned");
  endtask

  // Phase 2: admission in age order, weight fit and disjoint tile sets
  task automatic phase_order();
    logic [31:0] value;
    logic        error;
    int          heavy;
    $display("phase 2: age order, weight fit, disjoint tile sets and harvested tiles");
    tile_access(1'b1, 0, 32'h10, value, error);
    check(!error, "harvested write accepted");
    tile_harvested[0] = 1'b1;
    tile_access(1'b0, 0, '0, value, error);
    check(!error && value[4], "harvested bit reads back");
    if (NUM_TILES < 256) begin
      tile_access(1'b0, NUM_TILES, '0, value, error);
      check(error, "tile outside the build answers with an error");
    end
    set_budget(100);
    wait_cycles(4);
    // Disjoint streams that fit are admitted in the order they were opened
    admit_order.delete();
    open(10, rect(0, 0, 0, TILE_GRID_DIM - 1, 15), 1);
    open(11, rect(1, 0, 1, TILE_GRID_DIM - 1, 15), 1);
    open(12, rect(2, 0, 2, TILE_GRID_DIM - 1, 15), 1);
    wait_cycles(100);
    check(admit_order.size() == 3, "three streams admitted");
    check(admit_order[0] == 10 && admit_order[1] == 11 && admit_order[2] == 12, "admitted in age order");
    check(model_weight[10] == TILE_GRID_DIM - 1, "harvested tile not charged");
    // An overlapping stream waits for the tiles of another
    open(13, rect(0, 0, 3, 0, 15), 1);
    wait_cycles(60);
    check(!model_admitted[13], "overlapping stream waits");
    complete(10);
    complete(11);
    complete(12);
    wait_admitted(13, 100);
    check(model_admitted[13], "overlapping stream admitted once the tiles are free");
    complete(13);
    // Too heavy for what is left: the older of two that fit goes first
    heavy = 90 / TILE_GRID_DIM;
    open(20, rect(0, 1, TILE_GRID_DIM - 1, 1, 15), heavy);
    wait_admitted(20, 100);
    check(model_admitted[20], "heavy stream admitted");
    open(21, rect(0, 2, TILE_GRID_DIM - 1, 2, 15), heavy);
    open(22, rect(0, 3, 1, 3, 15), 2);
    open(23, rect(2, 3, 3, 3, 15), 2);
    wait_cycles(60);
    check(!model_admitted[21], "stream over the remaining budget waits");
    check(model_admitted[22] && model_admitted[23], "younger streams that fit are admitted");
    complete(20);
    wait_admitted(21, 100);
    check(model_admitted[21], "waiting stream admitted after release");
    complete(21);
    complete(22);
    complete(23);
    // A stream heavier than the whole budget never blocks the others
    open(30, rect(0, 0, TILE_GRID_DIM - 1, TILE_GRID_DIM - 1, 15), 200);
    open(31, rect(0, 0, 0, 0, 15), 5);
    wait_cycles(80);
    check(!model_admitted[30], "stream above the live budget is not admitted");
    check(model_admitted[31], "younger stream admitted past it");
    complete(31);
    set_budget(32'hffff);
    wait_admitted(30, 200);
    check(model_admitted[30], "raised budget admits the heavy stream");
    complete(30);
  endtask

  // Phase 3: completion timeout, abort and release by done responses or a write
  task automatic phase_timeout();
    $display("phase 3: completion timeout");
    cfg.stream_timeout = 32'd300;
    open(40, rect(0, 0, 1, 0, 15), 1);
    wait_admitted(40, 100);
    end_stream_now(40);
    wait_cycles(250);
    check(error_events[40] == 0, "no error before the timeout");
    wait_cycles(200);
    check(error_events[40] == 1, "error event after the timeout");
    check(abort_count[40] == 1, "abort marker requested");
    check(model_admitted[40], "tokens and tiles held after the timeout");
    look_stream = 40;
    #1;
    check(look_state == STREAM_ERROR && look_held, "state error, held");
    send_dones(40, model_tiles[40]);
    wait_cycles(8);
    check(!model_admitted[40] && release_count[40] == 1, "released after the late done responses");
    check(done_events[40] == 0, "no done event after an error");
    // Release by a write of 0 to the state word
    open(41, rect(2, 0, 3, 0, 15), 1);
    wait_admitted(41, 100);
    end_stream_now(41);
    wait_cycles(500);
    check(error_events[41] == 1, "second stream times out");
    @(negedge clk);
    clear_valid = 1'b1;
    clear_stream = 41;
    @(negedge clk);
    clear_valid = 1'b0;
    wait_cycles(8);
    check(!model_admitted[41], "released by the state word write");
    // A stream that never got its end marker does not time out
    open(42, rect(0, 1, 0, 1, 15), 1);
    wait_admitted(42, 100);
    wait_cycles(800);
    check(error_events[42] == 0, "no timeout while data is left to inject");
    complete(42);
    cfg.stream_timeout = '0;
  endtask

  // Phase 5: a timed-out stream keeps its tokens and tiles until its nodes answer the abort
  task automatic phase_timeout_hold();
    int unsigned releases_before;
    int unsigned done_before;
    $display("phase 5: timeout with budget 100, weight 60 held against a stream of weight 80");
    set_budget(100);
    cfg.stream_timeout = 32'd200;
    wait_cycles(4);
    releases_before = release_count[5];
    done_before = done_events[5];
    // Stream 5 on two tiles at 30 each, stream 9 on four other tiles at 20 each
    open(5, rect(2, 1, 3, 1, 15), 30);
    wait_admitted(5, 100);
    check(model_admitted[5] && model_weight[5] == 60, "stream 5 admitted with weight 60");
    end_stream_now(5);
    wait_cycles(400);
    check(error_events[5] == 1 && abort_count[5] == 1, "timeout marks stream 5 error and asks for an abort");
    look_stream = 5;
    #1;
    check(look_state == STREAM_ERROR && look_held, "stream 5 in error and held");
    check(status.admitted_weight == 60, $sformatf("tokens of stream 5 stay charged (%0d)", status.admitted_weight));
    open(9, rect(0, 2, 3, 2, 15), 20);
    wait_cycles(100);
    check(model_weight[9] == 80 && !model_admitted[9], "weight 80 not admitted while 60 is held");
    // Done responses that answer the abort release the stream, the last one included
    send_dones(5, model_tiles[5] - 1);
    wait_cycles(20);
    check(model_admitted[5] && !model_admitted[9], "one done response short: still held");
    send_dones(5, 1);
    wait_admitted(9, 100);
    check(!model_admitted[5] && release_count[5] == releases_before + 1, "stream 5 released by its last done");
    check(done_events[5] == done_before, "no done event after the error");
    check(model_admitted[9], "stream of weight 80 admitted once 60 is released");
    complete(9);
    cfg.stream_timeout = '0;
  endtask

  // Phase 4: random streams, completed by a node model
  task automatic phase_random();
    int opened[$];
    int stream;
    $display("phase 4: random streams against the budget and tile rules");
    set_budget(int'($urandom_range(20, 300)));
    for (int round = 0; round < 40; round++) begin
      stream = -1;
      while (stream < 0) begin
        for (int candidate = 0; candidate < 32; candidate++) begin
          if (!model_live[candidate] && (stream < 0) && ($urandom_range(3) == 0)) stream = candidate;
        end
        if (stream < 0) begin
          foreach (model_admitted[other]) begin
            if (model_admitted[other] && ($urandom_range(1) == 0)) complete(other);
          end
          wait_cycles(5);
        end
      end
      wait_cycles($urandom_range(0, 10));
      open(stream, random_rect(), $urandom_range(0, 12));
      opened.push_back(stream);
      if ($urandom_range(2) == 0) begin
        foreach (model_admitted[other]) begin
          if (model_admitted[other] && ($urandom_range(1) == 0)) complete(other);
        end
      end
    end
    // Drain: complete until nothing waits, raising the budget for streams above it
    for (int pass = 0; pass < 200; pass++) begin
      bit any;
      any = 1'b0;
      foreach (model_admitted[other]) begin
        if (model_admitted[other]) begin
          complete(other);
          any = 1'b1;
        end
      end
      if (!any) begin
        set_budget(32'hffff);
        wait_cycles(60);
        any = 1'b0;
        foreach (model_live[other]) any |= model_live[other];
        if (!any) break;
      end
    end
    foreach (opened[index]) begin
      check(release_count[opened[index]] >= 1, $sformatf("stream %0d finished", opened[index]));
    end
    check(status.admitted_weight == 0, "nothing charged at the end");
  endtask

  task automatic wait_until(input int limit, ref bit flag);
    int unsigned deadline;
    deadline = cycle + limit;
    while (!flag && (cycle < deadline)) @(posedge clk);
  endtask

  task automatic finish_all();
    foreach (model_admitted[other]) begin
      if (model_admitted[other] && (model_state[other] == STREAM_ADMITTED)) complete(other);
    end
  endtask

  task automatic set_harvested(input int tile, input bit value);
    logic [31:0] rdata;
    logic        error;
    tile_access(1'b1, tile, 32'(value) << 4, rdata, error);
    check(!error, "harvested write accepted");
    tile_harvested[tile] = value;
  endtask

  // Phase 6: two-phase decrease with three admitted streams, a raise while it is pending,
  // resume order ahead of a queued stream, the paused event hold and paused cycles
  task automatic phase_decrease();
    int          unit;
    int unsigned write_cycle;
    int unsigned last_answer_cycle;
    int unsigned live_cycle;
    $display("phase 6: two-phase decrease with three admitted streams");
    unit = 2 * TILE_GRID_DIM;
    set_budget(3 * unit + 1);
    wait_cycles(4);
    open(1, rect(0, 1, TILE_GRID_DIM - 1, 1, 15), 2);
    open(2, rect(0, 2, TILE_GRID_DIM - 1, 2, 15), 2);
    open(3, rect(0, 3, TILE_GRID_DIM - 1, 3, 15), 2);
    wait_admitted(3, 200);
    check(model_admitted[1] && model_admitted[2] && model_admitted[3], "three streams admitted");
    pause_order.delete();
    pause_at.delete();
    resume_order.delete();

    // Lower to one stream's weight: the two youngest pause, youngest first, one per cycle
    set_budget(unit);
    write_cycle = cycle;
    wait_cycles(10);
    check(pause_order.size() == 2, $sformatf("two streams pausing (%0d)", pause_order.size()));
    if (pause_order.size() == 2) begin
      check(pause_order[0] == 3 && pause_order[1] == 2, "youngest pauses first");
      check(pause_at[1] == pause_at[0] + 1, "one pause per cycle");
      $display("  pauses %0d and %0d cycles after the write", pause_at[0] - write_cycle,
               pause_at[1] - write_cycle);
      check(pause_at[0] - write_cycle <= 4, "first pause within 4 cycles of the write");
    end
    check(status.budget_pending, "decrease pending");
    check(status.live_budget == 16'(3 * unit + 1), "live budget kept while streams pause");
    check(status.pausing_weight == 16'(2 * unit), "pausing weight of two streams");
    look_stream = 3;
    #1;
    check(look_state == STREAM_PAUSING, "youngest stream pausing");

    // The youngest answers; the older pausing stream keeps the live budget up
    send_paused(3, TILE_GRID_DIM);
    wait_cycles(6);
    check(paused_events[3] == 1, "paused event once every tile answered");
    check(status.live_budget == 16'(3 * unit + 1), "live budget kept while one stream still pauses");

    // A raise that is still below the live budget, met by admitted plus pausing
    set_budget(2 * unit);
    wait_cycles(3);
    check(status.live_budget == 16'(2 * unit) && !status.budget_pending, "raise during the decrease reaches the live budget");

    // The middle stream answers while its paused event is held on egress
    paused_busy[2] = 1'b1;
    send_paused(2, TILE_GRID_DIM);
    last_answer_cycle = cycle;
    wait_cycles(40);
    check(paused_events[2] == 1, "second stream paused");
    check(resume_order.size() == 0, "no resume while the paused event waits");
    open(4, rect(0, 0, 0, 0, 15), 1);
    paused_busy[2] = 1'b0;
    wait_cycles(40);
    check(resume_order.size() == 1 && resume_order[0] == 2, "older paused stream resumed first");
    check(!model_admitted[4], "queued stream waits while a paused stream can resume");
    look_stream = 2;
    #1;
    check(look_paused_cycles == model_paused_cycles[2], $sformatf("paused cycles %0d, expected %0d",
          look_paused_cycles, model_paused_cycles[2]));
    set_budget(3 * unit + 1);
    wait_admitted(4, 200);
    check(resume_order.size() == 2 && resume_order[1] == 3, $sformatf("youngest resumed once it fits (%p)",
          resume_order));
    check(model_admitted[4], "queued stream admitted after the resumes");
    check(admit_cycle[4] > 0, "admission recorded");
    finish_all();
    check(status.admitted_weight == 0 && status.pausing_weight == 0, "nothing charged after the decrease test");

    // Bound of the governor's share: from the last answer to the live budget
    set_budget(3 * unit + 1);
    open(5, rect(0, 1, TILE_GRID_DIM - 1, 1, 15), 2);
    open(6, rect(0, 2, TILE_GRID_DIM - 1, 2, 15), 2);
    wait_admitted(6, 200);
    set_budget(unit);
    wait_cycles(8);
    send_paused(6, TILE_GRID_DIM);
    last_answer_cycle = cycle;
    live_cycle = 0;
    for (int step = 0; step < 20; step++) begin
      @(posedge clk);
      if ((live_cycle == 0) && (status.live_budget == 16'(unit))) live_cycle = cycle;
    end
    $display("  live budget reached %0d cycles after the last paused response", live_cycle - last_answer_cycle);
    check((live_cycle != 0) && (live_cycle - last_answer_cycle <= 4),
          "live budget within 4 cycles of the last answer");
    set_budget(3 * unit + 1);
    wait_cycles(20);
    finish_all();
  endtask

  // Phase 7: an aged stream that needs a tile of a younger paused stream
  task automatic phase_aged_paused();
    $display("phase 7: aged stream against a younger paused stream");
    cfg.age_limit = 8'd1;
    set_budget(100);
    wait_cycles(4);
    admit_order.delete();
    // X at 60 with its end marker out, A at 60 over the rest, P at 30 overlapping A
    open(10, rect(0, 1, 1, 2, 15), 15);
    wait_admitted(10, 100);
    end_stream_now(10);
    open(11, rect(2, 1, 3, 2, 15), 15);
    open(12, rect(3, 2, 3, 3, 15), 15);
    wait_admitted(12, 100);
    check(model_weight[10] == 60 && model_weight[11] == 60 && model_weight[12] == 30, "weights 60, 60, 30");
    check(model_admitted[12] && !model_admitted[11], "younger P admitted past A");
    // A is aged now and holds back a younger stream that fits
    open(13, rect(0, 3, 0, 3, 15), 5);
    wait_cycles(60);
    check(!model_admitted[13], "aged stream blocks a younger one that fits");
    check(!status.stream_flagged, "aged stream within the budget is not flagged");
    // Lower the budget below P: P pauses, X cannot (its end marker is out)
    set_budget(20);
    wait_cycles(10);
    check(pause_order.size() >= 1 && pause_order[$] == 12, "P pauses");
    send_paused(12, model_tiles[12]);
    wait_cycles(10);
    check(status.budget_pending, "X still charged with its end marker out");
    send_dones(10, model_tiles[10]);
    wait_cycles(10);
    check(!status.budget_pending && status.live_budget == 20, "live budget reached once X is done");
    // A over the budget and on P's tiles, P over the budget: both flagged, neither blocks
    wait_admitted(13, 100);
    check(model_admitted[13], "younger stream admitted past the flagged streams");
    check(status.stream_flagged, "status shows a flagged stream");
    look_stream = 11;
    #1;
    check(look_flagged, "aged stream flagged");
    look_stream = 12;
    #1;
    check(look_flagged, "paused stream over the live budget flagged");
    // Raise: P resumes before the queued A, and A then blocks younger streams until it fits
    set_budget(100);
    wait_cycles(10);
    check(resume_order.size() >= 1 && resume_order[$] == 12, "P resumed ahead of the queued A");
    look_stream = 11;
    #1;
    check(!look_flagged, "A no longer flagged once P runs");
    open(14, rect(0, 0, 1, 0, 15), 1);
    wait_cycles(60);
    check(!model_admitted[11] && !model_admitted[14], "A waits for P's tiles and holds back the younger stream");
    complete(12);
    wait_admitted(14, 200);
    check(model_admitted[11] && model_admitted[14], "A and then the younger stream admitted");
    check(admit_cycle[11] < admit_cycle[14], "A admitted before the younger stream");
    finish_all();
    cfg.age_limit = '0;
  endtask

  // Phase 8: pause of an MBIST stream with a finished and a harvested tile, and a scan stream
  // whose end marker is out
  task automatic phase_finished_harvested();
    int harvested_tile;
    $display("phase 8: pause with a finished and a harvested tile, scan stream with its end out");
    harvested_tile = 2 * TILE_GRID_DIM + 1;
    set_harvested(harvested_tile, 1'b1);
    set_budget(100);
    pause_order.delete();
    resume_order.delete();
    open(20, rect(0, 1, 1, 1, 15), 10);
    open(21, rect(0, 2, 3, 2, 15), 10, 1'b1);
    wait_admitted(21, 100);
    check(model_weight[21] == 30 && model_tiles[21] == 4, "harvested tile not charged but counted");
    end_stream_now(20);
    end_stream_now(21);
    send_dones(21, 1);
    set_budget(10);
    wait_cycles(10);
    check(pause_order.size() == 1 && pause_order[0] == 21, "only the MBIST stream pauses");
    // One tile finished before the marker, the harvested tile answers at once, one answers
    send_dones(21, 1);
    send_paused(21, 1);
    wait_cycles(5);
    check(paused_events[21] == 0, "not paused while a tile has not answered");
    send_paused(21, 1);
    wait_cycles(5);
    check(paused_events[21] == 1, "paused with a finished and a harvested tile");
    check(status.budget_pending, "scan stream with its end out stays charged");
    send_dones(20, model_tiles[20]);
    wait_cycles(10);
    check(!status.budget_pending && status.live_budget == 10, "live budget reached once the scan stream is done");
    set_budget(100);
    wait_cycles(10);
    check(resume_order.size() == 1 && resume_order[0] == 21, "MBIST stream resumed");
    send_dones(21, 2);
    wait_cycles(10);
    check(!model_admitted[21] && done_events[21] > 0, "MBIST stream done after the resume");
    set_harvested(harvested_tile, 1'b0);
  endtask

  // Phase 9: completion timeout of a pausing stream
  task automatic phase_pause_timeout();
    $display("phase 9: timeout while pausing");
    cfg.stream_timeout = 32'd200;
    set_budget(100);
    open(30, rect(0, 1, 1, 1, 15), 20);
    wait_admitted(30, 100);
    set_budget(10);
    wait_cycles(150);
    check(error_events[30] == 0, "no error before the timeout");
    check(status.pausing_weight == 40, "stream pausing");
    wait_cycles(200);
    check(error_events[30] == 1 && abort_count[30] == 1, "pausing stream timed out and aborted");
    check(status.admitted_weight == 40 && status.pausing_weight == 0, "timed-out stream charged again");
    check(status.budget_pending, "decrease waits for the aborted stream");
    send_dones(30, model_tiles[30]);
    wait_cycles(10);
    check(!model_admitted[30] && !status.budget_pending, "released by the abort answers, live budget reached");
    cfg.stream_timeout = '0;
    set_budget(100);
  endtask

  // Phase 10: a change of the harvested bit after the weight is known changes nothing
  task automatic phase_harvest_change();
    int tile;
    $display("phase 10: harvested bit changed for a queued and an admitted stream");
    tile = 3 * TILE_GRID_DIM;
    set_budget(10);
    wait_cycles(4);
    open(40, rect(0, 3, 1, 3, 15), 10);
    wait_cycles(60);
    check(!model_admitted[40], "stream queued over the budget");
    set_harvested(tile, 1'b1);
    set_budget(100);
    wait_admitted(40, 100);
    look_stream = 40;
    #1;
    check(look_weight == 20, $sformatf("queued stream keeps its weight (%0d)", look_weight));
    set_harvested(tile, 1'b0);
    wait_cycles(4);
    check(status.admitted_weight == 20, "admitted stream keeps its weight");
    complete(40);
    set_harvested(tile, 1'b1);
    open(41, rect(0, 3, 1, 3, 15), 10);
    wait_admitted(41, 100);
    look_stream = 41;
    #1;
    check(look_weight == 10, "stream opened after the change uses the new bit");
    complete(41);
    set_harvested(tile, 1'b0);
  endtask

  // Phase 11: core reset while a stream pauses, and an OPEN in the first cycle after it
  task automatic phase_reset_pausing();
    $display("phase 11: core reset while pausing, OPEN in the first cycle the governor can take it");
    set_budget(100);
    open(50, rect(0, 1, 1, 1, 15), 20);
    wait_admitted(50, 100);
    set_budget(10);
    wait_cycles(10);
    check(status.pausing_weight == 40, "stream pausing before the reset");
    start_core_reset();
    @(negedge clk);
    rst_n = 1'b1;
    // Stream control needs several cycles to decode an OPEN, so the earliest OPEN reaches the
    // governor in the second cycle after reset; the checker asserts that
    @(negedge clk);
    model_addr[51] = rect(0, 1, 1, 1, 15);
    model_tiles[51] = 2;
    model_weight[51] = 2 * 7;
    model_live[51] = 1'b1;
    model_state[51] = STREAM_QUEUED;
    model_end[51] = 1'b0;
    model_mbist[51] = 1'b0;
    open_seq[51] = ++open_counter;
    open_valid = 1'b1;
    open_stream = 6'd51;
    open_addr = rect(0, 1, 1, 1, 15);
    open_weight = 8'd7;
    @(negedge clk);
    open_valid = 1'b0;
    wait_cycles(2);
    check(status.pausing_weight == 0 && status.admitted_weight == 0, "nothing charged after the reset");
    check(status.live_budget == 10 && !status.budget_pending, "live budget is the target after the reset");
    wait_cycles(50);
    check(!model_admitted[51], "OPEN after reset waits for repair-done");
    load_types();
    @(negedge clk);
    repair_done = 1'b1;
    wait_cycles(60);
    check(!model_admitted[51], "stream of weight 14 waits under a budget of 10");
    set_budget(100);
    wait_admitted(51, 100);
    check(model_admitted[51] && (status.admitted_weight == 14), "OPEN from the first cycle after reset admitted");
    complete(51);
  endtask

  // Phase 12: a stream aged behind an older one blocks, and a release admits the older of two
  // streams that fit
  task automatic phase_aged_behind_older();
    $display("phase 12: a stream aged behind an older one blocks, the older of two that fit goes first");
    cfg.age_limit = 8'd2;
    set_budget(100);
    wait_cycles(4);
    admit_order.delete();

    // X at 60 leaves no room for A or B at 50 each
    open(52, rect(0, 0, 3, 0, 15), 15);
    wait_admitted(52, 100);
    open(53, rect(0, 1, 1, 1, 15), 25);
    open(54, rect(2, 1, 3, 1, 15), 25);
    open(55, rect(0, 2, 0, 2, 15), 10);
    open(56, rect(1, 2, 1, 2, 15), 10);
    wait_admitted(56, 100);
    check(model_weight[52] == 60 && model_weight[53] == 50 && model_weight[54] == 50,
          "weights 60, 50 and 50");
    check(model_admitted[55] && model_admitted[56] && !model_admitted[53] && !model_admitted[54],
          "two younger streams admitted past A and B");
    check(model_pass[53] == 2 && model_pass[54] == 2,
          $sformatf("A and B passed over twice each (%0d, %0d)", model_pass[53], model_pass[54]));

    // A and B are aged, so a younger stream that fits waits
    open(57, rect(2, 2, 2, 2, 15), 10);
    wait_cycles(60);
    check(!model_admitted[57], "aged streams block a younger one that fits");

    // A goes in once X leaves, and B, aged while A was older, keeps blocking
    complete(52);
    wait_admitted(53, 100);
    wait_cycles(60);
    check(model_admitted[53] && !model_admitted[54] && !model_admitted[57],
          "A admitted, B blocks the younger stream that fits");
    check(!status.stream_flagged, "no stream flagged");
    complete(55);
    wait_cycles(60);
    check(!model_admitted[54] && !model_admitted[57],
          "B waits with 60 admitted and still blocks the younger stream");

    // B fits once D leaves, and the younger stream follows a release
    complete(56);
    wait_admitted(54, 100);
    check(model_admitted[54] && !model_admitted[57], "B admitted, the younger stream waits for room");
    complete(53);
    wait_admitted(57, 100);
    check(model_admitted[57] && (admit_cycle[54] < admit_cycle[57]),
          "B admitted before the younger stream");

    // Two streams that fit once E leaves: the older one goes first
    cfg.age_limit = '0;
    set_budget(80);
    open(58, rect(0, 3, 1, 3, 15), 15);
    open(59, rect(2, 3, 3, 3, 15), 15);
    wait_cycles(60);
    check(!model_admitted[58] && !model_admitted[59],
          "streams of weight 30 wait with 60 admitted under a budget of 80");
    complete(57);
    wait_cycles(20);
    check(model_admitted[58] && !model_admitted[59], "the older of two streams that fit admitted");
    check(admit_cycle[58] == release_cycle[57] + 3,
          $sformatf("admitted 3 cycles after the release (%0d)", admit_cycle[58] - release_cycle[57]));
    finish_all();
    wait_admitted(59, 200);
    finish_all();
    check(status.admitted_weight == 0, "nothing charged at the end of phase 12");
  endtask

  // Phase 13: an OPEN in the first cycle after a core reset
  task automatic phase_open_first_cycle();
    fz_mcast_addr_t addr;
    $display("phase 13: OPEN in the first cycle after a core reset, weighed and admitted");
    set_budget(100);
    start_core_reset();

    // Record the stream in the model
    addr = rect(2, 0, 3, 1, 15);
    model_addr[52] = addr;
    model_tiles[52] = 4;
    model_weight[52] = 4 * 9;
    model_live[52] = 1'b1;
    model_state[52] = STREAM_QUEUED;
    model_end[52] = 1'b0;
    model_mbist[52] = 1'b0;
    model_paused_cycles[52] = 0;
    paused_events[52] = 0;
    model_pass[52] = 0;
    open_seq[52] = ++open_counter;

    // Drive the OPEN in the cycle in which the reset ends, so the first edge takes it
    @(negedge clk);
    rst_n = 1'b1;
    open_valid = 1'b1;
    open_stream = 6'd52;
    open_addr = addr;
    open_weight = 8'd9;
    @(negedge clk);
    open_valid = 1'b0;
    look_stream = 52;
    #1;
    check(look_state == STREAM_QUEUED, "OPEN in the first cycle after reset queued");
    wait_cycles(50);
    check(!model_admitted[52], "OPEN in the first cycle after reset waits for repair-done");

    // Weigh it once the tile table is loaded
    load_types();
    @(negedge clk);
    repair_done = 1'b1;
    wait_admitted(52, 100);
    check(model_admitted[52] && (status.admitted_weight == 36),
          $sformatf("OPEN in the first cycle after reset admitted with weight %0d, expected 36",
                    status.admitted_weight));
    look_stream = 52;
    #1;
    check(look_weight == 16'(model_weight[52]), "weight of the first-cycle OPEN");
    complete(52);
  endtask


  // Phase 14: streams queued on the tiles of an admitted one are admitted oldest first after
  // each release, with the release landing at every point of the admission walk
  task automatic phase_release_order();
    fz_mcast_addr_t shared;
    int             order[4];
    $display("phase 14: A, B, C and D on the same tiles, admitted in OPEN order after each release");
    cfg.age_limit = '0;
    set_budget(100);
    wait_cycles(4);
    shared = rect(0, 0, 1, 0, 15);
    order = '{60, 61, 62, 63};
    for (int delay = 0; delay < 12; delay++) begin
      // Open A, then B, C and D behind it
      open(order[0], shared, 1 + (delay % 3));
      wait_admitted(order[0], 100);
      check(model_admitted[order[0]], $sformatf("A admitted (round %0d)", delay));
      for (int index = 1; index < 4; index++) open(order[index], shared, 1 + ((delay + index) % 3));
      wait_cycles(20 + delay);
      check(!model_admitted[order[1]] && !model_admitted[order[2]] && !model_admitted[order[3]],
            "B, C and D wait for the tiles of A");

      // Release each in turn and expect the oldest waiting stream 3 cycles later
      for (int index = 0; index < 3; index++) begin
        end_stream_now(order[index]);
        wait_cycles(delay);
        send_dones(order[index], model_tiles[order[index]]);
        wait_admitted(order[index + 1], 100);
        check(model_admitted[order[index + 1]],
              $sformatf("stream %0d admitted after the release of %0d", order[index + 1], order[index]));
        for (int later = index + 2; later < 4; later++) begin
          check(!model_admitted[order[later]],
                $sformatf("stream %0d not admitted ahead of the older stream %0d", order[later],
                          order[index + 1]));
        end
        check(admit_cycle[order[index + 1]] == release_cycle[order[index]] + 3,
              $sformatf("stream %0d admitted %0d cycles after the release, expected 3", order[index + 1],
                        admit_cycle[order[index + 1]] - release_cycle[order[index]]));
        wait_cycles(delay % 5);
      end
      complete(order[3]);
    end
    check(status.admitted_weight == 0, "nothing charged at the end of phase 14");
  endtask

  // Answer every pause marker that is out, as the nodes would
  task automatic answer_pauses();
    foreach (model_state[stream]) begin
      if (model_admitted[stream] && (model_state[stream] == STREAM_PAUSING) && (model_answers[stream] > 0))
        send_paused(stream, model_answers[stream]);
    end
  endtask

  // Pick a rectangle from a short list whose members share tiles
  function automatic fz_mcast_addr_t crowded_rect();
    int last;
    last = TILE_GRID_DIM - 1;
    case ($urandom_range(5))
      0: return rect(0, 0, 1, 0, 15);
      1: return rect(1, 0, 2, 0, 15);
      2: return rect(0, 0, 0, 1, 15);
      3: return rect(0, 0, last, 0, 15);
      4: return rect(2, 0, 2, 0, 15);
      default: return rect(0, 1, last, 1, $urandom_range(3));
    endcase
  endfunction

  // Phase 15: random OPEN, release and budget sequences over crowded tiles, with the order
  // checked at every admission
  task automatic phase_release_random();
    int stream;
    int live_count;
    int unsigned clean_before;
    $display("phase 15: random open, release and budget sequences, oldest stream that fits first");
    cfg.age_limit = '0;
    set_budget(10 * TILE_GRID_DIM);
    wait_cycles(4);
    clean_before = order_checks;
    for (int step = 0; step < 1500; step++) begin
      live_count = 0;
      foreach (model_live[other]) live_count += model_live[other];
      case ($urandom_range(9))
        0, 1, 2, 3: begin
          // Open on a random free number, so that age and number differ
          if (live_count < 10) begin
            stream = -1;
            for (int tries = 0; (tries < 8) && (stream < 0); tries++) begin
              int candidate;
              candidate = $urandom_range(STREAMS - 1);
              if (!model_live[candidate] && !model_admitted[candidate]) stream = candidate;
            end
            if (stream >= 0) open(stream, crowded_rect(), $urandom_range(1, 6));
          end
        end
        4, 5, 6: begin
          // Release an admitted stream at a random point of the walk
          stream = -1;
          foreach (model_admitted[other]) begin
            if (model_admitted[other] && (model_state[other] == STREAM_ADMITTED)
                && ((stream < 0) || ($urandom_range(2) == 0))) stream = other;
          end
          if (stream >= 0) begin
            end_stream_now(stream);
            wait_cycles($urandom_range(0, 5));
            send_dones(stream, model_tiles[stream]);
          end
        end
        7: begin
          set_budget($urandom_range(2, 15) * TILE_GRID_DIM);
          wait_cycles($urandom_range(4, 12));
          answer_pauses();
        end
        default: wait_cycles($urandom_range(0, 9));
      endcase
    end

    // Drain with room for everything
    set_budget(32'hffff);
    for (int pass = 0; pass < 200; pass++) begin
      bit any;
      wait_cycles(20);
      answer_pauses();
      finish_all();
      any = 1'b0;
      foreach (model_live[other]) any |= model_live[other];
      if (!any) break;
    end
    live_count = 0;
    foreach (model_live[other]) live_count += model_live[other];
    check(live_count == 0, $sformatf("%0d streams left after the drain", live_count));
    check(status.admitted_weight == 0 && status.pausing_weight == 0, "nothing charged at the end of phase 15");
    $display("  %0d admissions checked for order in this phase, %0d in all, %0d left out after a raise, a resume or a decrease, %0d within 3 cycles of a release",
             order_checks - clean_before, order_checks, order_exempt, order_after_release);
    check(order_checks - clean_before > 100, "enough admissions checked for order");
  endtask

  // Phase 16: an admission that ages a stream holds back the younger streams behind it
  task automatic phase_aged_by_admission();
    int names[4];
    $display("phase 16: A, B, C and D opened before repair-done, B aged by the admission of C");
    names = '{0, 1, 2, 3};
    cfg.age_limit = 8'd1;
    set_budget(6);
    start_core_reset();
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    // Open A, B, C and D on one tile each with weights 2, 5, 1 and 1
    open(names[0], rect(0, 0, 0, 0, 15), 2);
    open(names[1], rect(1, 0, 1, 0, 15), 5);
    open(names[2], rect(2, 0, 2, 0, 15), 1);
    open(names[3], rect(3, 0, 3, 0, 15), 1);
    load_types();
    @(negedge clk);
    repair_done = 1'b1;
    wait_admitted(names[2], 100);
    wait_cycles(60);
    check(model_admitted[names[0]] && model_admitted[names[2]], "A and C admitted");
    check(!model_admitted[names[1]] && (model_pass[names[1]] == 1), "B passed over once and aged");
    check(!model_admitted[names[3]], "D waits behind the aged B");

    // B goes in once A leaves, and D stays out while B and C fill the budget
    complete(names[0]);
    wait_admitted(names[1], 100);
    wait_cycles(20);
    check(model_admitted[names[1]] && !model_admitted[names[3]], "B admitted after A, D still waits");
    complete(names[2]);
    wait_admitted(names[3], 100);
    check(model_admitted[names[3]] && (admit_cycle[names[1]] < admit_cycle[names[3]]),
          "D admitted after B");
    finish_all();
    cfg.age_limit = '0;
    check(status.admitted_weight == 0, "nothing charged at the end of phase 16");
  endtask

  // Stream control model: a setup or resume marker waits a random time for the link, and its
  // event is made when it has gone in. Events are logged in the order they are made.
  int unsigned event_log[STREAMS][$];
  int unsigned marker_queue[STREAMS][$];
  int unsigned marker_wait[STREAMS];
  bit          event_model_on;

  always @(posedge clk) begin
    if (event_model_on && rst_n) begin
      foreach (marker_wait[stream]) begin
        if (marker_wait[stream] == 1) begin
          event_log[stream].push_back(marker_queue[stream].pop_front());
          if (marker_queue[stream].size() != 0) marker_wait[stream] = $urandom_range(20, 60) + 1;
        end
        if (marker_wait[stream] != 0) marker_wait[stream]--;
      end

      // Queue a setup or resume marker behind any that still waits
      if (admit_valid) begin
        if (marker_queue[admit_stream].size() == 0) marker_wait[admit_stream] = $urandom_range(20, 60);
        marker_queue[admit_stream].push_back(1);
      end
      if (resume_valid) begin
        if (marker_queue[resume_stream].size() == 0) marker_wait[resume_stream] = $urandom_range(20, 60);
        marker_queue[resume_stream].push_back(3);
      end
      if (paused_event_valid) event_log[paused_event_stream].push_back(2);
      if (done_event_valid) event_log[done_event_stream].push_back(4);
    end
  end

  // Answer pause markers, which leave behind the stream's setup or resume marker
  task automatic answer_pauses_after_markers();
    foreach (model_state[stream]) begin
      if (model_admitted[stream] && (model_state[stream] == STREAM_PAUSING) && (model_answers[stream] > 0)
          && (marker_wait[stream] == 0))
        send_paused(stream, model_answers[stream]);
    end
  endtask

  // Check admitted, then paused and resumed in pairs, then done
  function automatic bit events_in_order(input int stream);
    int unsigned size;
    size = event_log[stream].size();
    if ((size < 2) || (event_log[stream][0] != 1) || (event_log[stream][size - 1] != 4)) return 1'b0;
    if ((size % 2) != 0) return 1'b0;
    for (int index = 1; index < size - 1; index++) begin
      if (event_log[stream][index] != (((index % 2) != 0) ? 2 : 3)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string events_text(input int stream);
    string text;
    text = "";
    foreach (event_log[stream][index]) text = {text, $sformatf(" %0d", event_log[stream][index])};
    return text;
  endfunction

  // Phase 17: a stream with an empty tile set under budget writes of 0 and 0xffff
  task automatic phase_empty_set_events();
    int empty_stream;
    $display("phase 17: empty tile set, events in order under budget writes of 0 and 0xffff");
    empty_stream = 7;
    set_budget(32'hffff);
    wait_cycles(4);
    foreach (event_log[stream]) event_log[stream].delete();
    foreach (marker_wait[stream]) begin
      marker_wait[stream] = 0;
      marker_queue[stream].delete();
    end
    event_model_on = 1'b1;

    // Two scan streams hold weight, then the empty stream and its end marker
    open(1, rect(0, 1, TILE_GRID_DIM - 1, 1, 15), 2);
    open(2, rect(0, 2, TILE_GRID_DIM - 1, 2, 15), 2);
    wait_admitted(2, 100);
    open(empty_stream, rect(0, 0, TILE_GRID_DIM - 1, TILE_GRID_DIM - 1, 14), 1);
    check(model_tiles[empty_stream] == 0, "no tile of type 14");
    wait_cycles(10);

    // Toggle the budget in consecutive writes while the markers wait for the link
    for (int write = 0; write < 7; write++) begin
      set_budget(((write % 2) != 0) ? 32'hffff : 0);
      wait_cycles($urandom_range(1, 4));
      answer_pauses_after_markers();
    end
    set_budget(32'hffff);
    for (int step = 0; step < 10; step++) begin
      wait_cycles(40);
      answer_pauses_after_markers();
    end

    // End the empty stream once its setup marker is out, then the two others
    wait_admitted(empty_stream, 100);
    while (marker_wait[empty_stream] != 0) @(posedge clk);
    end_stream_now(empty_stream);
    wait_cycles(20);
    finish_all();
    wait_cycles(40);
    foreach (event_log[stream]) begin
      if (event_log[stream].size() != 0) begin
        $display("  stream %0d events:%s", stream, events_text(stream));
        check(events_in_order(stream), $sformatf("stream %0d events in order (%s)", stream, events_text(stream)));
      end
    end
    check(event_log[empty_stream].size() >= 2, "empty stream admitted and done");
    event_model_on = 1'b0;
    check(status.admitted_weight == 0 && status.pausing_weight == 0, "nothing charged at the end of phase 17");
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_governor: seed %0d", seed);
    end else begin
      $display("tb_governor: seed from the simulator");
    end
    rst_n = 1'b0;
    cfg = '0;
    repair_done = 1'b0;
    open_valid = 1'b0;
    open_stream = '0;
    open_addr = '0;
    open_weight = '0;
    end_valid = 1'b0;
    end_stream = '0;
    done_valid = 1'b0;
    done_stream = '0;
    loaded_valid = 1'b0;
    loaded_tile = '0;
    loaded_type = '0;
    tile_req = '0;
    look_stream = '0;
    clear_valid = 1'b0;
    clear_stream = '0;
    open_mbist = 1'b0;
    paused_valid = 1'b0;
    paused_stream = '0;
    paused_busy = '0;
    round_clean = 1'b0;
    event_model_on = 1'b0;
    release_cycle_valid = 1'b0;
    order_checks = 0;
    order_exempt = 0;
    order_after_release = 0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      tile_type[tile] = 4'($urandom_range(3));
      tile_harvested[tile] = 1'b0;
    end
    reset_model();
    repeat (3) @(posedge clk);

    phase_reset_hold();
    phase_order();
    phase_timeout();
    phase_timeout_hold();
    phase_random();
    phase_decrease();
    phase_aged_paused();
    phase_finished_harvested();
    phase_pause_timeout();
    phase_harvest_change();
    phase_reset_pausing();
    phase_aged_behind_older();
    phase_open_first_cycle();
    phase_release_order();
    phase_release_random();
    phase_aged_by_admission();
    phase_empty_set_events();

    wait_cycles(20);
    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
    end else begin
      $display("RESULT: FAIL (%0d of %0d checks failed)", errors, checks);
      $fatal(1, "tb_governor failed");
    end
    $finish;
  end

endmodule
