// Fuse reader and repair distributor test

module tb_fuse_reader
  import fz_pkg::*;
;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned CASE_WORDS = 8192;
  localparam logic [31:0] MAGIC = 32'hb0070001;
  localparam int unsigned RESPONSE_LATENCY = 760;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned PAIRS = NUM_TILES / 2;
  localparam int unsigned PACKET_OFFSETS = 3;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned watch_start;
  logic [31:0] case_words[CASE_WORDS];
  int unsigned checks;
  int unsigned errors;

  // Case contents
  logic [31:0] fuse_array[FUSE_WORDS];
  int unsigned budget;
  int unsigned reset_cycle;
  int unsigned expected_committed;
  int unsigned expected_good;
  int unsigned expected_bad;
  int unsigned expected_skipped;
  int unsigned expected_truncated;
  int unsigned expected_next_free;
  int unsigned expected_crc_words;
  logic [31:0] expected_flags[PAIRS];
  logic [31:0] expected_field[NUM_TILES][REPAIR_FIELD_WORDS];
  int unsigned header_address;
  logic [31:0] headers[$];

  // Reader and distributor ports
  logic reader_fuse_read_en;
  logic [FUSE_ADDR_W-1:0] reader_fuse_read_addr;
  logic [31:0] fuse_read_data;
  logic reader_busy;
  logic reader_dist_valid;
  logic dist_reader_ready;
  logic [TILE_INDEX_W-1:0] reader_dist_tile;
  logic [FLIT_W-1:0] reader_dist_data;
  logic reader_dist_end;
  logic reader_prog_valid;
  logic [FUSE_ADDR_W:0] reader_prog_next_free;
  logic reader_prog_blocked;
  fz_reg_req_t regs_reader_req;
  fz_reg_rsp_t reader_regs_rsp;
  logic reader_bad_session;
  logic reader_truncated;
  logic reader_merge_flagged;
  logic dist_inject_valid;
  logic inject_dist_ready;
  logic [FLIT_W-1:0] dist_inject_data;
  logic dist_inject_head;
  logic dist_inject_tail;
  logic sink_loaded_valid;
  logic dist_repair_done;

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - watch_start > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  fz_fuse_reader u_reader (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reader_fuse_read_en  (reader_fuse_read_en),
      .reader_fuse_read_addr(reader_fuse_read_addr),
      .fuse_read_data       (fuse_read_data),
      .reader_busy          (reader_busy),
      .reader_dist_valid    (reader_dist_valid),
      .dist_reader_ready    (dist_reader_ready),
      .reader_dist_tile     (reader_dist_tile),
      .reader_dist_data     (reader_dist_data),
      .reader_dist_end      (reader_dist_end),
      .reader_prog_valid    (reader_prog_valid),
      .reader_prog_next_free(reader_prog_next_free),
      .reader_prog_blocked  (reader_prog_blocked),
      .regs_reader_req      (regs_reader_req),
      .reader_regs_rsp      (reader_regs_rsp),
      .reader_bad_session   (reader_bad_session),
      .reader_truncated     (reader_truncated),
      .reader_merge_flagged (reader_merge_flagged)
  );

  fz_repair_dist u_dist (
      .clk              (clk),
      .rst_n            (rst_n),
      .reader_dist_valid(reader_dist_valid),
      .dist_reader_ready(dist_reader_ready),
      .reader_dist_tile (reader_dist_tile),
      .reader_dist_data (reader_dist_data),
      .reader_dist_end  (reader_dist_end),
      .dist_inject_valid(dist_inject_valid),
      .inject_dist_ready(inject_dist_ready),
      .dist_inject_data (dist_inject_data),
      .dist_inject_head (dist_inject_head),
      .dist_inject_tail (dist_inject_tail),
      .sink_loaded_valid(sink_loaded_valid),
      .dist_repair_done (dist_repair_done)
  );

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // Fuse array read port: data of a read in cycle t at cycle t + latency, noise otherwise
  logic [FUSE_BOOT_READ_LATENCY-1:0] read_pending_q;
  logic [FUSE_ADDR_W-1:0] read_addr_q[FUSE_BOOT_READ_LATENCY];
  int unsigned fuse_reads;

  always @(posedge clk) begin
    read_pending_q <= {read_pending_q[FUSE_BOOT_READ_LATENCY-2:0], reader_fuse_read_en && rst_n};
    read_addr_q[0] <= reader_fuse_read_addr;
    for (int i = 1; i < FUSE_BOOT_READ_LATENCY; i++) read_addr_q[i] <= read_addr_q[i-1];
    if (reader_fuse_read_en && rst_n) fuse_reads <= fuse_reads + 1;
    if (reader_fuse_read_en && !reader_busy) check(1'b0, "fuse read after the port was released");
  end

  assign fuse_read_data = read_pending_q[FUSE_BOOT_READ_LATENCY-1]
                        ? fuse_array[read_addr_q[FUSE_BOOT_READ_LATENCY-1]] : 32'hdead_beef ^ cycle;

  // Injected repair packets, collected per tile
  logic [31:0] seen_field[NUM_TILES][REPAIR_FIELD_WORDS];
  int unsigned seen_words[NUM_TILES];
  int unsigned seen_packets[NUM_TILES];
  int unsigned packet_tile;
  int unsigned packet_word;
  int unsigned first_flit_cycle;
  int unsigned flits;
  int unsigned backpressure;
  int unsigned response_due[$];
  int unsigned boot_start;

  always @(posedge clk) begin
    if (rst_n && dist_inject_valid && inject_dist_ready) begin
      fz_header_t header;
      fz_ucast_addr_t target;
      if (flits == 0) first_flit_cycle = cycle;
      flits++;
      if (!u_reader.walk_checked) check(1'b0, "repair flit injected before every CRC was checked");
      if (dist_inject_head) begin
        header = fz_header_t'(dist_inject_data);
        target = fz_ucast_addr_t'(header.addressing);
        packet_tile = int'(tile_index(target.tx, target.ty));
        packet_word = int'(target.field);
      end else begin
        if (packet_word < REPAIR_FIELD_WORDS) begin
          seen_field[packet_tile][packet_word] = dist_inject_data;
        end
        packet_word++;
        seen_words[packet_tile]++;
      end
      if (dist_inject_tail) begin
        seen_packets[packet_tile]++;
        if (seen_packets[packet_tile] == PACKET_OFFSETS) begin
          response_due.push_back(cycle + RESPONSE_LATENCY);
        end
      end
    end
  end

  // Repair-loaded responses, one a cycle, a fixed time after a tile's last packet
  always @(negedge clk) begin
    inject_dist_ready <= ($urandom_range(99) >= backpressure);
    sink_loaded_valid <= 1'b0;
    if (response_due.size() > 0 && rst_n) begin
      if (response_due[0] <= cycle) begin
        sink_loaded_valid <= 1'b1;
        void'(response_due.pop_front());
      end
    end
  end

  // Register access, valid held until the one-cycle ready
  task automatic register_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                                 output logic [31:0] rdata, output logic error);
    int unsigned waited;
    @(negedge clk);
    regs_reader_req.valid = 1'b1;
    regs_reader_req.write = write;
    regs_reader_req.addr = addr;
    regs_reader_req.wdata = 32'h5a5a_0f0f;
    waited = 0;
    forever begin
      #1;
      if (reader_regs_rsp.ready) break;
      @(negedge clk);
      waited++;
      if (waited > 64) begin
        check(1'b0, $sformatf("register %04h not answered", addr));
        break;
      end
    end
    rdata = reader_regs_rsp.rdata;
    error = reader_regs_rsp.error;
    @(negedge clk);
    regs_reader_req = '0;
    #1;
    check(!reader_regs_rsp.ready, $sformatf("register %04h answered twice", addr));
  endtask

  task automatic read_register(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                               input string name);
    logic [31:0] rdata;
    logic error;
    register_access(1'b0, addr, rdata, error);
    check(!error && rdata == expected, $sformatf(
          "%s (%04h) reads %h error %b, expected %h", name, addr, rdata, error, expected));
  endtask

  task automatic refused_access(input logic write, input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] rdata;
    logic error;
    register_access(write, addr, rdata, error);
    check(error, $sformatf("%s of %04h not refused", write ? "write" : "read", addr));
  endtask

  task automatic clear_collection();
    for (int t = 0; t < NUM_TILES; t++) begin
      seen_words[t]   = 0;
      seen_packets[t] = 0;
      for (int w = 0; w < REPAIR_FIELD_WORDS; w++) seen_field[t][w] = 'x;
    end
    response_due.delete();
    flits = 0;
  endtask

  // Load the case file
  task automatic load_case(input string case_file);
    int unsigned index;
    int unsigned image_words;
    for (int i = 0; i < CASE_WORDS; i++) case_words[i] = 'x;
    $readmemh(case_file, case_words);
    if (case_words[0] !== MAGIC || case_words[1] != NUM_TILES || case_words[2] != FUSE_WORDS) begin
      $display("RESULT: FAIL case file %s is missing or for another build", case_file);
      $fatal(1, "case file");
    end
    budget = case_words[3];
    reset_cycle = case_words[4];
    image_words = case_words[5];
    index = 6;
    for (int i = 0; i < FUSE_WORDS; i++) begin
      fuse_array[i] = (i < int'(image_words)) ? case_words[index+i] : '0;
    end
    index += image_words;
    expected_committed = case_words[index];
    expected_good = case_words[index+1];
    expected_bad = case_words[index+2];
    expected_skipped = case_words[index+3];
    expected_truncated = case_words[index+4];
    expected_next_free = case_words[index+5];
    expected_crc_words = case_words[index+6];
    index += 7;
    for (int p = 0; p < PAIRS; p++) expected_flags[p] = case_words[index+p];
    index += PAIRS;
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int w = 0; w < REPAIR_FIELD_WORDS; w++) begin
        expected_field[t][w] = case_words[index+t*REPAIR_FIELD_WORDS+w];
      end
    end
    index += NUM_TILES * REPAIR_FIELD_WORDS;

    // Optional headers to boot with in turn, all to the same result
    headers.delete();
    if (case_words[index] !== 'x) begin
      header_address = case_words[index];
      for (int h = 0; h < int'(case_words[index+1]); h++) headers.push_back(case_words[index+2+h]);
      if (headers.size() == 0 || $isunknown(case_words[index+1+headers.size()])) begin
        $display("RESULT: FAIL case file %s has a short header list", case_file);
        $fatal(1, "case file");
      end
    end
    $display("case %s: %0d image words, %0d committed sessions", case_file, image_words,
             expected_committed);
  endtask

  function automatic bit any_flags();
    for (int p = 0; p < PAIRS; p++) begin
      if (expected_flags[p] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Compare every tile's loaded field and the walk results
  task automatic check_boot(input string label);
    int unsigned wrong_tiles;
    logic [31:0] status;
    logic [31:0] pass_one;
    wrong_tiles = 0;
    for (int t = 0; t < NUM_TILES; t++) begin
      bit same;
      same = (seen_words[t] == REPAIR_FIELD_WORDS) && (seen_packets[t] == PACKET_OFFSETS);
      for (int w = 0; w < REPAIR_FIELD_WORDS; w++) begin
        if (seen_field[t][w] !== expected_field[t][w]) same = 0;
      end
      if (!same) begin
        wrong_tiles++;
        if (wrong_tiles <= 4) begin
          $display("tile %0d: %0d words, word 0 %h expected %h, word 19 %h expected %h", t,
                   seen_words[t], seen_field[t][0], expected_field[t][0], seen_field[t][19],
                   expected_field[t][19]);
        end
      end
    end
    check(wrong_tiles == 0, $sformatf(
          "%s: %0d tiles loaded with a field that differs from the model", label, wrong_tiles));

    // Walk results at the ports and in the registers
    check(reader_prog_valid && !reader_busy, $sformatf("%s: walk result not offered", label));
    check(reader_prog_next_free == (FUSE_ADDR_W + 1)'(expected_next_free), $sformatf(
          "%s: next free word %0d, expected %0d", label, reader_prog_next_free, expected_next_free
          ));
    check(reader_prog_blocked == expected_truncated[0], $sformatf(
          "%s: blocked %b", label, reader_prog_blocked));
    check(reader_truncated == expected_truncated[0], $sformatf("%s: truncated flag", label));
    check(reader_bad_session == (expected_bad != 0), $sformatf("%s: bad session flag", label));
    check(reader_merge_flagged == any_flags(), $sformatf("%s: merge flag", label));

    status = 32'h7;
    status[3] = (expected_bad != 0);
    status[4] = expected_truncated[0];
    status[5] = any_flags();
    read_register(REG_BOOT_STATUS, status, "BOOT_STATUS");
    read_register(REG_BOOT_SESSIONS, {
                  8'(expected_skipped), 8'(expected_bad), 8'(expected_good), 8'(expected_committed)
                  }, "BOOT_SESSIONS");
    read_register(REG_BOOT_NEXT_FREE, (32'(expected_truncated) << 31) | expected_next_free,
                  "BOOT_NEXT_FREE");
    begin
      logic [31:0] rdata;
      logic error;
      register_access(1'b0, REG_BOOT_READ_WORDS, rdata, error);
      check(!error && rdata[15:0] == 16'(expected_crc_words), $sformatf(
            "%s: %0d words read for the CRC check, expected %0d",
            label,
            rdata[15:0],
            expected_crc_words
            ));
      pass_one = expected_crc_words + expected_skipped + ((expected_next_free < FUSE_WORDS) ? 1 : 0);
      check(rdata[31:16] >= 16'(pass_one) && rdata[31:16] <= 16'(2 * pass_one + 2 * expected_good),
            $sformatf(
            "%s: %0d fuse reads in all, outside %0d to %0d",
            label,
            rdata[31:16],
            pass_one,
            2 * pass_one + 2 * expected_good
            ));
      $display("%s: %0d words read for the CRC check, %0d fuse reads in all", label, rdata[15:0],
               rdata[31:16]);
    end
    for (int p = 0; p < PAIRS; p++) begin
      read_register(REG_MERGE_FLAGS + APB_ADDR_W'(4 * p), expected_flags[p], $sformatf(
                    "MERGE_FLAGS %0d", p));
    end
  endtask

  // Boot from reset release to repair-done
  task automatic boot(input string label, output int unsigned cycles);
    boot_start = cycle;
    watch_start = cycle;
    while (!dist_repair_done) begin
      @(negedge clk);
      if (cycle - boot_start > WATCHDOG_CYCLES / 2) break;
    end
    cycles = cycle - boot_start;
    check(dist_repair_done, $sformatf("%s: repair-done not reached", label));
    $display("%s: repair-done %0d cycles after reset release, first flit at %0d, %0d flits", label,
             cycles, first_flit_cycle - boot_start, flits);
  endtask

  initial begin
    int unsigned seed;
    int unsigned cycles;
    string case_file;
    logic [31:0] rdata;
    logic error;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_file)) begin
      $display("RESULT: FAIL no +case given");
      $fatal(1, "case file");
    end
    process::self().srandom(seed);
    $display("tb_fuse_reader: seed %0d, %0d tiles", seed, NUM_TILES);
    cycle = 0;
    checks = 0;
    errors = 0;
    fuse_reads = 0;
    regs_reader_req = '0;
    load_case(case_file);
    clear_collection();
    if (headers.size() != 0) begin
      fuse_array[header_address] = headers[0];
      $display("%0d headers at word %0d, one a boot", headers.size(), header_address);
    end

    // Full rate when the boot time is measured, stalls otherwise
    backpressure = (budget != 0) ? 0 : 20;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Core reset in mid-boot, then a register read in the first cycle after it
    if (reset_cycle != 0) begin
      repeat (reset_cycle) @(negedge clk);
      check(!dist_repair_done, "repair-done before the mid-boot reset");
      $display("core reset after %0d cycles, %0d flits injected", reset_cycle, flits);
      rst_n = 1'b0;
      #1;
      check(!reader_fuse_read_en && !dist_inject_valid && !reader_regs_rsp.ready,
            "reader or distributor active in reset");
      repeat (3) @(negedge clk);
      clear_collection();
      rst_n = 1'b1;
      register_access(1'b0, REG_BOOT_SESSIONS, rdata, error);
      check(!error, "register read in the first cycle after reset refused");
      boot_start = cycle;
    end

    boot("boot", cycles);
    if (budget != 0) begin
      check(cycles <= budget, $sformatf("boot took %0d cycles, limit %0d", cycles, budget));
      $display("boot budget: %0d of %0d cycles (%0d%%)", cycles, budget, 100 * cycles / budget);
    end
    repeat (20) @(negedge clk);
    check_boot("boot");

    // Further headers, each after a core reset
    for (int h = 1; h < headers.size(); h++) begin
      @(negedge clk);
      rst_n = 1'b0;
      fuse_array[header_address] = headers[h];
      repeat (3) @(negedge clk);
      clear_collection();
      rst_n = 1'b1;
      boot($sformatf("boot with header %h", headers[h]), cycles);
      repeat (20) @(negedge clk);
      check_boot($sformatf("boot with header %h", headers[h]));
    end

    // Unmapped addresses and writes are refused
    refused_access(1'b0, REG_BOOT_STATUS + 16'h0010);
    refused_access(1'b0, REG_MERGE_FLAGS + APB_ADDR_W'(4 * PAIRS));
    refused_access(1'b0, REG_MERGE_FLAGS + 16'h0001);
    refused_access(1'b1, REG_BOOT_STATUS);
    refused_access(1'b1, REG_MERGE_FLAGS);

    if (errors == 0 && checks > NUM_TILES / 2) begin
      $display("RESULT: PASS (%0d checks)", checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", errors, checks);
      $fatal(1, "tb_fuse_reader failed");
    end
  end

endmodule
