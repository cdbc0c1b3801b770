// FIFO unit test

module tb_fz_fifo;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CASES = 3;
  localparam int unsigned PERIOD = 10;
  localparam int unsigned TRAFFIC_CYCLES = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  function automatic int unsigned depth_of(input int unsigned index);
    case (index)
      0: return 1;
      1: return 4;
      default: return 5;
    endcase
  endfunction

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned checks[CASES];
  int unsigned errors[CASES];
  int unsigned transfers[CASES];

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
    localparam int unsigned DEPTH = depth_of(c);
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic in_valid;
    logic in_ready;
    logic [WIDTH-1:0] in_data;
    logic out_valid;
    logic out_ready;
    logic [WIDTH-1:0] out_data;
    logic [COUNT_W-1:0] count;
    logic [WIDTH-1:0] model_q[$];
    int unsigned edges_since_reset;

    fz_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );

    // Drive random traffic away from the sampling edge
    always @(negedge clk) begin
      in_valid <= ($urandom_range(99) < push_percent);
      in_data <= WIDTH'($urandom);
      out_ready <= ($urandom_range(99) < pop_percent);
    end

    // Compare with the queue model
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model_q.delete();
        edges_since_reset <= 0;
      end else begin
        edges_since_reset <= edges_since_reset + 1;
        checks[c] += 1;
        if (in_ready !== ((edges_since_reset > 0) && (model_q.size() < DEPTH))) begin
          errors[c] += 1;
          $error("depth %0d: in_ready %b with %0d stored", DEPTH, in_ready, model_q.size());
        end
        if (out_valid !== (model_q.size() > 0)) begin
          errors[c] += 1;
          $error("depth %0d: out_valid %b with %0d stored", DEPTH, out_valid, model_q.size());
        end
        if (count !== COUNT_W'(model_q.size())) begin
          errors[c] += 1;
          $error("depth %0d: count %0d, expected %0d", DEPTH, count, model_q.size());
        end
        if (out_valid && (model_q.size() > 0) && (out_data !== model_q[0])) begin
          errors[c] += 1;
          $error("depth %0d: out_data %h, expected %h", DEPTH, out_data, model_q[0]);
        end
        if (out_valid && out_ready && (model_q.size() > 0)) begin
          void'(model_q.pop_front());
          transfers[c] += 1;
        end
        if (in_valid && in_ready) begin
          model_q.push_back(in_data);
        end
      end
    end

    // Nothing is offered during reset
    always @(posedge clk) begin
      if (!rst_n && (in_ready !== 1'b0 || out_valid !== 1'b0)) begin
        errors[c] += 1;
        $error("depth %0d: handshake open during reset", DEPTH);
      end
    end
  end

  task automatic run_phase(input string name, input int unsigned push, input int unsigned pop,
                           input int unsigned cycles);
    $display("phase %s: push %0d%%, pop %0d%%, %0d cycles", name, push, pop, cycles);
    push_percent = push;
    pop_percent = pop;
    repeat (cycles) @(posedge clk);
  endtask

  // Reset asynchronously in mid-cycle and release on a falling edge
  task automatic pulse_reset(input int unsigned low_cycles);
    repeat ($urandom_range(PERIOD - 1, 1)) #1;
    rst_n = 1'b0;
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    int unsigned total_checks;
    int unsigned total_errors;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_fz_fifo: seed %0d", seed);

    cycle = 0;
    push_percent = 80;
    pop_percent = 80;
    // Start high and fall after time zero, so an asynchronous reset sees a real edge
    // even when the flops start from random two-state values
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_phase("fill", 90, 10, TRAFFIC_CYCLES / 8);
    run_phase("drain", 10, 90, TRAFFIC_CYCLES / 8);
    run_phase("streaming", 100, 100, TRAFFIC_CYCLES / 8);
    run_phase("random", 50, 50, TRAFFIC_CYCLES / 4);

    $display("reset in mid-traffic");
    push_percent = 90;
    pop_percent = 30;
    pulse_reset(1);
    run_phase("after reset", 90, 30, TRAFFIC_CYCLES / 8);
    pulse_reset(3);
    run_phase("after long reset", 60, 60, TRAFFIC_CYCLES / 8);

    run_phase("final drain", 0, 100, 20);

    total_checks = 0;
    total_errors = 0;
    for (int c = 0; c < CASES; c++) begin
      $display("depth %0d: %0d checks, %0d words passed, %0d errors", depth_of(c), checks[c],
               transfers[c], errors[c]);
      total_checks += checks[c];
      total_errors += errors[c];
      if (transfers[c] < TRAFFIC_CYCLES / 8) begin
        total_errors += 1;
        $error("depth %0d: only %0d words passed", depth_of(c), transfers[c]);
      end
    end

    if (total_errors == 0) begin
      $display("RESULT: PASS (%0d checks)", total_checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", total_errors, total_checks);
      $fatal(1, "tb_fz_fifo failed");
    end
  end

endmodule
