// LZ decoder unit test

module tb_lz_decoder;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned CASE_WORDS = 65536;
  localparam int unsigned BYTE_COUNT_W = 15;
  localparam int unsigned WINDOWS = 2;
  localparam logic [31:0] MAGIC = 32'h1dec0001;
  localparam int unsigned START_LATENCY = 6;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;

  function automatic int unsigned window_of(input int unsigned index);
    return (index == 0) ? 256 : 8;
  endfunction

  logic clk;
  logic rst_n;
  int unsigned cycle;
  logic [31:0] case_words[CASE_WORDS];
  int unsigned checks;
  int unsigned errors;

  logic start[WINDOWS];
  logic [BYTE_COUNT_W-1:0] start_bytes;
  logic word_valid[WINDOWS];
  logic word_ready[WINDOWS];
  logic [31:0] word_data;
  logic out_valid[WINDOWS];
  logic out_ready[WINDOWS];
  logic [2:0] out_count[WINDOWS];
  logic [31:0] out_data[WINDOWS];
  logic busy[WINDOWS];

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  for (genvar w = 0; w < WINDOWS; w++) begin : g_dut
    fz_lz_decoder #(
        .WINDOW      (window_of(w)),
        .BYTE_COUNT_W(BYTE_COUNT_W)
    ) u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (start[w]),
        .start_bytes(start_bytes),
        .word_valid (word_valid[w]),
        .word_ready (word_ready[w]),
        .word_data  (word_data),
        .out_valid  (out_valid[w]),
        .out_ready  (out_ready[w]),
        .out_count  (out_count[w]),
        .out_data   (out_data[w]),
        .busy       (busy[w])
    );
  end

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // Run one stream through one decoder; returns the cycles from start to the last byte
  task automatic run_case(input int unsigned w, input int unsigned base,
                          input int unsigned byte_count, input int unsigned word_count,
                          input int unsigned stall_percent, input string name,
                          output int unsigned cycles);
    int unsigned next_word;
    int unsigned next_byte;
    int unsigned first_cycle;
    int unsigned expected_base;
    logic word_taken;
    logic out_taken;
    logic [2:0] taken_count;
    logic [31:0] taken_data;
    expected_base = base + word_count;
    next_word = 0;
    next_byte = 0;

    @(negedge clk);
    start[w] = 1'b1;
    start_bytes = BYTE_COUNT_W'(byte_count);
    @(negedge clk);
    start[w] = 1'b0;
    first_cycle = cycle;

    while (next_byte < byte_count) begin
      // Offer the next token word, zeros past the end
      word_valid[w] = ($urandom_range(99) >= stall_percent);
      word_data = (next_word < word_count) ? case_words[base+next_word] : '0;
      out_ready[w] = ($urandom_range(99) >= stall_percent);
      #1;
      word_taken  = word_valid[w] && word_ready[w];
      out_taken   = out_valid[w] && out_ready[w];
      taken_count = out_count[w];
      taken_data  = out_data[w];
      @(posedge clk);
      if (word_taken) next_word++;
      if (out_taken) begin
        for (int i = 0; i < int'(taken_count); i++) begin
          logic [31:0] expected_word;
          logic [ 7:0] expected;
          expected_word = case_words[expected_base+(next_byte/4)];
          expected = expected_word[8*(next_byte%4)+:8];
          if (next_byte < byte_count) begin
            check(
                taken_data[8*i+:8] == expected, $sformatf(
                "%s: byte %0d is %02h, expected %02h", name, next_byte, taken_data[8*i+:8], expected
                ));
          end
          next_byte++;
        end
        check(taken_count != 3'd0, $sformatf("%s: output with no bytes", name));
      end
      @(negedge clk);
      if (cycle - first_cycle > 100000) begin
        check(1'b0, $sformatf("%s: stuck after %0d of %0d bytes", name, next_byte, byte_count));
        break;
      end
    end
    cycles = cycle - first_cycle;
    check(next_byte == byte_count, $sformatf(
          "%s: %0d bytes out, expected %0d", name, next_byte, byte_count));
    word_valid[w] = 1'b0;
    out_ready[w]  = 1'b1;
    @(negedge clk);
    check(!busy[w], $sformatf("%s: decoder busy after the last byte", name));
  endtask

  initial begin
    int unsigned seed;
    int unsigned case_count;
    int unsigned base;
    int unsigned total_bytes;
    int unsigned total_cycles;
    int unsigned copy_bytes;
    int unsigned copy_cycles;
    string case_file;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_file)) case_file = "dv/tests/cases/lz_decoder.hex";
    process::self().srandom(seed);
    $display("tb_lz_decoder: seed %0d, cases from %s", seed, case_file);
    for (int i = 0; i < CASE_WORDS; i++) case_words[i] = 'x;
    $readmemh(case_file, case_words);
    if (case_words[0] !== MAGIC) begin
      $display("RESULT: FAIL case file %s is missing or has no magic word", case_file);
      $fatal(1, "case file");
    end

    cycle  = 0;
    checks = 0;
    errors = 0;
    for (int w = 0; w < WINDOWS; w++) begin
      start[w] = 1'b0;
      word_valid[w] = 1'b0;
      out_ready[w] = 1'b1;
    end
    word_data = '0;
    start_bytes = '0;

    // Words offered in the first cycle after reset are not taken
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    word_valid[0] = 1'b1;
    @(posedge clk);
    check(!out_valid[0] && !busy[0], "decoder active without a start");
    @(negedge clk);
    word_valid[0] = 1'b0;

    case_count = case_words[1];
    base = 2;
    total_bytes = 0;
    total_cycles = 0;
    copy_bytes = 0;
    copy_cycles = 1;
    for (int c = 0; c < int'(case_count); c++) begin
      int unsigned window;
      int unsigned byte_count;
      int unsigned word_count;
      int unsigned execute_cycles;
      int unsigned w;
      int unsigned cycles;
      string name;
      window = case_words[base];
      byte_count = case_words[base+1];
      word_count = case_words[base+2];
      execute_cycles = case_words[base+3];
      w = (window == 256) ? 0 : 1;
      name = $sformatf("case %0d (window %0d, %0d bytes)", c, window, byte_count);

      // Full rate first, then with stalls on both sides
      run_case(w, base + 4, byte_count, word_count, 0, name, cycles);
      check(cycles <= execute_cycles + START_LATENCY, $sformatf(
            "%s: %0d cycles, at most %0d expected", name, cycles, execute_cycles + START_LATENCY));
      total_bytes += byte_count;
      total_cycles += cycles;
      if (byte_count * copy_cycles > copy_bytes * cycles) begin
        copy_bytes  = byte_count;
        copy_cycles = cycles;
      end
      run_case(w, base + 4, byte_count, word_count, 30, {name, " with stalls"}, cycles);
      base += 4 + word_count + (byte_count + 3) / 4;
      if (c % 50 == 49) $display("%0d of %0d streams done, %0d checks", c + 1, case_count, checks);
    end

    // Reset in the middle of a stream, then the first stream again
    begin
      int unsigned cycles;
      int unsigned first_bytes;
      first_bytes = case_words[3];
      fork
        run_case(0, 6, first_bytes, case_words[4], 0, "stream cut by reset", cycles);
      join_none
      repeat (3) @(posedge clk);
      rst_n = 1'b0;
      disable fork;
      #1;
      check(!out_valid[0] && !busy[0], "decoder output held in reset");
      @(negedge clk);
      rst_n = 1'b1;
      start[0] = 1'b0;
      word_valid[0] = 1'b0;
      out_ready[0] = 1'b1;
      run_case(0, 6, first_bytes, case_words[4], 10, "first stream after reset", cycles);
    end

    $display("full rate: %0d bytes in %0d cycles, %0d.%02d bytes a cycle", total_bytes,
             total_cycles, total_bytes / total_cycles, (100 * total_bytes / total_cycles) % 100);
    $display("fastest stream: %0d bytes in %0d cycles, %0d.%02d bytes a cycle", copy_bytes,
             copy_cycles, copy_bytes / copy_cycles, (100 * copy_bytes / copy_cycles) % 100);
    if (errors == 0 && checks > case_count) begin
      $display("RESULT: PASS (%0d streams, %0d checks)", case_count, checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", errors, checks);
      $fatal(1, "tb_lz_decoder failed");
    end
  end

endmodule
