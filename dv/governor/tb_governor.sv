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

  fz_governor u_dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_ctrl_cfg            (cfg),
    .dist_gov_repair_done     (repair_done),
    .stream_gov_open_valid    (open_valid),
    .stream_gov_open_stream   (open_stream),
    .stream_gov_open_addr     (open_addr),
    .stream_gov_open_weight   (open_weight),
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
    .sink_gov_done_valid      (done_valid),
    .sink_gov_done_stream     (done_stream),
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
  int unsigned          done_events[STREAMS];
  int unsigned          error_events[STREAMS];
  int unsigned          abort_count[STREAMS];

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

  // Every admission is checked against the rules
  always @(posedge clk) begin
    if (rst_n && admit_valid) begin
      int stream;
      stream = admit_stream;
      check(repair_done, "admission only after repair-done");
      check(!model_admitted[stream], "admitted once");
      check(model_charged + model_weight[stream] <= status.live_budget,
            $sformatf("stream %0d weight %0d fits (charged %0d, live %0d)", stream, model_weight[stream],
                      model_charged, status.live_budget));
      for (int tile = 0; tile < NUM_TILES; tile++) begin
        if (in_set(model_addr[stream], tile)) begin
          check(!model_busy[tile], $sformatf("tile %0d of stream %0d free at admission", tile, stream));
          model_busy[tile] = 1'b1;
          model_owner[tile] = stream;
        end
      end
      model_admitted[stream] = 1'b1;
      model_charged += model_weight[stream];
      admit_order.push_back(stream);
      admit_cycle[stream] = cycle;
    end
    if (rst_n && release_valid) begin
      int stream;
      stream = release_stream;
      check(model_admitted[stream], "release of an admitted stream");
      for (int tile = 0; tile < NUM_TILES; tile++) begin
        if (model_busy[tile] && (model_owner[tile] == stream)) model_busy[tile] = 1'b0;
      end
      model_admitted[stream] = 1'b0;
      model_live[stream] = 1'b0;
      model_charged -= model_weight[stream];
      release_count[stream]++;
    end
    if (rst_n && done_event_valid) done_events[done_event_stream]++;
    if (rst_n && error_event_valid) error_events[error_event_stream]++;
    if (rst_n && abort_valid) abort_count[abort_stream]++;
    if (rst_n) begin
      check(32'(status.admitted_weight) + 32'(status.pausing_weight) <= 32'(status.live_budget),
            "admitted weight within the live budget");
      check(status.admitted_weight == 16'(model_charged) || admit_valid || release_valid,
            "admitted weight matches the model");
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Stimulus, driven between clock edges
  task automatic open(input int stream, input fz_mcast_addr_t addr, input int weight);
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
    @(negedge clk);
    open_valid = 1'b1;
    open_stream = STREAM_W'(stream);
    open_addr = addr;
    open_weight = WEIGHT_W'(weight);
    @(negedge clk);
    open_valid = 1'b0;
  endtask

  task automatic end_stream_now(input int stream);
    @(negedge clk);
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
      @(negedge clk);
      done_valid = 1'b0;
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
    model_charged = 0;
    admit_order.delete();
  endtask

  // Phase 1: a stream opened in the first cycle after reset waits for repair-done
  task automatic phase_reset_hold();
    logic [31:0] value;
    logic        error;
    $display("phase 1: stream opened in the first cycle after reset, admission held until repair-done");
    cfg.budget = 16'hffff;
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
    cfg.budget = 16'd100;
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
    cfg.budget = 16'hffff;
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
    cfg.budget = 16'd100;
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
    cfg.budget = 16'($urandom_range(20, 300));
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
        cfg.budget = 16'hffff;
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
