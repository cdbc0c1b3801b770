// LZ encoder testbench

// Testbench code mixes int and packed fields on purpose, so widths are not linted here.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_lz_encoder;
  import fz_pkg::*;

  localparam int unsigned UNITS = 2;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned CASE_WORDS = 65536;

  logic       clk;
  logic       rst_n;
  logic       in_valid      [UNITS];
  logic       in_ready      [UNITS];
  logic [7:0] in_byte       [UNITS];
  logic       in_last       [UNITS];
  logic       token_valid   [UNITS];
  logic       token_ready   [UNITS];
  logic       token_match   [UNITS];
  logic [7:0] token_literal [UNITS];
  logic [4:0] token_length  [UNITS];
  logic [7:0] token_distance[UNITS];
  logic       token_last    [UNITS];

  fz_lz_encoder #(
      .WINDOW(256)
  ) u_window_256 (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid[0]),
      .in_ready      (in_ready[0]),
      .in_byte       (in_byte[0]),
      .in_last       (in_last[0]),
      .token_valid   (token_valid[0]),
      .token_ready   (token_ready[0]),
      .token_match   (token_match[0]),
      .token_literal (token_literal[0]),
      .token_length  (token_length[0]),
      .token_distance(token_distance[0]),
      .token_last    (token_last[0])
  );

  fz_lz_encoder #(
      .WINDOW(8)
  ) u_window_8 (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid[1]),
      .in_ready      (in_ready[1]),
      .in_byte       (in_byte[1]),
      .in_last       (in_last[1]),
      .token_valid   (token_valid[1]),
      .token_ready   (token_ready[1]),
      .token_match   (token_match[1]),
      .token_literal (token_literal[1]),
      .token_length  (token_length[1]),
      .token_distance(token_distance[1]),
      .token_last    (token_last[1])
  );

  typedef logic [31:0] word_list_t[$];

  logic [31:0] window_256_words[CASE_WORDS];
  logic [31:0] window_8_words[CASE_WORDS];
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned seed;
  int unsigned tokens_seen[UNITS];
  logic [31:0] expected_tokens[UNITS][$];
  bit          expected_last[UNITS][$];
  bit          stall_tokens;
  bit          discard_tokens[UNITS];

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

  function automatic logic [31:0] case_word(input int unit, input int index);
    return (unit == 0) ? window_256_words[index] : window_8_words[index];
  endfunction

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // Token value as the format sends it
  function automatic logic [31:0] token_code(input int unit);
    if (token_match[unit]) begin
      return (32'd14 << 16) | (32'(token_distance[unit]) << 6) | (32'(token_length[unit]) << 1) | 32'd1;
    end
    return (32'd9 << 16) | (32'(token_literal[unit]) << 1);
  endfunction

  // Compare every token with the reference
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_monitor
    always @(posedge clk) begin
      if (!rst_n) begin
        check(!token_valid[unit] && !in_ready[unit], "no transfer during reset");
      end else if (token_valid[unit] && token_ready[unit] && !discard_tokens[unit]) begin
        tokens_seen[unit]++;
        check(expected_tokens[unit].size() != 0, $sformatf("unit %0d token expected", unit));
        if (expected_tokens[unit].size() != 0) begin
          check(token_code(unit) == expected_tokens[unit][0],
                $sformatf("unit %0d token %0d: %h expected %h", unit, tokens_seen[unit], token_code(unit),
                          expected_tokens[unit][0]));
          check(token_last[unit] == expected_last[unit][0], $sformatf("unit %0d token last flag", unit));
          void'(expected_tokens[unit].pop_front());
          void'(expected_last[unit].pop_front());
        end
      end
    end

    always @(negedge clk) begin
      token_ready[unit] = !stall_tokens || ($urandom_range(3) != 0);
    end
  end

  // Offer one session; with no gaps every byte must be taken at once
  task automatic run_session(input int unit, input int index, input bit gaps, output int byte_count,
                             output int stall_cycles);
    int          count;
    int          tokens;
    int          position;
    int          offset;
    offset = 1;
    for (int skip = 0; skip < index; skip++) begin
      offset += case_word(unit, offset) + 1;
      offset += case_word(unit, offset) + 1;
    end
    count = case_word(unit, offset);
    tokens = case_word(unit, offset+count+1);
    for (int token = 0; token < tokens; token++) begin
      expected_tokens[unit].push_back(case_word(unit, offset+count+2+token));
      expected_last[unit].push_back(token == tokens - 1);
    end
    stall_cycles = 0;
    position = 0;
    while (position < count) begin
      @(negedge clk);
      if (gaps && ($urandom_range(4) == 0)) begin
        in_valid[unit] = 1'b0;
        continue;
      end
      in_valid[unit] = 1'b1;
      in_byte[unit] = 8'(case_word(unit, offset+1+position));
      in_last[unit] = (position == count - 1);
      @(posedge clk);
      if (in_ready[unit]) begin
        position++;
      end else if (position != 0) begin
        stall_cycles++;
      end
    end
    @(negedge clk);
    in_valid[unit] = 1'b0;
    in_last[unit] = 1'b0;
    while (expected_tokens[unit].size() != 0) begin
      @(negedge clk);
    end
    byte_count = count;
  endtask

  // Run every session of one unit, then again with gaps and token stalls
  task automatic run_unit(input int unit, input bit gaps);
    int sessions;
    int byte_count;
    int stall_cycles;
    int total_bytes;
    int total_stalls;
    int start_cycle;
    sessions = case_word(unit, 0);
    total_bytes = 0;
    total_stalls = 0;
    start_cycle = cycle;
    for (int index = 0; index < sessions; index++) begin
      run_session(unit, index, gaps, byte_count, stall_cycles);
      total_bytes += byte_count;
      total_stalls += stall_cycles;
      if (!gaps) begin
        check(stall_cycles == 0, $sformatf("unit %0d session %0d: %0d bytes waited for ready", unit, index,
                                           stall_cycles));
      end
    end
    $display("unit %0d%s: %0d sessions, %0d bytes, %0d stalled bytes, %0d cycles in all", unit,
             gaps ? " with gaps" : "", sessions, total_bytes, total_stalls, cycle - start_cycle);
    if (!gaps) begin
      $display("unit %0d: %0.3f bytes per cycle inside sessions", unit,
               real'(total_bytes) / real'(total_bytes + total_stalls));
    end
  endtask

  // Reset in mid-session, then a session from the first cycle after reset
  task automatic reset_mid_session(input int unit);
    int offset;
    int count;
    offset = 1;
    count = case_word(unit, offset);
    discard_tokens[unit] = 1'b1;
    for (int position = 0; position < 20; position++) begin
      @(negedge clk);
      in_valid[unit] = 1'b1;
      in_byte[unit] = 8'(case_word(unit, offset+1+(position % count)));
      in_last[unit] = 1'b0;
    end
    @(negedge clk);
    rst_n = 1'b0;
    in_valid[unit] = 1'b0;
    expected_tokens[unit].delete();
    expected_last[unit].delete();
    repeat (3) @(negedge clk);
    discard_tokens[unit] = 1'b0;
    rst_n = 1'b1;
    $display("unit %0d: reset in mid-session done", unit);
  endtask

  initial begin
    string path;
    int    dummy_count;
    int    dummy_stalls;
    // Give the asynchronous reset a falling edge, so a random start state is cleared
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    stall_tokens = 1'b0;
    for (int unit = 0; unit < UNITS; unit++) begin
      discard_tokens[unit] = 1'b0;
      in_valid[unit] = 1'b0;
      in_byte[unit] = '0;
      in_last[unit] = 1'b0;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("cases=%s", path)) begin
      $display("RESULT: FAIL no +cases file");
      $fatal(1, "no case file");
    end
    $readmemh(path, window_256_words);
    if (!$value$plusargs("cases8=%s", path)) begin
      $display("RESULT: FAIL no +cases8 file");
      $fatal(1, "no case file");
    end
    $readmemh(path, window_8_words);
    for (int unit = 0; unit < UNITS; unit++) begin
      if ((case_word(unit, 0) === 'x) || (case_word(unit, 0) == 0)) begin
        $display("RESULT: FAIL case file %0d is empty", unit);
        $fatal(1, "empty case file");
      end
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Back to back, throughput checked
    fork
      run_unit(0, 1'b0);
      run_unit(1, 1'b0);
    join

    // Gaps and token stalls
    stall_tokens = 1'b1;
    fork
      run_unit(0, 1'b1);
      run_unit(1, 1'b1);
    join
    stall_tokens = 1'b0;

    // Reset in mid-session, then the first session again at once
    reset_mid_session(0);
    run_session(0, seed % 8, 1'b0, dummy_count, dummy_stalls);
    check(dummy_stalls == 0, "session after reset taken at one byte per cycle");

    repeat (10) @(negedge clk);
    for (int unit = 0; unit < UNITS; unit++) begin
      check(expected_tokens[unit].size() == 0, $sformatf("unit %0d: every token arrived", unit));
      $display("unit %0d: %0d tokens compared", unit, tokens_seen[unit]);
    end
    if (errors == 0 && checks > 0) begin
      $display("RESULT: PASS %0d checks", checks);
    end else begin
      $display("RESULT: FAIL %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
