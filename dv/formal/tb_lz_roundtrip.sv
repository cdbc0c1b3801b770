// LZ round trip simulation

module tb_lz_roundtrip;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned BYTES = 12;
  localparam int unsigned BOUND = 40;
  localparam int unsigned RUNS = 3000;

  logic clk;
  logic rst_n;
  logic [8*BYTES-1:0] message;
  int unsigned finished;
  int unsigned longest;
  int unsigned longest_encode;

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  fz_lz_roundtrip_formal #(
      .WINDOW(8),
      .BYTES (BYTES),
      .BOUND (BOUND)
  ) u_harness (
      .clk    (clk),
      .rst_n  (rst_n),
      .message(message),
      .stream ('0)
  );

  // Messages from a few letters repeat often enough to give matches
  function automatic logic [8*BYTES-1:0] draw_message(input int unsigned kind);
    logic [8*BYTES-1:0] value;
    logic [7:0] letters[4];
    for (int i = 0; i < 4; i++) letters[i] = 8'($urandom);
    for (int i = 0; i < BYTES; i++) begin
      case (kind)
        0: value[8*i+:8] = 8'($urandom);
        1: value[8*i+:8] = letters[$urandom_range(1)];
        2: value[8*i+:8] = letters[$urandom_range(2)];
        default: value[8*i+:8] = letters[i%(kind-2)];
      endcase
    end
    return value;
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_lz_roundtrip: seed %0d, %0d messages of %0d bytes, window 8", seed, RUNS, BYTES);
    finished = 0;
    longest  = 0;
    longest_encode = 0;
    for (int run = 0; run < RUNS; run++) begin
      int unsigned cycles;
      rst_n   = 1'b0;
      message = draw_message($urandom_range(6));
      repeat (2) @(negedge clk);
      rst_n  = 1'b1;
      cycles = 0;
      while (!u_harness.done_q && cycles < BOUND + 2) begin
        @(negedge clk);
        cycles++;
        if (!u_harness.encoded_q && cycles > longest_encode) longest_encode = cycles;
      end
      if (u_harness.done_q && u_harness.decoded_q == message) finished++;

      // Let the bound checker see the finished run before the next reset
      repeat (2) @(negedge clk);
      if (cycles > longest) longest = cycles;
      if (run % 1000 == 999) begin
        $display("%0d messages done, longest %0d cycles, longest encode %0d cycles", run + 1,
                 longest, longest_encode + 1);
      end
    end
    if (finished == RUNS) begin
      $display("RESULT: PASS (%0d messages decoded, longest %0d cycles)", finished, longest);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d of %0d messages decoded)", finished, RUNS);
      $fatal(1, "tb_lz_roundtrip failed");
    end
  end

endmodule
