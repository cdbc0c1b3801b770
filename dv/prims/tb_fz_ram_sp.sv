// Single-port RAM unit test

module tb_fz_ram_sp;

  localparam int unsigned CASES = 4;
  localparam int unsigned PERIOD = 10;
  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;

  // Flops, one deep macro, a two by two macro tile and three shallow macro slices
  function automatic int unsigned width_of(input int unsigned index);
    case (index)
      0: return 32;
      1: return 32;
      2: return 40;
      default: return 72;
    endcase
  endfunction

  function automatic int unsigned depth_of(input int unsigned index);
    case (index)
      0: return 64;
      1: return 2048;
      2: return 4096;
      default: return 128;
    endcase
  endfunction

  logic clk;
  int unsigned cycle;
  int unsigned checks[CASES];
  int unsigned errors[CASES];
  int unsigned compared[CASES];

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

  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam int unsigned WIDTH = width_of(c);
    localparam int unsigned DEPTH = depth_of(c);
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic enable;
    logic write;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] rdata;
    logic [WIDTH-1:0] model[int unsigned];
    logic [WIDTH-1:0] expected;
    logic expected_known;
    logic [ADDR_W-1:0] window_base;

    fz_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk   (clk),
        .enable(enable),
        .write (write),
        .addr  (addr),
        .wdata (wdata),
        .rdata (rdata)
    );

    // Drive a random operation, mostly inside a small moving window so reads hit written words
    always @(negedge clk) begin
      int unsigned choice;
      logic [WIDTH+31:0] random_bits;
      choice = $urandom_range(99);
      if ($urandom_range(199) == 0) window_base <= ADDR_W'($urandom);
      enable <= (choice >= 20);
      write <= (choice >= 60);
      if ($urandom_range(9) == 0) begin
        addr <= ADDR_W'($urandom);
      end else begin
        addr <= window_base + ADDR_W'($urandom_range(15));
      end
      for (int i = 0; i < WIDTH; i += 32) begin
        random_bits[i+:32] = $urandom;
      end
      wdata <= random_bits[WIDTH-1:0];
    end

    // Compare with the last read of the model
    always @(posedge clk) begin
      if (cycle > 2) begin
        checks[c] += 1;
        if (expected_known) begin
          compared[c] += 1;
          if (rdata !== expected) begin
            errors[c] += 1;
            $error("%0d x %0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
          end
        end
      end
      if (enable && !write) begin
        expected_known <= model.exists(int'(addr));
        if (model.exists(int'(addr))) expected <= model[int'(addr)];
      end
      if (enable && write) begin
        model[int'(addr)] = wdata;
      end
    end

    initial begin
      expected_known = 1'b0;
      window_base = '0;
    end
  end

  initial begin
    int unsigned seed;
    int unsigned total_checks;
    int unsigned total_errors;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_fz_ram_sp: seed %0d", seed);
    cycle = 0;

    $display("random reads, writes and idle cycles for %0d cycles", TRAFFIC_CYCLES);
    repeat (TRAFFIC_CYCLES) @(posedge clk);

    total_checks = 0;
    total_errors = 0;
    for (int c = 0; c < CASES; c++) begin
      $display("%0d x %0d: %0d cycles, %0d read words compared, %0d errors", depth_of(c),
               width_of(c), checks[c], compared[c], errors[c]);
      total_checks += compared[c];
      total_errors += errors[c];
      if (compared[c] < TRAFFIC_CYCLES / 4) begin
        total_errors += 1;
        $error("%0d x %0d: only %0d reads compared", depth_of(c), width_of(c), compared[c]);
      end
    end

    if (total_errors == 0) begin
      $display("RESULT: PASS (%0d checks)", total_checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", total_errors, total_checks);
      $fatal(1, "tb_fz_ram_sp failed");
    end
  end

endmodule
