// Compressor and fuse programmer testbench

// Testbench code mixes int and packed fields on purpose, so widths are not linted here.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_fuse_prog;
  import fz_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3000000;
  localparam int unsigned CASE_WORDS = 16384;
  localparam int unsigned MASK_WORDS = FUSE_MASK_WORDS;
  localparam int unsigned MAX_SESSION = 256;
  localparam int unsigned MAX_SESSIONS = 8;
  localparam int unsigned CUT_FIELDS = 6;

  // Status fields as the register table gives them
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_DONE = 1;
  localparam int unsigned STATUS_COMMITTED = 2;
  localparam int unsigned STATUS_ABORTED = 3;
  localparam int unsigned STATUS_REFUSED = 4;
  localparam int unsigned STATUS_EMPTY = 5;
  localparam int unsigned STATUS_DRY_RUN = 6;
  localparam int unsigned STATUS_BLOCKED = 7;
  localparam int unsigned CAUSE_HIGH_BIT = 1;
  localparam int unsigned CAUSE_RETRIES = 2;
  localparam int unsigned CAUSE_FULL = 3;
  localparam int unsigned CAUSE_BLOCKED = 4;
  localparam int unsigned CAUSE_TIMEOUT = 6;
  localparam int unsigned READ_TIMEOUT = 4096;

  logic                       clk;
  logic                       rst_n;
  fz_ctrl_cfg_t               cfg;
  fz_reg_req_t                req;
  fz_reg_rsp_t                rsp;
  logic                       walk_valid;
  logic [FUSE_ADDR_W:0]       walk_next_free;
  logic                       walk_blocked;
  logic                       comp_start;
  logic                       comp_busy;
  logic                       word_valid;
  logic                       word_ready;
  logic [31:0]                word;
  logic                       end_valid;
  logic                       end_ready;
  logic [NUM_TILES-1:0]       mask;
  logic [15:0]                token_bits;
  logic [31:0]                bytes;
  logic [31:0]                cycles;
  logic                       inject_valid;
  logic                       inject_ready;
  logic [FLIT_W-1:0]          inject_data;
  logic                       inject_head;
  logic                       inject_tail;
  fz_flit_t                   sink_flit;
  logic                       read_en;
  logic [FUSE_ADDR_W-1:0]     read_addr;
  logic [31:0]                read_data;
  logic                       prog_pulse;
  logic [FUSE_BIT_ADDR_W-1:0] prog_addr;
  logic                       busy;
  logic                       timeout_event;
  logic                       comp_timeout;

  fz_compressor u_compressor (
      .clk                 (clk),
      .rst_n               (rst_n),
      .prog_comp_start     (comp_start),
      .comp_prog_busy      (comp_busy),
      .comp_inject_valid   (inject_valid),
      .inject_comp_ready   (inject_ready),
      .comp_inject_data    (inject_data),
      .comp_inject_head    (inject_head),
      .comp_inject_tail    (inject_tail),
      .sink_comp_flit      (sink_flit),
      .comp_prog_word_valid(word_valid),
      .prog_comp_word_ready(word_ready),
      .comp_prog_word      (word),
      .comp_prog_end_valid (end_valid),
      .prog_comp_end_ready (end_ready),
      .comp_prog_mask      (mask),
      .comp_prog_token_bits(token_bits),
      .comp_prog_bytes     (bytes),
      .comp_prog_cycles    (cycles),
      .comp_prog_timeout   (comp_timeout)
  );

  fz_fuse_prog u_prog (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_ctrl_cfg        (cfg),
      .regs_prog_req        (req),
      .prog_regs_rsp        (rsp),
      .reader_prog_valid    (walk_valid),
      .reader_prog_next_free(walk_next_free),
      .reader_prog_blocked  (walk_blocked),
      .prog_comp_start      (comp_start),
      .comp_prog_busy       (comp_busy),
      .comp_prog_word_valid (word_valid),
      .prog_comp_word_ready (word_ready),
      .comp_prog_word       (word),
      .comp_prog_end_valid  (end_valid),
      .prog_comp_end_ready  (end_ready),
      .comp_prog_mask       (mask),
      .comp_prog_token_bits (token_bits),
      .comp_prog_bytes      (bytes),
      .comp_prog_cycles     (cycles),
      .comp_prog_timeout    (comp_timeout),
      .prog_regs_timeout    (timeout_event),
      .prog_fuse_read_en    (read_en),
      .prog_fuse_read_addr  (read_addr),
      .fuse_read_data       (read_data),
      .fuse_prog_pulse      (prog_pulse),
      .fuse_prog_addr       (prog_addr),
      .prog_busy            (busy)
  );

  fz_fuse_model u_fuse (
      .clk            (clk),
      .fuse_read_en   (read_en),
      .fuse_read_addr (read_addr),
      .fuse_read_data (read_data),
      .fuse_prog_pulse(prog_pulse),
      .fuse_prog_addr (prog_addr)
  );

  typedef struct {
    int unsigned tile;
    int unsigned addr;
    int unsigned count;
    int unsigned tag;
    int unsigned due;
    bit          stale;
  } read_t;

  logic [31:0] case_words[CASE_WORDS];
  logic [31:0] fields[NUM_TILES][REPAIR_FIELD_WORDS];
  logic [31:0] expected[$];
  read_t       reads[$];
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned seed;
  int unsigned session_offset[MAX_SESSIONS];
  int unsigned session_count;
  int unsigned cut_offset;
  int unsigned cut_count;
  int unsigned reads_seen;
  int unsigned walk_skipped;

  // Compressor passes, told apart by the pass count in the read tag
  int unsigned pass_count;
  bit          pass_seen;
  logic [2:0]  pass_tag;
  int unsigned pass_cycle[$];
  int unsigned pass_pulses[$];
  int unsigned pulse_cycles;
  int unsigned start_cycle;
  int unsigned start_pulses;
  int unsigned start_pass;
  int unsigned idle_cycle;
  logic        busy_q;

  // Withheld answers: reads of one tile from a given pass on are kept back, and can be sent late
  int          withheld_tile = -1;
  int unsigned withheld_pass;
  int          release_tile = -1;
  int unsigned release_pass;
  read_t       held[$];
  bit          withheld_seen;
  int unsigned withheld_cycle;
  int unsigned last_data_cycle;
  int unsigned stale_sent;
  int unsigned timeout_count;
  int unsigned timeout_cycle;
  int unsigned timeout_start;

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

  // A core reset ends the pulse in flight short, which the fuse model must accept
  always @(negedge rst_n) u_fuse.cut_pulse();

  // The pass count restarts at a core reset, so the next request begins a pass
  always @(negedge rst_n) pass_seen = 1'b0;

  always @(posedge clk) begin
    if (prog_pulse) pulse_cycles++;
    if (busy_q && !busy) idle_cycle = cycle;
    busy_q <= busy;
  end

  // Tile signatures: take each read request and answer it later, tiles in any order
  always @(negedge clk) begin
    inject_ready = rst_n && ($urandom_range(3) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && inject_valid && inject_ready) begin
      fz_header_t     header;
      fz_ucast_addr_t address;
      fz_reg_field_t  field;
      read_t          read;
      header = fz_header_t'(inject_data);
      address = fz_ucast_addr_t'(header.addressing);
      field = fz_reg_field_t'(address.field);
      check(inject_head && inject_tail, "read request is a single flit");
      check(header.pkt_class == CLASS_UC_READ, "read request class");
      check(header.length == 3'd0, "read request has no payload");
      check((header.stream & TAG_INTERNAL) != '0, "read request carries the internal tag");
      check((field.addr >= NODE_REG_SIGNATURE_BASE) &&
            (32'(field.addr) + 32'(field.count) < 32'(NODE_REG_SIGNATURE_BASE) + REPAIR_FIELD_WORDS),
            "read request inside the repair field");
      read.tile = tile_index(address.tx, address.ty);
      read.addr = field.addr;
      read.count = field.count + 1;
      read.tag = header.stream;
      read.due = cycle + $urandom_range(2, 60);
      read.stale = 1'b0;
      reads_seen++;
      if (!pass_seen || (header.stream[4:2] != pass_tag)) begin
        pass_count++;
        pass_cycle.push_back(cycle);
        pass_pulses.push_back(pulse_cycles);
        pass_seen = 1'b1;
        pass_tag  = header.stream[4:2];
      end
      if ((read.tile == withheld_tile) && (pass_count >= withheld_pass)) begin
        if (!withheld_seen) withheld_cycle = cycle;
        withheld_seen = 1'b1;
        read.stale = 1'b1;
        held.push_back(read);
      end else if ((read.tile == release_tile) && (pass_count >= release_pass) && (held.size() != 0)) begin
        // Send the old answers first, the new one after them
        foreach (held[i]) begin
          held[i].due = cycle;
          reads.push_back(held[i]);
        end
        held.delete();
        read.due = cycle + $urandom_range(80, 120);
        reads.push_back(read);
      end else begin
        reads.push_back(read);
      end
    end
  end

  initial begin
    sink_flit = '0;
    forever begin
      @(negedge clk);
      sink_flit = '0;
      if (!rst_n) begin
        reads.delete();
      end else if (reads.size() != 0) begin
        int pick;
        pick = $urandom_range(reads.size() - 1);
        if (reads[pick].due <= cycle) begin
          read_t          read;
          fz_header_t     header;
          fz_ucast_addr_t source;
          read = reads[pick];
          reads.delete(pick);
          source.tx = COORD_W'(read.tile % TILE_GRID_DIM);
          source.ty = COORD_W'(read.tile / TILE_GRID_DIM);
          source.field = {RESP_READ_DATA, 8'(read.addr)};
          header.pkt_class = CLASS_RESPONSE;
          header.length = 3'(read.count);
          header.addressing = source;
          header.stream = STREAM_W'(read.tag);
          for (int flit = 0; flit <= read.count; flit++) begin
            sink_flit.valid = 1'b1;
            sink_flit.vc = VC_RESP;
            sink_flit.head = (flit == 0);
            sink_flit.tail = (flit == read.count);
            sink_flit.data = (flit == 0) ? header :
                             fields[read.tile][read.addr-NODE_REG_SIGNATURE_BASE+flit-1];
            if (read.stale && (flit != 0)) sink_flit.data = ~sink_flit.data;
            if (flit != 0) last_data_cycle = cycle;
            @(negedge clk);
            if (!rst_n) break;
          end
          sink_flit = '0;
          if (read.stale) stale_sent++;
        end
      end
    end
  end

  // Read timeouts as the programmer counts them
  always @(posedge clk) begin
    if (rst_n && timeout_event) begin
      timeout_count++;
      timeout_cycle = cycle;
      timeout_start = (withheld_cycle > last_data_cycle) ? withheld_cycle : last_data_cycle;
    end
  end

  // Register access through the window port
  task automatic reg_access(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk);
    req.valid = 1'b1;
    req.write = write;
    req.addr = addr;
    req.wdata = wdata;
    do @(posedge clk); while (!rsp.ready);
    rdata = rsp.rdata;
    error = rsp.error;
    @(negedge clk);
    req = '0;
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, addr, '0, rdata, error);
    check(!error, $sformatf("read of %h answered without error", addr));
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit          error;
    reg_access(1'b1, addr, wdata, rdata, error);
    check(!error, $sformatf("write of %h answered without error", addr));
  endtask

  // Boot walk from the session rules, standing in for the fuse reader
  task automatic walk();
    int unsigned address;
    logic [31:0] header;
    walk_blocked = 1'b0;
    walk_skipped = 0;
    address = 0;
    while (address < FUSE_WORDS) begin
      header = u_fuse.peek(address);
      if (header == '0) break;
      if ((header[31:24] != FUSE_MARKER) || (header[11:1] == '0) || (header[22:12] != header[11:1]) ||
          (header[11:1] < MASK_WORDS + 2) || (address + header[11:1] > FUSE_WORDS)) begin
        walk_blocked = 1'b1;
        break;
      end
      if (!header[0]) walk_skipped++;
      address += header[11:1];
    end
    walk_next_free = (FUSE_ADDR_W + 1)'(address);
    walk_valid = 1'b1;
  endtask

  // Core reset, then the walk
  task automatic core_reset();
    @(negedge clk);
    rst_n = 1'b0;
    walk_valid = 1'b0;
    req = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    walk();
  endtask

  // Fields of one case session
  task automatic load_session(input int index);
    int offset;
    int tiles;
    int words;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      for (int word = 0; word < REPAIR_FIELD_WORDS; word++) fields[tile][word] = '0;
    end
    offset = session_offset[index];
    tiles = case_words[offset];
    offset++;
    for (int tile = 0; tile < tiles; tile++) begin
      for (int word = 0; word < REPAIR_FIELD_WORDS; word++) begin
        fields[case_words[offset]][word] = case_words[offset+1+word];
      end
      offset += 1 + REPAIR_FIELD_WORDS;
    end
    words = case_words[offset];
    expected.delete();
    for (int word = 0; word < words; word++) expected.push_back(case_words[offset+1+word]);
  endtask

  // Start a session and wait until the programmer is idle
  task automatic run_session(input bit dry_run, output logic [31:0] status);
    logic [31:0] value;
    start_cycle  = cycle;
    start_pulses = pulse_cycles;
    start_pass   = pass_count;
    reg_write(REG_PROG_CONTROL, {30'd0, dry_run, 1'b1});
    do begin
      repeat (20) @(negedge clk);
      reg_read(REG_PROG_STATUS, status);
    end while (status[STATUS_BUSY]);
    check(status[STATUS_DONE], "done after the session");
    reg_read(REG_PROG_CONTROL, value);
    check(value[1] == dry_run, "control reads back the dry-run choice");
  endtask

  // The array holds the expected session at start
  task automatic check_session_words(input int unsigned start, input string what);
    for (int word = 0; word < expected.size(); word++) begin
      check(u_fuse.peek(start + word) == expected[word],
            $sformatf("%s word %0d: %h expected %h", what, word, u_fuse.peek(start + word), expected[word]));
    end
  endtask

  task automatic check_counters(input int unsigned tiles, input string what);
    logic [31:0] value;
    reg_read(REG_PROG_SESSION_WORDS, value);
    check(value == expected.size(), $sformatf("%s session words %0d expected %0d", what, value, expected.size()));
    reg_read(REG_PROG_SESSION_TILES, value);
    check(value == tiles, $sformatf("%s session tiles %0d expected %0d", what, value, tiles));
    reg_read(REG_PROG_ENCODE_BYTES, value);
    check(value == tiles * REPAIR_FIELD_BYTES, $sformatf("%s encoded bytes %0d", what, value));
    reg_read(REG_PROG_TOKEN_BITS, value);
    check((value + 31) / 32 == expected.size() - MASK_WORDS - 2, $sformatf("%s token bits %0d", what, value));
    reg_read(REG_PROG_ENCODE_CYCLES, value);
    check(value >= tiles * REPAIR_FIELD_BYTES, $sformatf("%s encode cycles %0d", what, value));
  endtask

  // The last session ran a check pass that programmed nothing, then a programming pass
  task automatic check_two_passes(input string what);
    check(pass_count == start_pass + 2,
          $sformatf("%s ran %0d compressor passes, 2 expected", what, pass_count - start_pass));
    if (pass_count == start_pass + 2) begin
      check(pass_pulses[pass_count-1] == start_pulses,
            $sformatf("%s check pass pulsed the fuse for %0d cycles", what, pass_pulses[pass_count-1] - start_pulses));
    end
  endtask

  task automatic check_one_pass(input string what);
    check(pass_count == start_pass + 1,
          $sformatf("%s ran %0d compressor passes, 1 expected", what, pass_count - start_pass));
  endtask

  // The array is blank from the given word on
  task automatic check_blank(input int unsigned start, input string what);
    bit blank;
    blank = 1'b1;
    for (int word = start; word < FUSE_WORDS; word++) blank &= (u_fuse.peek(word) == '0);
    check(blank, what);
  endtask

  // Header of a session as the programmer leaves it, with the length and its copy
  function automatic logic [31:0] length_header(input int unsigned length, input bit commit);
    return {FUSE_MARKER, 1'b0, 11'(length), 11'(length), commit};
  endfunction

  function automatic int unsigned session_tiles(input int index);
    return case_words[session_offset[index]];
  endfunction

  // Cases
  task automatic case_two_sessions();
    logic [31:0] status;
    logic [31:0] value;
    int unsigned first_length;
    $display("case: first session on a blank array");
    load_session(0);
    run_session(1'b0, status);
    check(status[STATUS_COMMITTED] && !status[STATUS_ABORTED], "first session committed");
    check_two_passes("first session");
    check_session_words(0, "first session");
    check_counters(session_tiles(0), "first session");
    first_length = expected.size();
    reg_read(REG_PROG_NEXT_FREE, value);
    check(value == first_length, "next free word after the first session");

    $display("case: second session after a core reset");
    core_reset();
    check(walk_next_free == first_length, "walk finds the end of the first session");
    load_session(1);
    run_session(1'b0, status);
    check(status[STATUS_COMMITTED], "second session committed");
    check_two_passes("second session");
    check_session_words(first_length, "second session");
    check_counters(session_tiles(1), "second session");
    reg_read(REG_PROG_NEXT_FREE, value);
    check(value == first_length + expected.size(), "next free word after the second session");
  endtask

  task automatic case_empty_and_dry();
    logic [31:0] status;
    logic [31:0] free_before;
    logic [31:0] free_after;
    $display("case: empty session and dry run");
    reg_read(REG_PROG_NEXT_FREE, free_before);
    load_session(2);
    run_session(1'b0, status);
    check(status[STATUS_EMPTY] && !status[STATUS_COMMITTED], "empty session reported");
    check_one_pass("empty session");
    check(u_fuse.peek(free_before) == '0, "empty session writes nothing");
    load_session(0);
    run_session(1'b1, status);
    check(!status[STATUS_COMMITTED] && !status[STATUS_ABORTED], "dry run neither commits nor aborts");
    check_one_pass("dry run");
    check(u_fuse.peek(free_before) == '0, "dry run writes nothing");
    check_counters(session_tiles(0), "dry run");
    reg_read(REG_PROG_NEXT_FREE, free_after);
    check(free_after == free_before, "dry run leaves the next free word");
  endtask

  task automatic case_weak_bits();
    logic [31:0] status;
    logic [31:0] start;
    logic [31:0] retries;
    $display("case: weak bits fixed by retries");
    reg_read(REG_PROG_NEXT_FREE, start);
    load_session(3);
    u_fuse.seed_weak_bits(seed, 24, start, start + expected.size() - 1);
    run_session(1'b0, status);
    check(status[STATUS_COMMITTED], "session with weak bits committed");
    check_session_words(start, "weak-bit session");
    reg_read(REG_PROG_RETRIES, retries);
    check(retries != 0, $sformatf("weak bits needed retries (%0d)", retries));
    $display("weak-bit session: %0d repeated pulses", retries);
  endtask

  // A stuck bit exhausts the retries; the next session must still be reachable
  task automatic case_stuck_then_good();
    logic [31:0] status;
    logic [31:0] start;
    logic [31:0] header;
    logic [31:0] length;
    int unsigned bit_index;
    $display("case: stuck bit aborts after the start marker, then a good session");
    reg_read(REG_PROG_NEXT_FREE, start);
    load_session(3);
    bit_index = 0;
    while (!expected[MASK_WORDS+1][bit_index]) bit_index++;
    u_fuse.add_stuck_zero((start + MASK_WORDS + 1) * 32 + bit_index);
    run_session(1'b0, status);
    check(status[STATUS_ABORTED] && !status[STATUS_COMMITTED], "stuck bit aborts the session");
    check(status[11:8] == CAUSE_RETRIES, $sformatf("abort cause %0d is exhausted retries", status[11:8]));
    header = u_fuse.peek(start);
    reg_read(REG_PROG_SESSION_WORDS, length);
    check(header == length_header(length, 1'b0), $sformatf("aborted header %h has its length", header));
    check(length == MASK_WORDS + 2, $sformatf("aborted length %0d covers the failed word", length));
    load_session(0);
    run_session(1'b0, status);
    check(status[STATUS_COMMITTED], "session after the aborted one committed");
    check_session_words(start + length, "session after the aborted one");
    core_reset();
    check(!walk_blocked && (walk_skipped == 1), "walk skips the aborted session and goes on");
    check(walk_next_free == start + length + expected.size(), "walk reaches past the good session");
  endtask

  task automatic case_high_bit();
    logic [31:0] status;
    logic [31:0] start;
    int unsigned bit_index;
    $display("case: a bit already at one aborts");
    reg_read(REG_PROG_NEXT_FREE, start);
    load_session(3);
    bit_index = 0;
    while (expected[MASK_WORDS+1][bit_index]) bit_index++;
    u_fuse.add_one((start + MASK_WORDS + 1) * 32 + bit_index);
    run_session(1'b0, status);
    check(status[STATUS_ABORTED] && (status[11:8] == CAUSE_HIGH_BIT), "bit at one aborts with its cause");
    check(u_fuse.peek(start)[0] == 1'b0, "aborted session is not committed");
  endtask

  task automatic case_full();
    logic [31:0] status;
    logic [31:0] value;
    int unsigned start;
    $display("case: array full");
    core_reset();
    start = FUSE_WORDS - MASK_WORDS - 4;
    walk_next_free = (FUSE_ADDR_W + 1)'(start);
    load_session(0);
    run_session(1'b0, status);
    check(status[STATUS_ABORTED] && (status[11:8] == CAUSE_FULL), "session past the array end aborts");
    check(u_fuse.peek(start) == length_header(FUSE_WORDS - start, 1'b0),
          "aborted session's length reaches the array end");
    reg_read(REG_PROG_NEXT_FREE, value);
    check(value == FUSE_WORDS, "next free word is the array end");
    run_session(1'b0, status);
    check(status[STATUS_REFUSED] && (status[11:8] == CAUSE_FULL), "no room refuses the next session");
  endtask

  // Core reset in mid-programming leaves a marker without a length
  task automatic case_reset_mid_session();
    logic [31:0] status;
    logic [31:0] start;
    logic [31:0] value;
    bit          error;
    $display("case: core reset in mid-programming");
    core_reset();
    start = walk_next_free;
    load_session(0);
    reg_write(REG_PROG_CONTROL, 32'd1);
    while (u_fuse.peek(start + MASK_WORDS + 2) == '0) begin
      @(negedge clk);
    end
    @(negedge clk);
    rst_n = 1'b0;
    walk_valid = 1'b0;
    @(posedge clk);
    check(!inject_valid && !word_valid && !prog_pulse && !read_en, "no request, word or fuse access in reset");
    repeat (3) @(negedge clk);
    check((u_fuse.peek(start)[31:24] == FUSE_MARKER) && (u_fuse.peek(start)[11:0] == '0),
          "cut-off session has its marker and no length or commit");
    rst_n = 1'b1;

    // Register access in the first cycle after reset
    reg_access(1'b0, REG_PROG_STATUS, '0, value, error);
    check(!error && (value == '0), "status after reset is clear");
    walk();
    check(walk_blocked, "walk flags the cut-off session");
    run_session(1'b0, status);
    check(status[STATUS_REFUSED] && (status[11:8] == CAUSE_BLOCKED) && status[STATUS_BLOCKED],
          "programming after a cut-off session is refused");
    check(u_fuse.peek(start)[11:0] == '0, "refused session writes nothing");
  endtask

  // Core reset in the pulse of each length bit, with the cut bit left at 0 or blown
  task automatic case_length_cuts();
    logic [31:0] status;
    logic [31:0] prior[$];
    logic [31:0] session[$];
    int unsigned start;
    int unsigned cut_bit;
    int unsigned cut_value;
    int unsigned cuts_before;
    int unsigned delay;
    int unsigned width;
    int unsigned offset;
    $display("case: core reset in each length pulse, %0d cuts", cut_count);
    load_session(0);
    prior = expected;
    width = (cfg.fuse_pulse_width == '0) ? 1 : cfg.fuse_pulse_width;
    for (int cut = 0; cut < cut_count; cut++) begin
      offset = cut_offset + cut * CUT_FIELDS;
      cut_bit = case_words[offset];
      cut_value = case_words[offset+1];

      // Start from one committed session
      u_fuse.clear();
      foreach (prior[word]) u_fuse.poke(word, prior[word]);
      core_reset();
      start = walk_next_free;
      check(start == prior.size(), $sformatf("cut %0d: walk ends after the first session", cut));
      load_session(session_count - 1);
      session = expected;

      // Reset inside the pulse of the chosen bit
      reg_write(REG_PROG_CONTROL, 32'd1);
      do @(negedge clk); while (!(prog_pulse && (prog_addr == FUSE_BIT_ADDR_W'(start * 32 + cut_bit))));
      delay = (width > 1) ? $urandom_range(1, width - 1) : 0;
      repeat (delay) @(negedge clk);
      check(prog_pulse, $sformatf("cut %0d: pulse still high at the reset", cut));
      cuts_before = u_fuse.pulses_cut;
      rst_n = 1'b0;
      walk_valid = 1'b0;
      req = '0;
      repeat (3) @(negedge clk);
      if (width > 1) begin
        check(u_fuse.pulses_cut == cuts_before + 1, $sformatf("cut %0d: fuse model saw the pulse cut", cut));
      end
      if (cut_value != 0) u_fuse.add_one(start * 32 + cut_bit);
      check(u_fuse.peek(start) == case_words[offset+2], $sformatf(
            "cut %0d (bit %0d read as %0d): header %h expected %h", cut, cut_bit, cut_value, u_fuse.peek(start),
            case_words[offset+2]));
      for (int word = 1; word < session.size(); word++) begin
        check(u_fuse.peek(start + word) == session[word], $sformatf("cut %0d: session word %0d written", cut, word));
      end

      // Walk, then a session that must be refused or go after the skipped one
      rst_n = 1'b1;
      walk();
      check(walk_blocked == case_words[offset+3][0], $sformatf("cut %0d: walk blocked %0d expected %0d", cut,
                                                                walk_blocked, case_words[offset+3][0]));
      check(walk_skipped == case_words[offset+4], $sformatf("cut %0d: walk skipped %0d expected %0d", cut,
                                                             walk_skipped, case_words[offset+4]));
      check(walk_next_free == case_words[offset+5], $sformatf("cut %0d: walk ends at %0d expected %0d", cut,
                                                               walk_next_free, case_words[offset+5]));
      load_session(3);
      run_session(1'b0, status);
      if (case_words[offset+3][0]) begin
        check(status[STATUS_REFUSED] && (status[11:8] == CAUSE_BLOCKED) && status[STATUS_BLOCKED],
              $sformatf("cut %0d: append after a damaged length is refused", cut));
        check(u_fuse.peek(start + session.size()) == '0, $sformatf("cut %0d: refused session writes nothing", cut));
      end else begin
        check(status[STATUS_COMMITTED], $sformatf("cut %0d: append after the skipped session committed", cut));
        check_session_words(case_words[offset+5], $sformatf("cut %0d appended session", cut));
      end
    end
    u_fuse.clear();
    core_reset();
  endtask

  // Image size of the repair boot target, one session and then two
  task automatic case_image_size();
    logic [31:0] status;
    logic [31:0] words;
    logic [31:0] bytes_done;
    logic [31:0] cycles_done;
    int unsigned two_session_words;
    $display("case: image size, 3%% of the memories in one session, then 2%% and 1%% in two");
    u_fuse.clear();
    core_reset();
    load_session(4);
    run_session(1'b1, status);
    reg_read(REG_PROG_ENCODE_BYTES, bytes_done);
    reg_read(REG_PROG_ENCODE_CYCLES, cycles_done);
    $display("dry run: %0d bytes in %0d encoder cycles, %0.3f bytes per cycle", bytes_done, cycles_done,
             real'(bytes_done) / real'(cycles_done));
    check(cycles_done <= bytes_done + 8, "dry run encodes one byte per cycle");
    run_session(1'b0, status);
    check(status[STATUS_COMMITTED], "3% session committed");
    check_two_passes("3% session");
    if (pass_count == start_pass + 2) begin
      $display("3%% session: check pass %0d cycles, whole session %0d cycles", pass_cycle[pass_count-1] - start_cycle,
               idle_cycle - start_cycle);
    end
    check_session_words(0, "3% session");
    reg_read(REG_PROG_SESSION_WORDS, words);
    $display("image size, one session: %0d bits in %0d tiles", words * 32, session_tiles(4));
    check(words * 32 <= 16384, "one-session image within 16,384 bits");

    u_fuse.clear();
    core_reset();
    load_session(5);
    run_session(1'b0, status);
    check(status[STATUS_COMMITTED], "2% session committed");
    check_session_words(0, "2% session");
    two_session_words = expected.size();
    load_session(6);
    run_session(1'b0, status);
    check(status[STATUS_COMMITTED], "1% session committed");
    check_session_words(two_session_words, "1% session");
    two_session_words += expected.size();
    $display("image size, two sessions: %0d bits", two_session_words * 32);
    check(two_session_words * 32 <= 16384, "two-session image within 16,384 bits");
    u_fuse.clear();
    core_reset();
  endtask

  // Tiles with a nonzero repair field in the loaded session, in tile order
  function automatic void nonzero_tiles(output int unsigned tiles[$]);
    tiles.delete();
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      bit nonzero;
      nonzero = 1'b0;
      for (int word = 0; word < REPAIR_FIELD_WORDS; word++) nonzero |= (fields[tile][word] != '0);
      if (nonzero) tiles.push_back(tile);
    end
  endfunction

  // Token words of the expected session that the encoder must have sent, and
  // may have sent, before it stalls after the given number of bytes. A token is
  // sure once the bytes past its lazy lookahead have arrived.
  task automatic token_word_bounds(input int unsigned bytes_before, output int unsigned words_min,
                                   output int unsigned words_max);
    int unsigned bit_position;
    int unsigned byte_position;
    int unsigned total_bits;
    int unsigned sure_bits;
    int unsigned sent_bits;
    total_bits = 32 * (expected.size() - MASK_WORDS - 2);
    bit_position = 0;
    byte_position = 0;
    sure_bits = 0;
    sent_bits = 0;
    while (bit_position + LZ_LITERAL_BITS <= total_bits) begin
      int unsigned length;
      int unsigned size;
      int unsigned first;
      first = MASK_WORDS + 1 + bit_position / 32;
      if (!expected[first][bit_position%32]) begin
        length = 1;
        size = LZ_LITERAL_BITS;
      end else begin
        length = LZ_MATCH_MIN;
        for (int i = 0; i < 5; i++) begin
          int unsigned position;
          position = bit_position + 1 + i;
          length += expected[MASK_WORDS+1+position/32][position%32] << i;
        end
        size = LZ_MATCH_BITS;
      end
      if (byte_position + LZ_MATCH_MAX + 6 <= bytes_before) sure_bits = bit_position + size;
      if (byte_position + length <= bytes_before) sent_bits = bit_position + size;
      byte_position += length;
      bit_position += size;
      if (byte_position >= bytes_before) break;
    end
    words_min = sure_bits / 32;
    words_max = sent_bits / 32;
  endtask

  // Check the timeout took effect the cycle after the set number of silent cycles
  task automatic check_timeout_timing(input string what);
    $display("%s: timeout %0d cycles after the last answer or the withheld read", what,
             timeout_cycle - timeout_start);
    check(timeout_cycle == timeout_start + READ_TIMEOUT + 1,
          $sformatf("%s: timeout %0d cycles after the last answer", what, timeout_cycle - timeout_start));
    check(timeout_cycle >= withheld_cycle + READ_TIMEOUT + 1,
          $sformatf("%s: timeout %0d cycles after the withheld read", what, timeout_cycle - withheld_cycle));
  endtask

  // A first tile that never answers times out in the check pass: nothing is programmed
  task automatic case_timeout_first_tile();
    logic [31:0] status;
    logic [31:0] value;
    int unsigned tiles[$];
    int unsigned timeouts_before;
    $display("case: the first tile of the mask never answers");
    u_fuse.clear();
    core_reset();
    load_session(0);
    nonzero_tiles(tiles);
    check(tiles.size() >= 3, "session 0 has at least three tiles in its mask");
    withheld_tile = tiles[0];
    withheld_pass = pass_count + 1;
    withheld_seen = 1'b0;
    held.delete();
    timeouts_before = timeout_count;
    run_session(1'b0, status);
    check(status[STATUS_ABORTED] && !status[STATUS_COMMITTED] && !status[STATUS_EMPTY],
          "timed-out session is aborted");
    check(status[11:8] == CAUSE_TIMEOUT, $sformatf("abort cause %0d is the read timeout", status[11:8]));
    check(timeout_count == timeouts_before + 1, "one timeout counted");
    check_timeout_timing("first tile");
    check_one_pass("first tile");
    reg_read(REG_PROG_SESSION_WORDS, value);
    check(value == 0, $sformatf("session words %0d after a timeout in the check pass", value));
    reg_read(REG_PROG_SESSION_TILES, value);
    check(value == 0, "no tiles reported");
    reg_read(REG_PROG_NEXT_FREE, value);
    check(value == 0, "next free word unchanged");
    check(pulse_cycles == start_pulses, "no fuse pulse in the timed-out session");
    check_blank(0, "nothing of the timed-out session is programmed");
    withheld_tile = -1;
    held.delete();
  endtask

  // A middle tile that never answers also times out in the check pass, after
  // the tiles before it have been encoded
  task automatic case_timeout_middle_tile();
    logic [31:0] status;
    logic [31:0] value;
    int unsigned tiles[$];
    int unsigned start;
    int unsigned timeouts_before;
    $display("case: a tile in the middle of the mask never answers");
    reg_read(REG_PROG_NEXT_FREE, start);
    load_session(0);
    nonzero_tiles(tiles);
    withheld_tile = tiles[tiles.size()/2];
    withheld_pass = pass_count + 1;
    withheld_seen = 1'b0;
    held.delete();
    timeouts_before = timeout_count;
    run_session(1'b0, status);
    check(status[STATUS_ABORTED] && !status[STATUS_COMMITTED] && !status[STATUS_EMPTY],
          "timed-out session is aborted");
    check(status[11:8] == CAUSE_TIMEOUT, $sformatf("abort cause %0d is the read timeout", status[11:8]));
    check(timeout_count == timeouts_before + 1, "one timeout counted");
    check_timeout_timing("middle tile");
    check_one_pass("middle tile");
    reg_read(REG_PROG_ENCODE_BYTES, value);
    check(value == (tiles.size() / 2) * REPAIR_FIELD_BYTES,
          $sformatf("%0d bytes encoded before the middle tile, %0d expected", value,
                    (tiles.size() / 2) * REPAIR_FIELD_BYTES));
    reg_read(REG_PROG_SESSION_WORDS, value);
    check(value == 0, $sformatf("session words %0d after a timeout in the check pass", value));
    reg_read(REG_PROG_SESSION_TILES, value);
    check(value == 0, "no tiles reported");
    reg_read(REG_PROG_NEXT_FREE, value);
    check(value == start, "next free word unchanged");
    check(pulse_cycles == start_pulses, "no fuse pulse in the timed-out session");
    check_blank(start, "nothing of the timed-out session is programmed");
    withheld_tile = -1;
  endtask

  // A tile that answers the check pass and not the programming pass: the words
  // so far keep a length, no commit
  task automatic case_timeout_intermittent();
    logic [31:0] status;
    logic [31:0] length;
    logic [31:0] value;
    int unsigned tiles[$];
    int unsigned start;
    int unsigned middle;
    int unsigned words_min;
    int unsigned words_max;
    int unsigned token_words;
    int unsigned timeouts_before;
    $display("case: a tile in the middle of the mask stops answering after the check pass");
    reg_read(REG_PROG_NEXT_FREE, start);
    load_session(0);
    nonzero_tiles(tiles);
    middle = tiles.size() / 2;
    withheld_tile = tiles[middle];
    withheld_pass = pass_count + 2;
    withheld_seen = 1'b0;
    held.delete();
    timeouts_before = timeout_count;
    token_word_bounds(middle * REPAIR_FIELD_BYTES, words_min, words_max);
    run_session(1'b0, status);
    check(status[STATUS_ABORTED] && !status[STATUS_COMMITTED], "timed-out session is aborted");
    check(status[11:8] == CAUSE_TIMEOUT, $sformatf("abort cause %0d is the read timeout", status[11:8]));
    check(timeout_count == timeouts_before + 1, "one timeout counted");
    check_timeout_timing("intermittent tile");
    check_two_passes("intermittent tile");
    reg_read(REG_PROG_SESSION_WORDS, length);
    token_words = (length > MASK_WORDS + 1) ? length - MASK_WORDS - 1 : 0;
    check((length >= MASK_WORDS + 2) && (token_words >= words_min) && (token_words <= words_max + 1),
          $sformatf("length %0d holds %0d token words, expected %0d to %0d", length, token_words, words_min,
                    words_max));
    check(u_fuse.peek(start) == length_header(length, 1'b0), "header has the length and no commit");
    for (int word = 1; word <= MASK_WORDS; word++) begin
      check(u_fuse.peek(start + word) == '0, $sformatf("mask word %0d is not programmed", word));
    end
    for (int word = MASK_WORDS + 1; word < length; word++) begin
      bit blank_pad;
      blank_pad = (word - MASK_WORDS - 1 >= words_max) && (u_fuse.peek(start + word) == '0);
      check((u_fuse.peek(start + word) == expected[word]) || blank_pad,
            $sformatf("token word %0d: %h expected %h", word, u_fuse.peek(start + word), expected[word]));
    end
    check_blank(start + length, "nothing past the length of the timed-out session is programmed");
    reg_read(REG_PROG_NEXT_FREE, value);
    check(value == start + length, "next free word follows the timed-out session");
    reg_read(REG_PROG_SESSION_TILES, value);
    check(value == 0, "no tiles reported");
    $display("timed-out session: %0d words, %0d token words, %0d to %0d expected", length, token_words, words_min,
             words_max);
    withheld_tile = -1;
  endtask

  // Late answers of the timed-out session reach the next one, which must drop
  // them, in its check pass or in its programming pass
  task automatic case_timeout_late_answer(input int unsigned pass, input string what);
    logic [31:0] status;
    int unsigned start;
    int unsigned timeouts_before;
    $display("case: the withheld answers arrive in the %s of the next session", what);
    check(held.size() == 3, $sformatf("three withheld reads kept (%0d)", held.size()));
    release_tile = held[0].tile;
    release_pass = pass_count + pass;
    stale_sent = 0;
    timeouts_before = timeout_count;
    reg_read(REG_PROG_NEXT_FREE, start);
    load_session(1);
    run_session(1'b0, status);
    check(stale_sent == 3, $sformatf("the three late answers were sent (%0d)", stale_sent));
    check(status[STATUS_COMMITTED] && !status[STATUS_ABORTED], "session after late answers committed");
    check_two_passes("session after late answers");
    check_session_words(start, "session after late answers");
    check_counters(session_tiles(1), "session after late answers");
    check(timeout_count == timeouts_before, "no timeout in the session after late answers");
    release_tile = -1;
  endtask

  // The walk skips the timed-out session and ends behind the committed ones
  task automatic case_timeout_walk(input int unsigned skipped);
    logic [31:0] value;
    $display("case: walk after the timed-out sessions");
    reg_read(REG_PROG_NEXT_FREE, value);
    core_reset();
    check(!walk_blocked && (walk_skipped == skipped) && (walk_next_free == value),
          $sformatf("walk skips %0d sessions and ends at %0d (%0d expected)", walk_skipped, walk_next_free, value));
  endtask

  // A dry run with a withheld answer ends the same way and writes nothing
  task automatic case_timeout_dry_run();
    logic [31:0] status;
    logic [31:0] value;
    int unsigned tiles[$];
    int unsigned start;
    int unsigned timeouts_before;
    $display("case: dry run with a tile that never answers");
    reg_read(REG_PROG_NEXT_FREE, start);
    load_session(0);
    nonzero_tiles(tiles);
    withheld_tile = tiles[tiles.size()-1];
    withheld_pass = pass_count + 1;
    withheld_seen = 1'b0;
    held.delete();
    timeouts_before = timeout_count;
    run_session(1'b1, status);
    check(status[STATUS_ABORTED] && status[STATUS_DRY_RUN] && !status[STATUS_COMMITTED],
          "timed-out dry run is aborted");
    check(status[11:8] == CAUSE_TIMEOUT, $sformatf("abort cause %0d is the read timeout", status[11:8]));
    check(timeout_count == timeouts_before + 1, "one timeout counted");
    check_timeout_timing("dry run");
    check_one_pass("dry run");
    reg_read(REG_PROG_SESSION_WORDS, value);
    check(value == 0, "dry run reports no session words");
    reg_read(REG_PROG_NEXT_FREE, value);
    check(value == start, "dry run leaves the next free word");
    check_blank(start, "dry run writes nothing");
    withheld_tile = -1;
    held.delete();
    u_fuse.clear();
    core_reset();
  endtask

  task automatic case_register_errors();
    logic [31:0] value;
    bit          error;
    $display("case: register window errors");
    reg_access(1'b0, REG_PROG_CONTROL + 16'h0024, '0, value, error);
    check(error, "unmapped address answers with an error");
    reg_access(1'b1, REG_PROG_STATUS, 32'd1, value, error);
    check(error, "write to a read-only register answers with an error");
    reg_access(1'b0, REG_PROG_CONTROL + 16'h00fc, '0, value, error);
    check(error, "last address of the window answers with an error");
  endtask

  initial begin
    string path;
    int    offset;
    int unsigned latency;
    int unsigned width;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    req = '0;
    walk_valid = 1'b0;
    walk_next_free = '0;
    walk_blocked = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("sessions=%s", path)) begin
      $display("RESULT: FAIL no +sessions file");
      $fatal(1, "no case file");
    end
    $readmemh(path, case_words);
    if ($isunknown(case_words[0]) || (case_words[0] < MAX_SESSIONS)) begin
      $display("RESULT: FAIL session file has too few sessions");
      $fatal(1, "bad case file");
    end
    session_count = case_words[0];
    offset = 1;
    for (int index = 0; index < session_count; index++) begin
      session_offset[index] = offset;
      offset += 1 + case_words[offset] * (1 + REPAIR_FIELD_WORDS);
      offset += 1 + case_words[offset];
    end
    cut_count = case_words[offset];
    cut_offset = offset + 1;
    if ($isunknown(cut_count) || (cut_count == 0) || $isunknown(case_words[cut_offset+cut_count*CUT_FIELDS-1])) begin
      $display("RESULT: FAIL session file has no complete list of length cuts");
      $fatal(1, "bad case file");
    end

    latency = 1 + seed % 4;
    width = 1 + (seed * 3) % 7;
    cfg = '0;
    cfg.fuse_read_latency = 4'(latency);
    cfg.fuse_pulse_width = 16'(width);
    cfg.fuse_retry_limit = 4'd3;
    u_fuse.set_timing(latency, width);
    $display("fuse timing: read latency %0d, pulse width %0d", latency, width);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    walk();

    case_register_errors();
    case_image_size();
    case_two_sessions();
    case_empty_and_dry();
    case_weak_bits();
    case_stuck_then_good();
    case_high_bit();
    case_full();
    case_reset_mid_session();
    case_length_cuts();
    case_timeout_first_tile();
    case_timeout_middle_tile();
    case_timeout_late_answer(1, "check pass");
    case_timeout_intermittent();
    case_timeout_late_answer(2, "programming pass");
    case_timeout_walk(1);
    case_timeout_dry_run();
    check(timeout_count == 4, $sformatf("%0d read timeouts counted in all, 4 expected", timeout_count));

    check(u_fuse.errors == 0, $sformatf("fuse model saw %0d bad pulses or reads", u_fuse.errors));
    $display("%0d read requests answered, %0d good pulses, %0d pulses on weak or stuck bits", reads_seen,
             u_fuse.pulses_good, u_fuse.pulses_weak);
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
