// Clock gate and synchronizer unit test

module tb_fz_clock_reset;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned CYCLES = 3000;
  localparam int unsigned WATCHDOG_CYCLES = 10000;
  localparam int unsigned SYNC_WIDTH = 4;
  localparam int unsigned SYNC_STAGES = 3;
  localparam int unsigned RESET_STAGES = 2;
  localparam int unsigned HELD_SYNCS = 8;

  logic clk;
  logic rst_n;
  logic enable;
  logic test_enable;
  logic gated_clk;
  logic [SYNC_WIDTH-1:0] async_in;
  logic [SYNC_WIDTH-1:0] sync_out;
  logic async_rst_n;
  logic sync_rst_n;
  // Declared low, so that it never has a falling edge
  logic held_rst_n = 1'b0;
  logic [HELD_SYNCS-1:0] held_sync_rst_n;

  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned gated_edges;
  logic enable_at_rise;
  logic [SYNC_WIDTH-1:0] sync_history[SYNC_STAGES];
  int unsigned edges_since_release;
  logic reset_released;

  fz_clk_gate u_clk_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .gated_clk  (gated_clk)
  );

  fz_sync #(
      .WIDTH (SYNC_WIDTH),
      .STAGES(SYNC_STAGES)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(async_in),
      .sync_out(sync_out)
  );

  fz_reset_sync #(
      .STAGES(RESET_STAGES)
  ) u_reset_sync (
      .clk        (clk),
      .async_rst_n(async_rst_n),
      .sync_rst_n (sync_rst_n)
  );

  // Reset synchronizers whose input is low from the start and never falls. Each has
  // its own depth, because Verilator merges identical instances into one.
  for (genvar i = 0; i < HELD_SYNCS; i++) begin : g_held
    fz_reset_sync #(
        .STAGES(RESET_STAGES + i)
    ) u_reset_sync (
        .clk        (clk),
        .async_rst_n(held_rst_n),
        .sync_rst_n (held_sync_rst_n[i])
    );
  end

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Change the gate enables at random points of both clock phases, never on an edge
  always begin
    int unsigned offset;
    @(posedge clk);
    offset = $urandom_range(PERIOD - 2, 1);
    if (offset >= PERIOD / 2) offset += 1;
    repeat (offset) #1;
    enable = 1'($urandom_range(1));
    test_enable = ($urandom_range(3) == 0);
  end

  // Gate: the enable seen at the rising edge holds for the whole high phase
  always @(posedge clk) enable_at_rise <= enable || test_enable;
  always @(posedge gated_clk) gated_edges += 1;

  always @(negedge clk) begin
    if (cycle > 1) begin
      checks += 1;
      if (gated_clk !== 1'b0) begin
        errors += 1;
        $error("gated clock high while the clock is low");
      end
    end
  end

  initial begin
    #(PERIOD / 2 + 2);
    forever begin
      #(PERIOD);
      if (cycle > 1) begin
        checks += 1;
        if (gated_clk !== enable_at_rise) begin
          errors += 1;
          $error("gated clock %b in the high phase, enable at the edge %b", gated_clk,
                 enable_at_rise);
        end
      end
    end
  end

  // Synchronizer: the input appears after exactly SYNC_STAGES edges
  always @(negedge clk) async_in <= SYNC_WIDTH'($urandom);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SYNC_STAGES; i++) sync_history[i] <= '0;
    end else begin
      checks += 1;
      if (sync_out !== sync_history[SYNC_STAGES-1]) begin
        errors += 1;
        $error("sync_out %h, expected %h", sync_out, sync_history[SYNC_STAGES-1]);
      end
      sync_history[0] <= async_in;
      for (int i = 1; i < SYNC_STAGES; i++) sync_history[i] <= sync_history[i-1];
    end
  end

  // Reset synchronizer: release after exactly RESET_STAGES edges
  always @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      edges_since_release <= 0;
    end else begin
      edges_since_release <= edges_since_release + 1;
      checks += 1;
      if (sync_rst_n !== (edges_since_release >= RESET_STAGES)) begin
        errors += 1;
        $error("sync_rst_n %b after %0d edges", sync_rst_n, edges_since_release);
      end
    end
  end

  task automatic pulse_async_reset(input int unsigned low_time);
    repeat ($urandom_range(PERIOD - 1, 1)) #1;
    async_rst_n = 1'b0;
    #1;
    checks += 1;
    if (sync_rst_n !== 1'b0) begin
      errors += 1;
      $error("sync_rst_n did not assert with the asynchronous reset");
    end
    repeat (low_time) #1;
    async_rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_fz_clock_reset: seed %0d", seed);

    cycle = 0;
    checks = 0;
    errors = 0;
    gated_edges = 0;
    rst_n = 1'b1;
    async_rst_n = 1'b1;
    #1;
    checks += 1;
    if (held_sync_rst_n !== '0) begin
      errors += 1;
      $error("held reset synchronizers %b before the first clock edge", held_sync_rst_n);
    end
    rst_n = 1'b0;
    async_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    async_rst_n = 1'b1;

    $display("random gate enables and synchronizer inputs");
    repeat (CYCLES / 2) @(posedge clk);

    $display("asynchronous reset pulses");
    for (int pulse = 0; pulse < 40; pulse++) begin
      pulse_async_reset($urandom_range(3 * PERIOD, 2));
      repeat ($urandom_range(6, 1)) @(posedge clk);
    end
    repeat (CYCLES / 2) @(posedge clk);

    checks += 1;
    if (gated_edges < CYCLES / 4) begin
      errors += 1;
      $error("only %0d gated clock edges", gated_edges);
    end
    $display("%0d gated clock edges, %0d checks, %0d errors", gated_edges, checks, errors);
    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", errors, checks);
      $fatal(1, "tb_fz_clock_reset failed");
    end
  end

endmodule
