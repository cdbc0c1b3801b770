// Round-robin arbiter unit test

module tb_fz_rr_arb;

  localparam int unsigned N = 5;
  localparam int unsigned PERIOD = 10;
  localparam int unsigned RANDOM_CYCLES = 5000;
  localparam int unsigned FAIR_CYCLES = 1000;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic [N-1:0] request;
  logic advance;
  logic [N-1:0] grant;
  logic single_request;
  logic single_advance;
  logic single_grant;

  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned pointer;
  int unsigned request_percent;
  int unsigned advance_percent;
  int unsigned waited[N];
  int unsigned longest_wait;

  fz_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  fz_rr_arb #(
      .N(1)
  ) u_single (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(single_request),
      .advance(single_advance),
      .grant  (single_grant)
  );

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

  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] requests,
                                                  input int unsigned start);
    for (int step = 0; step < N; step++) begin
      int unsigned index = (start + step) % N;
      if (requests[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  // Drive requests away from the sampling edge
  always @(negedge clk) begin
    for (int i = 0; i < N; i++) begin
      request[i] <= ($urandom_range(99) < request_percent);
    end
    advance <= ($urandom_range(99) < advance_percent);
    single_request <= 1'($urandom_range(1));
    single_advance <= 1'($urandom_range(1));
  end

  // Compare with the pointer model and measure waiting time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= 0;
      for (int i = 0; i < N; i++) waited[i] <= 0;
    end else begin
      logic [N-1:0] expected;
      expected = expected_grant(request, pointer);
      checks += 1;
      if (grant !== expected) begin
        errors += 1;
        $error("grant %b, expected %b (requests %b, pointer %0d)", grant, expected, request,
               pointer);
      end
      if (single_grant !== single_request) begin
        errors += 1;
        $error("single arbiter grant %b for request %b", single_grant, single_request);
      end
      if (advance && (expected != '0)) begin
        for (int i = 0; i < N; i++) begin
          if (expected[i]) pointer <= (i + 1) % N;
        end
      end
      for (int i = 0; i < N; i++) begin
        if (request[i] && !(advance && expected[i])) begin
          waited[i] <= waited[i] + 1;
          if (waited[i] + 1 > longest_wait) longest_wait = waited[i] + 1;
        end else begin
          waited[i] <= 0;
        end
      end
    end
  end

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_fz_rr_arb: seed %0d", seed);

    cycle = 0;
    checks = 0;
    errors = 0;
    longest_wait = 0;
    request_percent = 50;
    advance_percent = 70;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("random requests and advances");
    repeat (RANDOM_CYCLES / 2) @(posedge clk);

    $display("reset in mid-traffic");
    repeat ($urandom_range(PERIOD - 1, 1)) #1;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (RANDOM_CYCLES / 2) @(posedge clk);

    // Every requester waits fewer than N grants when all request and every grant advances
    $display("fairness with all requesting");
    request_percent = 100;
    advance_percent = 100;
    repeat (N + 1) @(posedge clk);
    longest_wait = 0;
    repeat (FAIR_CYCLES) @(posedge clk);
    checks += 1;
    if (longest_wait > N - 1) begin
      errors += 1;
      $error("a requester waited %0d cycles with %0d requesters", longest_wait, N);
    end
    $display("longest wait %0d cycles", longest_wait);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", errors, checks);
      $fatal(1, "tb_fz_rr_arb failed");
    end
  end

endmodule
