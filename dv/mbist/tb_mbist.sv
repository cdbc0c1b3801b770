// MBIST unit testbench

// The model computes in int and compares with the design's narrow fields
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_mbist;
  import fz_pkg::*;

  localparam int unsigned MAX_ERRORS = 20;
  localparam longint unsigned WATCHDOG_CYCLES = 20_000_000;
  localparam int unsigned WORDS_MAX = 4096;
  localparam int unsigned RUN_WAIT_CYCLES = 2_000_000;

  // Cycles of one memory on top of its operations, and from the start marker to
  // the first operation on the port, as the MBIST chapter states them
  localparam int unsigned MEMORY_OVERHEAD = 14;
  localparam int unsigned START_TO_FIRST_OP = 647;
  localparam int unsigned LAST_OP_TO_DONE = 14;
  localparam int unsigned PAUSE_TO_PAUSED = 10;

  typedef enum int {
    FAULT_CELL,
    FAULT_ROW,
    FAULT_COLUMN
  } fault_kind_e;

  typedef struct {
    int unsigned memory;
    fault_kind_e kind;
    int unsigned row;
    int unsigned column;
    int unsigned io;
    bit          value;
  } fault_t;

  typedef struct {
    int unsigned           memory;
    int unsigned           address;
    bit                    write;
    logic [MEM_DATA_W-1:0] data;
  } port_op_t;

  typedef struct {
    int unsigned memory;
    int unsigned row;
    logic [MEM_DATA_W-1:0] bits;
  } fail_t;

  typedef struct {
    bit                failed;
    bit                unrepairable;
    fz_repair_record_t record;
    int unsigned       operations;
  } memory_result_t;

  logic                                      clk;
  logic                                      rst_n;
  longint unsigned                           cycle;
  int unsigned                               errors;
  int unsigned                               checks;

  // Register and marker ports
  logic                                      regs_mbist_write;
  logic              [                  7:0] regs_mbist_addr;
  logic              [                 31:0] regs_mbist_wdata;
  logic              [                  7:0] read_addr;
  logic              [                 31:0] read_data;
  logic                                      start;
  logic                                      pause;
  logic                                      resume;
  logic                                      abort;
  logic                                      paused;
  logic                                      done;
  logic              [                 31:0] tested_count;
  logic              [                 31:0] failed_count;
  logic              [                 31:0] unrepairable_count;
  logic                                      busy;

  // Repair chain and test port
  logic                                      readback;
  logic                                      readback_done;
  logic              [REPAIR_FIELD_BITS-1:0] readback_field;
  logic                                      repair_si;
  logic                                      repair_shift;
  logic                                      repair_update;
  logic                                      repair_so;
  logic              [     MEM_SELECT_W-1:0] mem_select;
  logic              [       MEM_ADDR_W-1:0] mem_addr;
  logic              [       MEM_DATA_W-1:0] mem_wdata;
  logic                                      mem_read;
  logic                                      mem_write;
  logic              [       MEM_DATA_W-1:0] mem_rdata;
  logic              [       MEM_DATA_W-1:0] read_pipe_q        [MEM_READ_LATENCY];

  // Testbench state
  logic              [REPAIR_FIELD_BITS-1:0] chain_q;
  logic              [       MEM_DATA_W-1:0] memory_q           [   MEMS_PER_TILE] [WORDS_MAX];
  logic              [       MEM_DATA_W-1:0] model_memory       [   MEMS_PER_TILE] [WORDS_MAX];
  fault_t                                    faults             [               $];
  fz_march_element_t                         program_elements   [  MARCH_ELEMENTS];
  fz_mbist_control_t                         program_control;
  fz_mem_geometry_t                          program_geometry   [   MEMS_PER_TILE];
  port_op_t                                  expected_ops       [               $];
  fail_t                                     expected_fails     [               $];
  memory_result_t                            expected_results   [   MEMS_PER_TILE];
  int unsigned                               ops_seen           [   MEMS_PER_TILE];
  longint unsigned                           first_op_cycle     [   MEMS_PER_TILE];
  longint unsigned                           last_op_cycle;
  longint unsigned                           start_cycle;
  int unsigned                               fails_seen;
  longint unsigned                           pause_seen_cycle;
  longint unsigned                           abort_seen_cycle;
  longint unsigned                           paused_seen_cycle;
  longint unsigned                           done_seen_cycle;

  fz_node_mbist u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_mbist_write          (regs_mbist_write),
      .regs_mbist_addr           (regs_mbist_addr),
      .regs_mbist_wdata          (regs_mbist_wdata),
      .resp_mbist_read_addr      (read_addr),
      .mbist_regs_read_data      (read_data),
      .shifter_mbist_start       (start),
      .shifter_mbist_pause       (pause),
      .shifter_mbist_resume      (resume),
      .shifter_mbist_abort       (abort),
      .mbist_shifter_paused      (paused),
      .mbist_shifter_done        (done),
      .mbist_tested_count        (tested_count),
      .mbist_failed_count        (failed_count),
      .mbist_unrepairable_count  (unrepairable_count),
      .mbist_repair_readback     (readback),
      .repair_mbist_readback_done(readback_done),
      .repair_mbist_field        (readback_field),
      .mbist_tile_mem_select     (mem_select),
      .mbist_tile_mem_addr       (mem_addr),
      .mbist_tile_mem_wdata      (mem_wdata),
      .mbist_tile_mem_read       (mem_read),
      .mbist_tile_mem_write      (mem_write),
      .tile_mem_rdata            (mem_rdata),
      .mbist_busy                (busy)
  );

  // The chain loader runs only its read-back here; its slots stay empty
  logic [2:0] slot_release;
  logic       repair_request;
  logic       repair_loaded;
  logic       repair_busy;

  fz_node_repair #(
      .SLOTS(3)
  ) u_repair (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ingress_slot_full         ('0),
      .ingress_slot_words        ('0),
      .repair_slot_release       (slot_release),
      .repair_tile_si            (repair_si),
      .repair_tile_shift         (repair_shift),
      .repair_tile_update        (repair_update),
      .repair_resp_request       (repair_request),
      .resp_repair_taken         (1'b0),
      .tile_repair_so            (repair_so),
      .mbist_repair_readback     (readback),
      .repair_mbist_readback_done(readback_done),
      .repair_mbist_field        (readback_field),
      .shifter_repair_hold       (1'b0),
      .repair_loaded             (repair_loaded),
      .repair_busy               (repair_busy)
  );

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL (watchdog at cycle %0d)", cycle);
      $fatal(1, "watchdog expired");
    end
  end

  // Record a check
  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
      if (errors >= MAX_ERRORS) begin
        $display("RESULT: FAIL (%0d errors)", errors);
        $fatal(1, "too many errors");
      end
    end
  endtask

  // Repair chain: position 0 drives the serial output
  always @(posedge clk) begin
    if (repair_shift) begin
      chain_q <= {repair_si, chain_q[REPAIR_FIELD_BITS-1:1]};
    end
  end
  assign repair_so = chain_q[0];

  function automatic fz_repair_record_t chain_record(input int unsigned memory);
    return fz_repair_record_t'(chain_q[memory*REPAIR_RECORD_BITS+:REPAIR_RECORD_BITS]);
  endfunction

  // Geometry helpers
  function automatic int unsigned column_count(input int unsigned memory);
    return 1 << program_geometry[memory].column_bits;
  endfunction

  function automatic int unsigned word_count(input int unsigned memory);
    return program_geometry[memory].rows * column_count(memory);
  endfunction

  function automatic logic [MEM_DATA_W-1:0] width_mask(input int unsigned memory);
    logic [MEM_DATA_W-1:0] mask;
    for (int io = 0; io < MEM_DATA_W; io++) begin
      mask[io] = (io < program_geometry[memory].width);
    end
    return mask;
  endfunction

  // Apply the faults to a word read from a memory. Repaired rows and columns of
  // the chain never fail.
  function automatic logic [MEM_DATA_W-1:0] faulty_read(
      input int unsigned memory, input int unsigned address, input logic [MEM_DATA_W-1:0] stored);
    logic [MEM_DATA_W-1:0] value;
    fz_repair_record_t repair;
    int unsigned row;
    int unsigned column;
    value = stored;
    repair = chain_record(memory);
    row = address / column_count(memory);
    column = address % column_count(memory);
    if ((repair.row0_valid && (repair.row0 == row)) || (repair.row1_valid && (repair.row1 == row))) begin
      return value;
    end
    for (int index = 0; index < faults.size(); index++) begin
      if (faults[index].memory == memory) begin
        for (int io = 0; io < MEM_DATA_W; io++) begin
          if ((repair.col0 != io + 1) && (repair.col1 != io + 1) &&
              (((faults[index].kind == FAULT_CELL) && (faults[index].row == row) &&
                (faults[index].column == column) && (faults[index].io == io)) ||
               ((faults[index].kind == FAULT_ROW) && (faults[index].row == row)) ||
               ((faults[index].kind == FAULT_COLUMN) && (faults[index].io == io)))) begin
            value[io] = faults[index].value;
          end
        end
      end
    end
    return value;
  endfunction

  // Test port memories with the read latency
  always @(posedge clk) begin
    if (mem_write) begin
      memory_q[mem_select][mem_addr] <= mem_wdata;
    end
    read_pipe_q[0] <= mem_read ? faulty_read(
        mem_select, mem_addr, memory_q[mem_select][mem_addr]
    ) : {$urandom(), $urandom(), $urandom()};
    for (int stage = 1; stage < MEM_READ_LATENCY; stage++) begin
      read_pipe_q[stage] <= read_pipe_q[stage-1];
    end
  end
  assign mem_rdata = read_pipe_q[MEM_READ_LATENCY-1];

  // Background bit per the MBIST chapter
  function automatic logic [MEM_DATA_W-1:0] background(input int unsigned row,
                                                       input int unsigned column);
    logic [MEM_DATA_W-1:0] value;
    for (int io = 0; io < MEM_DATA_W; io++) begin
      case (program_control.background)
        BACKGROUND_CHECKERBOARD: value[io] = (row + column + io) % 2;
        BACKGROUND_ROW_STRIPE: value[io] = row % 2;
        BACKGROUND_COLUMN_STRIPE: value[io] = io % 2;
        default: value[io] = 1'b0;
      endcase
    end
    return value;
  endfunction

  // Run the march of one memory on the model copy, giving its operations and fails
  task automatic model_march(input int unsigned memory);
    int unsigned addresses[$];
    int unsigned rows;
    int unsigned columns;
    rows = program_geometry[memory].rows;
    columns = column_count(memory);
    expected_results[memory].failed = 1'b0;
    expected_results[memory].operations = 0;
    for (int element = 0; element < program_control.element_count; element++) begin
      fz_march_element_t march;
      march = program_elements[element];
      addresses.delete();
      if (march.fast_row) begin
        for (int column = 0; column < columns; column++) begin
          for (int row = 0; row < rows; row++) addresses.push_back(row * columns + column);
        end
      end else begin
        for (int address = 0; address < rows * columns; address++) addresses.push_back(address);
      end
      if (march.descending) addresses.reverse();
      foreach (addresses[index]) begin
        int unsigned address;
        int unsigned row;
        int unsigned column;
        address = addresses[index];
        row = address / columns;
        column = address % columns;
        for (int op = 0; op < march.op_count; op++) begin
          fz_march_op_e kind;
          logic [MEM_DATA_W-1:0] data;
          port_op_t port_op;
          kind = march.ops[op];
          data = background(row, column);
          if ((kind == MARCH_R1) || (kind == MARCH_W1)) data = ~data;
          data = data & width_mask(memory);
          port_op.memory = memory;
          port_op.address = address;
          port_op.write = (kind == MARCH_W0) || (kind == MARCH_W1);
          port_op.data = data;
          expected_ops.push_back(port_op);
          expected_results[memory].operations++;
          if (port_op.write) begin
            model_memory[memory][address] = data;
          end else begin
            logic [MEM_DATA_W-1:0] difference;
            difference = (faulty_read(memory, address, model_memory[memory][address]) ^ data) &
                width_mask(memory);
            if (difference != '0) begin
              fail_t fail;
              fail.memory = memory;
              fail.row = row;
              fail.bits = difference;
              expected_fails.push_back(fail);
              expected_results[memory].failed = 1'b1;
            end
          end
        end
      end
    end
  endtask

  // Redundancy analysis by the rules of the MBIST chapter
  task automatic model_redundancy(input int unsigned memory);
    bit                entry_valid  [8];
    int unsigned       entry_row    [8];
    int unsigned       entry_cols   [8] [$];
    int unsigned       must_rows    [$];
    int unsigned       must_cols    [$];
    bit                unrepairable;
    int unsigned       free_rows;
    int unsigned       free_cols;
    fz_repair_record_t used;
    fz_repair_record_t record;
    int                best;
    int unsigned       best_total;
    int unsigned       best_rows;
    int unsigned       best_set     [$];
    int unsigned       best_cols    [$];

    used = chain_record(memory);
    free_rows = 2 - used.row0_valid - used.row1_valid;
    free_cols = 2 - (used.col0 != 0) - (used.col1 != 0);
    unrepairable = 1'b0;
    foreach (entry_valid[entry]) entry_valid[entry] = 1'b0;

    foreach (expected_fails[index]) begin
      fail_t fail;
      int unsigned columns[$];
      int unsigned union_cols[$];
      int holder;
      int unsigned new_cols[$];
      int unsigned target;
      fail = expected_fails[index];
      if (fail.memory != memory) continue;
      if (unrepairable) continue;
      if (fail.row inside {must_rows}) continue;
      for (int io = 0; io < MEM_DATA_W; io++) begin
        if (fail.bits[io] && !(io inside {must_cols})) columns.push_back(io);
      end
      if (columns.size() == 0) continue;
      holder = -1;
      for (int entry = 0; entry < 8; entry++) begin
        if (entry_valid[entry] && (entry_row[entry] == fail.row)) holder = entry;
      end
      union_cols.delete();
      if (holder >= 0) union_cols = entry_cols[holder];
      foreach (columns[k]) begin
        if (!(columns[k] inside {union_cols})) begin
          union_cols.push_back(columns[k]);
          new_cols.push_back(columns[k]);
        end
      end
      if (union_cols.size() > free_cols) begin
        if (must_rows.size() == free_rows) begin
          unrepairable = 1'b1;
        end else begin
          must_rows.push_back(fail.row);
          if (holder >= 0) entry_valid[holder] = 1'b0;
        end
        continue;
      end
      if (holder >= 0) begin
        target = holder;
      end else begin
        target = 8;
        for (int entry = 7; entry >= 0; entry--) begin
          if (!entry_valid[entry]) target = entry;
        end
        if (target == 8) begin
          unrepairable = 1'b1;
          continue;
        end
      end
      entry_valid[target] = 1'b1;
      entry_row[target]   = fail.row;
      entry_cols[target]  = union_cols;
      begin
        int unsigned promoted[$];
        foreach (new_cols[k]) begin
          int unsigned count;
          count = 0;
          for (int entry = 0; entry < 8; entry++) begin
            if (entry_valid[entry] && (new_cols[k] inside {entry_cols[entry]})) count++;
          end
          if (count > free_rows) promoted.push_back(new_cols[k]);
        end
        promoted.sort();
        if (must_cols.size() + promoted.size() > free_cols) begin
          unrepairable = 1'b1;
          continue;
        end
        foreach (promoted[k]) begin
          must_cols.push_back(promoted[k]);
          for (int entry = 0; entry < 8; entry++) begin
            int position[$];
            position = entry_cols[entry].find_first_index(x) with (x == promoted[k]);
            if (position.size() != 0) entry_cols[entry].delete(position[0]);
            if (entry_valid[entry] && (entry_cols[entry].size() == 0)) entry_valid[entry] = 1'b0;
          end
        end
      end
    end

    // Cover the remaining entries with the spares left
    best = -1;
    best_total = 0;
    best_rows = 0;
    if (!unrepairable) begin
      int unsigned sets[$] [$];
      int unsigned set [$];
      sets.push_back(set);
      for (int first = 0; first < 8; first++) begin
        set = {first};
        sets.push_back(set);
      end
      for (int first = 0; first < 8; first++) begin
        for (int second = first + 1; second < 8; second++) begin
          set = {first, second};
          sets.push_back(set);
        end
      end
      foreach (sets[candidate]) begin
        int unsigned forced[$];
        bit valid_set;
        valid_set = 1'b1;
        for (int k = 0; k < sets[candidate].size(); k++)
        valid_set &= entry_valid[sets[candidate][k]];
        if (!valid_set) continue;
        for (int entry = 0; entry < 8; entry++) begin
          if (!entry_valid[entry] || (entry inside {sets[candidate]})) continue;
          for (int k = 0; k < entry_cols[entry].size(); k++) begin
            if (!(entry_cols[entry][k] inside {forced})) forced.push_back(entry_cols[entry][k]);
          end
        end
        if (sets[candidate].size() + must_rows.size() > free_rows) continue;
        if (forced.size() + must_cols.size() > free_cols) continue;
        if ((best < 0) || (sets[candidate].size() + forced.size() < best_total) ||
            ((sets[candidate].size() + forced.size() == best_total) &&
             (sets[candidate].size() < best_rows))) begin
          best = candidate;
          best_total = sets[candidate].size() + forced.size();
          best_rows = sets[candidate].size();
          best_set = sets[candidate];
          forced.sort();
          best_cols = forced;
        end
      end
      if (best < 0) unrepairable = 1'b1;
    end

    record = '0;
    if (!unrepairable) begin
      int unsigned rows[$];
      int unsigned cols[$];
      rows = must_rows;
      foreach (best_set[k]) rows.push_back(entry_row[best_set[k]]);
      cols = must_cols;
      foreach (best_cols[k]) cols.push_back(best_cols[k]);
      if (rows.size() > 0) begin
        record.row0_valid = 1'b1;
        record.row0 = 12'(rows[0]);
      end
      if (rows.size() > 1) begin
        record.row1_valid = 1'b1;
        record.row1 = 12'(rows[1]);
      end
      if (cols.size() > 0) record.col0 = 7'(cols[0] + 1);
      if (cols.size() > 1) record.col1 = 7'(cols[1] + 1);
    end
    expected_results[memory].unrepairable = unrepairable;
    expected_results[memory].record = record;
    check_cover_by_search(memory, free_rows, free_cols, unrepairable, record);
  endtask

  // Search every choice of spare columns over the failing IOs and count the rows
  // left, apart from the rules above
  task automatic check_cover_by_search(input int unsigned memory, input int unsigned free_rows,
                                       input int unsigned free_cols, input bit unrepairable,
                                       input fz_repair_record_t record);
    logic [MEM_DATA_W-1:0] row_bits[int unsigned];
    logic [MEM_DATA_W-1:0] failing_ios;
    int unsigned ios[$];
    bit found;
    failing_ios = '0;
    foreach (expected_fails[index]) begin
      if (expected_fails[index].memory != memory) continue;
      if (!row_bits.exists(expected_fails[index].row)) row_bits[expected_fails[index].row] = '0;
      row_bits[expected_fails[index].row] |= expected_fails[index].bits;
      failing_ios |= expected_fails[index].bits;
    end
    for (int io = 0; io < MEM_DATA_W; io++) if (failing_ios[io]) ios.push_back(io);
    found = 1'b0;
    for (int first = -1; first < int'(ios.size()) && !found; first++) begin
      for (int second = first; second < int'(ios.size()) && !found; second++) begin
        logic [MEM_DATA_W-1:0] covered;
        int unsigned rows_needed;
        int unsigned cols_used;
        covered   = '0;
        cols_used = 0;
        if (first >= 0) begin
          covered[ios[first]] = 1'b1;
          cols_used++;
        end
        if ((second >= 0) && (second != first)) begin
          covered[ios[second]] = 1'b1;
          cols_used++;
        end
        if (cols_used > free_cols) continue;
        rows_needed = 0;
        foreach (row_bits[row]) if ((row_bits[row] & ~covered) != '0) rows_needed++;
        if (rows_needed <= free_rows) found = 1'b1;
      end
    end
    check(found == !unrepairable, $sformatf(
          "memory %0d: the rules give unrepairable=%0b but the search %0s a cover",
          memory,
          unrepairable,
          found ? "finds" : "finds no"
          ));

    // A repairable record must cover every failing cell with the free spares
    if (!unrepairable) begin
      int unsigned rows_used;
      int unsigned cols_used;
      rows_used = record.row0_valid + record.row1_valid;
      cols_used = (record.col0 != 0) + (record.col1 != 0);
      check((rows_used <= free_rows) && (cols_used <= free_cols), $sformatf(
            "memory %0d: record uses more spares than are free", memory));
      foreach (row_bits[row]) begin
        logic [MEM_DATA_W-1:0] left;
        left = row_bits[row];
        if ((record.row0_valid && record.row0 == row) || (record.row1_valid && record.row1 == row))
          left = '0;
        if (record.col0 != 0) left[record.col0-1] = 1'b0;
        if (record.col1 != 0) left[record.col1-1] = 1'b0;
        check(left == '0, $sformatf("memory %0d: record leaves row %0d failing", memory, row));
      end
    end
  endtask

  // Port and fail monitors
  always @(posedge clk) begin
    if (rst_n && (mem_read || mem_write)) begin
      check(!(mem_read && mem_write), "read and write together");
      if (expected_ops.size() == 0) begin
        check(1'b0, $sformatf("unexpected operation on memory %0d address %0d", mem_select, mem_addr
              ));
      end else begin
        port_op_t expected;
        expected = expected_ops.pop_front();
        if (ops_seen[expected.memory] == 0) first_op_cycle[expected.memory] = cycle;
        ops_seen[expected.memory]++;
        last_op_cycle = cycle;
        check(
            (mem_select == expected.memory) && (mem_addr == expected.address) &&
              (mem_write == expected.write) && (!expected.write || (mem_wdata == expected.data)),
            $sformatf(
            "operation memory %0d address %0d write %0b data %h, expected %0d %0d %0b %h",
            mem_select,
            mem_addr,
            mem_write,
            mem_wdata,
            expected.memory,
            expected.address,
            expected.write,
            expected.data
            ));
      end
    end
    if (pause) pause_seen_cycle = cycle;
    if (paused) paused_seen_cycle = cycle;
    if (done) done_seen_cycle = cycle;
    if (abort) abort_seen_cycle = cycle;
    if (rst_n && u_dut.data_ra_fail_valid) begin
      fails_seen++;
      if (expected_fails.size() < fails_seen) begin
        check(1'b0, "unexpected fail");
      end else begin
        fail_t expected;
        expected = expected_fails[fails_seen-1];
        check(
            (u_dut.engine_data_memory == expected.memory) &&
              (u_dut.data_ra_fail_row == expected.row) &&
              (u_dut.data_ra_fail_bits == expected.bits),
            $sformatf(
            "fail row %0d bits %h, expected memory %0d row %0d bits %h",
            u_dut.data_ra_fail_row,
            u_dut.data_ra_fail_bits,
            expected.memory,
            expected.row,
            expected.bits
            ));
      end
    end
    if (rst_n) begin
      check(!repair_update, "repair update during MBIST");
    end
  end

  // Register access
  // Inputs change 1 ns after the clock edge, away from the sampling edge
  task automatic reg_write(input logic [7:0] address, input logic [31:0] data);
    #1;
    regs_mbist_write = 1'b1;
    regs_mbist_addr  = address;
    regs_mbist_wdata = data;
    @(posedge clk);
    #1 regs_mbist_write = 1'b0;
  endtask

  task automatic reg_read(input logic [7:0] address, output logic [31:0] data);
    #1;
    read_addr = address;
    @(posedge clk);
    #1 data = read_data;
  endtask

  // Markers, one cycle each
  task automatic pulse_start();
    #1;
    start = 1'b1;
    @(posedge clk);
    #1 start = 1'b0;
  endtask

  task automatic pulse_pause();
    #1;
    pause = 1'b1;
    @(posedge clk);
    #1 pause = 1'b0;
  endtask

  task automatic pulse_resume();
    #1;
    resume = 1'b1;
    @(posedge clk);
    #1 resume = 1'b0;
  endtask

  task automatic pulse_abort();
    #1;
    abort = 1'b1;
    @(posedge clk);
    #1 abort = 1'b0;
  endtask

  // Write the program held in the testbench
  task automatic write_program();
    for (int element = 0; element < MARCH_ELEMENTS; element++) begin
      reg_write(NODE_REG_MARCH_BASE + 8'(element), program_elements[element]);
    end
    reg_write(NODE_REG_MBIST_CONTROL, program_control);
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      reg_write(NODE_REG_GEOMETRY_BASE + 8'(memory), program_geometry[memory]);
    end

    // Read the program back
    for (int element = 0; element < MARCH_ELEMENTS; element++) begin
      logic [31:0] word;
      reg_read(NODE_REG_MARCH_BASE + 8'(element), word);
      check(word == program_elements[element], $sformatf(
            "element %0d reads %h, written %h", element, word, program_elements[element]));
    end
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      logic [31:0] word;
      reg_read(NODE_REG_GEOMETRY_BASE + 8'(memory), word);
      check(word == program_geometry[memory], $sformatf(
            "geometry %0d reads %h, written %h", memory, word, program_geometry[memory]));
    end
  endtask

  function automatic fz_march_element_t make_element(input bit descending, input bit fast_row,
                                                     input fz_march_op_e ops[$]);
    fz_march_element_t element;
    element = '0;
    element.descending = descending;
    element.fast_row = fast_row;
    element.op_count = 3'(ops.size());
    foreach (ops[k]) element.ops[k] = ops[k];
    return element;
  endfunction

  // March C- with every address order, and one element of six operations
  task automatic set_march(input fz_background_e background_kind, input int unsigned order_seed);
    fz_march_element_t elements[$];
    elements.push_back(make_element(order_seed[0], order_seed[1], {MARCH_W0}));
    elements.push_back(make_element(1'b0, 1'b0, {MARCH_R0, MARCH_W1}));
    elements.push_back(make_element(1'b0, 1'b1, {MARCH_R1, MARCH_W0}));
    elements.push_back(make_element(1'b1, 1'b0, {MARCH_R0, MARCH_W1}));
    elements.push_back(make_element(1'b1, 1'b1, {MARCH_R1, MARCH_W0}));
    elements.push_back(
        make_element(
        order_seed[2], !order_seed[1], {MARCH_R0, MARCH_W1, MARCH_R1, MARCH_W0, MARCH_R0, MARCH_R0}
        ));
    foreach (program_elements[element]) program_elements[element] = '0;
    foreach (elements[k]) program_elements[k] = elements[k];
    for (int k = elements.size(); k < MARCH_ELEMENTS; k++) begin
      program_elements[k] = make_element(1'b0, 1'b0, {MARCH_R0});
    end
    program_control = '0;
    program_control.element_count = 5'(elements.size());
    program_control.background = background_kind;
  endtask

  function automatic fz_mem_geometry_t make_geometry(
      input int unsigned rows, input int unsigned column_bits, input int unsigned width);
    // Pack the word by the register table's bit positions, not by the package struct
    return fz_mem_geometry_t'(32'(width) | (32'(column_bits) << 8) | (32'(rows) << 12));
  endfunction

  function automatic fault_t make_fault(input int unsigned memory, input fault_kind_e kind,
                                        input int unsigned row, input int unsigned column,
                                        input int unsigned io, input bit value);
    fault_t fault;
    fault.memory = memory;
    fault.kind = kind;
    fault.row = row;
    fault.column = column;
    fault.io = io;
    fault.value = value;
    return fault;
  endfunction

  function automatic void set_chain_record(input int unsigned memory,
                                           input fz_repair_record_t record);
    chain_q[memory*REPAIR_RECORD_BITS+:REPAIR_RECORD_BITS] = record;
  endfunction

  // Compute the expected results of a run
  task automatic model_run();
    expected_ops.delete();
    expected_fails.delete();
    fails_seen = 0;
    foreach (ops_seen[memory]) ops_seen[memory] = 0;
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      for (int address = 0; address < WORDS_MAX; address++) begin
        model_memory[memory][address] = memory_q[memory][address];
      end
    end
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      expected_results[memory] = '{default: 0};
      if (!program_control.mem_enable[memory]) continue;
      model_march(memory);
      model_redundancy(memory);
    end
  endtask

  // Read the signature and compare it with the expected results
  task automatic check_signature(input bit [MEMS_PER_TILE-1:0] tested, input string label);
    logic [31:0] first_read[SIGNATURE_WORDS];
    logic [31:0] second_read[SIGNATURE_WORDS];
    logic [REPAIR_FIELD_BITS-1:0] field;
    logic [15:0] failed_mask;
    logic [15:0] unrepairable_mask;
    field = '0;
    failed_mask = '0;
    unrepairable_mask = '0;
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      if (!tested[memory]) continue;
      field[memory*REPAIR_RECORD_BITS+:REPAIR_RECORD_BITS] = expected_results[memory].record;
      failed_mask[memory] = expected_results[memory].failed;
      unrepairable_mask[memory] = expected_results[memory].unrepairable;
    end
    for (int word = 0; word < SIGNATURE_WORDS; word++) begin
      reg_read(NODE_REG_SIGNATURE_BASE + 8'(word), first_read[word]);
    end
    for (int word = 0; word < SIGNATURE_WORDS; word++) begin
      reg_read(NODE_REG_SIGNATURE_BASE + 8'(word), second_read[word]);
      check(second_read[word] == first_read[word], $sformatf(
            "%s: signature word %0d changed between reads", label, word));
    end
    for (int word = 0; word < REPAIR_FIELD_WORDS; word++) begin
      check(first_read[word] == field[word*32+:32], $sformatf(
            "%s: signature word %0d is %h, expected %h",
            label,
            word,
            first_read[word],
            field[word*32+:32]
            ));
    end
    check(first_read[20] == {failed_mask, 16'(tested)}, $sformatf(
          "%s: status word 20 is %h, expected %h", label, first_read[20], {failed_mask, 16'(tested)}
          ));
    check(first_read[21] == {16'd0, unrepairable_mask}, $sformatf(
          "%s: status word 21 is %h, expected %h", label, first_read[21], {16'd0, unrepairable_mask}
          ));
  endtask

  // Run the engine once, optionally pausing or aborting, and check everything
  task automatic run_and_check(input string label, input int pause_after, input int abort_after);
    logic [REPAIR_FIELD_BITS-1:0] chain_before;
    bit [MEMS_PER_TILE-1:0] tested;
    longint unsigned waited;
    longint unsigned abort_cycle;
    bit paused_run;
    logic [31:0] word;

    write_program();
    model_run();
    chain_before = chain_q;
    $display("%s: %0d operations, %0d fails expected", label, expected_ops.size(),
             expected_fails.size());

    start_cycle = cycle;
    pulse_start();

    // The signature is cleared by the start
    reg_read(NODE_REG_SIGNATURE_BASE + 8'd20, word);
    check(word == '0, $sformatf("%s: signature status not cleared by the start", label));
    reg_read(NODE_REG_MBIST_STATUS, word);
    check(word[0] == 1'b1, $sformatf("%s: status not busy after the start", label));

    paused_run = 1'b0;
    abort_cycle = 0;
    waited = 0;
    while (!done) begin
      if ((pause_after >= 0) && !paused_run && (expected_ops.size() != 0) &&
          (cycle == start_cycle + START_TO_FIRST_OP + longint'(pause_after))) begin
        longint unsigned pause_cycle;
        int unsigned hold;
        pause_cycle = cycle;
        pulse_pause();
        paused_run = 1'b1;
        while (!paused && !done && (cycle < pause_cycle + 50)) @(posedge clk);
        check(paused, $sformatf("%s: no paused answer within 50 cycles", label));
        @(posedge clk);
        check(paused_seen_cycle == pause_seen_cycle + PAUSE_TO_PAUSED, $sformatf(
              "%s: paused answer %0d cycles after the pause",
              label,
              paused_seen_cycle - pause_seen_cycle
              ));
        check(last_op_cycle <= pause_seen_cycle + 1, $sformatf(
              "%s: operation %0d cycles after the pause", label, last_op_cycle - pause_seen_cycle));
        hold = 20 + $urandom_range(200);
        repeat (hold) begin
          @(posedge clk);
          check(!mem_read && !mem_write, $sformatf("%s: port active while paused", label));
        end
        reg_read(NODE_REG_MBIST_STATUS, word);
        check(word[1] == 1'b1, $sformatf("%s: status does not show the pause", label));
        pulse_resume();
        continue;
      end
      if ((abort_after >= 0) && (abort_cycle == 0) &&
          (cycle == start_cycle + START_TO_FIRST_OP + longint'(abort_after))) begin
        abort_cycle = cycle;
        pulse_abort();
        continue;
      end
      @(posedge clk);
      waited++;
      if (waited > RUN_WAIT_CYCLES) begin
        check(1'b0, $sformatf("%s: no done pulse", label));
        return;
      end
    end

    // Done: counts, tested memories and the chain
    tested = '0;
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      if (program_control.mem_enable[memory] &&
          (ops_seen[memory] == expected_results[memory].operations)) begin
        tested[memory] = 1'b1;
      end
    end
    if (abort_cycle != 0) begin
      check(last_op_cycle <= abort_seen_cycle + 1, $sformatf(
            "%s: operation %0d cycles after the abort", label, last_op_cycle - abort_seen_cycle));
      $display("%s: aborted at cycle %0d, %0d memories tested", label, abort_cycle - start_cycle,
               $countones(tested));
    end else begin
      check(expected_ops.size() == 0, $sformatf(
            "%s: %0d operations never issued", label, expected_ops.size()));
      check(fails_seen == expected_fails.size(), $sformatf(
            "%s: %0d fails seen, %0d expected", label, fails_seen, expected_fails.size()));
    end
    begin
      int unsigned failed_total;
      int unsigned unrepairable_total;
      failed_total = 0;
      unrepairable_total = 0;
      for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
        if (!tested[memory]) continue;
        failed_total += expected_results[memory].failed;
        unrepairable_total += expected_results[memory].unrepairable;
      end
      check((tested_count == $countones(tested
            )) && (failed_count == failed_total) && (unrepairable_count == unrepairable_total),
            $sformatf(
            "%s: done counts %0d %0d %0d, expected %0d %0d %0d",
            label,
            tested_count,
            failed_count,
            unrepairable_count,
            $countones(
                tested
            ),
            failed_total,
            unrepairable_total
            ));
    end
    check(chain_q == chain_before, $sformatf("%s: the read-back changed the repair chain", label));

    // Cycles per memory when the run was neither paused nor aborted
    @(posedge clk);
    if (!paused_run && (abort_cycle == 0) && (tested != '0)) begin
      check(done_seen_cycle == last_op_cycle + LAST_OP_TO_DONE, $sformatf(
            "%s: done %0d cycles after the last operation", label, done_seen_cycle - last_op_cycle
            ));
    end
    if (!paused_run && (abort_cycle == 0)) begin
      int previous;
      previous = -1;
      for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
        if (!tested[memory]) continue;
        if (previous < 0) begin
          check(first_op_cycle[memory] == start_cycle + START_TO_FIRST_OP, $sformatf(
                "%s: first operation %0d cycles after the start, expected %0d",
                label,
                first_op_cycle[memory] - start_cycle,
                START_TO_FIRST_OP
                ));
        end else begin
          check(
              first_op_cycle[memory] - first_op_cycle[previous] ==
                expected_results[previous].operations + MEMORY_OVERHEAD,
              $sformatf(
              "%s: memory %0d took %0d cycles for %0d operations",
              label,
              previous,
              first_op_cycle[memory] - first_op_cycle[previous],
              expected_results[previous].operations
              ));
        end
        previous = memory;
      end
    end

    expected_ops.delete();
    check_signature(tested, label);
    check_status(tested, abort_cycle != 0, label);
    reg_read(NODE_REG_MBIST_OPS_LO, word);
    check(word == expected_ops_issued(tested, abort_cycle != 0), $sformatf(
          "%s: operation count %0d", label, word));

    // A finished engine ignores pause and resume markers
    pulse_pause();
    repeat (20) begin
      @(posedge clk);
      check(!paused && !busy && !mem_read && !mem_write, $sformatf(
            "%s: a pause after done was answered", label));
    end
    pulse_resume();
    repeat (5) @(posedge clk);
    check(!busy, $sformatf("%s: a resume after done started the engine", label));
    $display("%s: done, tested %h, %0d checks so far", label, tested, checks);
  endtask

  // Status after done: ended, aborted, and the memory under test or last tested.
  // An abort that lands between the selection of a memory and its first operation
  // leaves that memory in the field, so an aborted run may show the next enabled one.
  task automatic check_status(input bit [MEMS_PER_TILE-1:0] tested, input bit aborted,
                              input string label);
    logic [31:0] word;
    int unsigned last_started;
    int unsigned next_enabled;
    bit memory_ok;

    last_started = 0;
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      if (program_control.mem_enable[memory] && (aborted ? (ops_seen[memory] != 0) : 1'b1)) begin
        last_started = memory;
      end
    end
    next_enabled = last_started;
    for (int memory = MEMS_PER_TILE - 1; memory > int'(last_started); memory--) begin
      if (program_control.mem_enable[memory]) next_enabled = memory;
    end
    if (aborted && (tested == '0) && (ops_seen[last_started] == 0)) begin
      next_enabled = last_started;
      for (int memory = MEMS_PER_TILE - 1; memory >= 0; memory--) begin
        if (program_control.mem_enable[memory]) next_enabled = memory;
      end
    end

    reg_read(NODE_REG_MBIST_STATUS, word);
    memory_ok = (word[7:4] == 4'(last_started)) || (aborted && (word[7:4] == 4'(next_enabled)));
    check((word[3:0] == {aborted, 3'b100}) && memory_ok && (word[31:8] == '0), $sformatf(
          "%s: MBIST_STATUS %h, expected ended%s and memory %0d",
          label,
          word,
          aborted ? ", aborted" : "",
          last_started
          ));
  endtask

  function automatic int unsigned expected_ops_issued(input bit [MEMS_PER_TILE-1:0] tested,
                                                      input bit aborted);
    int unsigned total;
    total = 0;
    foreach (ops_seen[memory]) total += ops_seen[memory];
    return total;
  endfunction

  // Directed fault sets, one kind per memory
  task automatic directed_faults();
    faults.delete();
    chain_q = '0;
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      program_geometry[memory] = make_geometry(16, memory % 3, 8 + 4 * memory);
    end
    // Must-repair row: three IOs of row 3
    faults.push_back(make_fault(0, FAULT_CELL, 3, 0, 1, 1'b0));
    faults.push_back(make_fault(0, FAULT_CELL, 3, 0, 4, 1'b1));
    faults.push_back(make_fault(0, FAULT_CELL, 3, 1, 6, 1'b0));
    faults.push_back(make_fault(0, FAULT_CELL, 9, 0, 2, 1'b1));
    // Must-repair column: IO 5 in three rows
    faults.push_back(make_fault(1, FAULT_CELL, 1, 0, 5, 1'b1));
    faults.push_back(make_fault(1, FAULT_CELL, 4, 1, 5, 1'b0));
    faults.push_back(make_fault(1, FAULT_CELL, 7, 0, 5, 1'b1));
    faults.push_back(make_fault(1, FAULT_CELL, 12, 0, 0, 1'b1));
    // CAM overflow: nine cells in distinct rows and IOs
    for (int k = 0; k < 9; k++) faults.push_back(make_fault(2, FAULT_CELL, k, 0, k, k % 2));
    // No cover: five cells on a diagonal
    for (int k = 0; k < 5; k++) faults.push_back(make_fault(3, FAULT_CELL, 2 * k, 0, k + 1, 1'b1));
    // Both rows used earlier, one new fail takes a column
    set_chain_record(4,
                     '{
                         row1_valid: 1'b1,
                         row1: 12'd10,
                         row0_valid: 1'b1,
                         row0: 12'd11,
                         col1: 7'd0,
                         col0: 7'd0
                     });
    faults.push_back(make_fault(4, FAULT_CELL, 2, 0, 7, 1'b1));
    // Every spare used earlier, one new fail has no cover
    set_chain_record(5,
                     '{
                         row1_valid: 1'b1,
                         row1: 12'd1,
                         row0_valid: 1'b1,
                         row0: 12'd2,
                         col1: 7'd3,
                         col0: 7'd4
                     });
    faults.push_back(make_fault(5, FAULT_CELL, 6, 0, 9, 1'b0));
    // Whole row, whole column and both
    faults.push_back(make_fault(6, FAULT_ROW, 5, 0, 0, 1'b1));
    faults.push_back(make_fault(7, FAULT_COLUMN, 0, 0, 11, 1'b0));
    faults.push_back(make_fault(8, FAULT_ROW, 13, 0, 0, 1'b0));
    faults.push_back(make_fault(8, FAULT_COLUMN, 0, 0, 3, 1'b1));
    // Faults inside a repaired row and column do not fail
    set_chain_record(9,
                     '{
                         row1_valid: 1'b0,
                         row1: 12'd0,
                         row0_valid: 1'b1,
                         row0: 12'd5,
                         col1: 7'd0,
                         col0: 7'd3
                     });
    faults.push_back(make_fault(9, FAULT_ROW, 5, 0, 0, 1'b1));
    faults.push_back(make_fault(9, FAULT_COLUMN, 0, 0, 2, 1'b1));
    // One row spare used, two must-repair rows wanted
    set_chain_record(10,
                     '{
                         row1_valid: 1'b0,
                         row1: 12'd0,
                         row0_valid: 1'b1,
                         row0: 12'd0,
                         col1: 7'd0,
                         col0: 7'd0
                     });
    faults.push_back(make_fault(10, FAULT_ROW, 3, 0, 0, 1'b1));
    faults.push_back(make_fault(10, FAULT_CELL, 8, 1, 2, 1'b1));
    faults.push_back(make_fault(10, FAULT_CELL, 8, 0, 6, 1'b1));
    faults.push_back(make_fault(10, FAULT_CELL, 8, 0, 7, 1'b0));
    // Two columns in three rows each
    for (int k = 0; k < 3; k++) begin
      faults.push_back(make_fault(11, FAULT_CELL, k, 0, 2, 1'b1));
      faults.push_back(make_fault(11, FAULT_CELL, k, 0, 9, 1'b0));
    end
    // Rows and columns in a cover choice
    faults.push_back(make_fault(12, FAULT_CELL, 1, 0, 1, 1'b1));
    faults.push_back(make_fault(12, FAULT_CELL, 1, 0, 8, 1'b1));
    faults.push_back(make_fault(12, FAULT_CELL, 6, 0, 1, 1'b1));
    faults.push_back(make_fault(12, FAULT_CELL, 9, 0, 3, 1'b0));
    faults.push_back(make_fault(12, FAULT_CELL, 11, 0, 12, 1'b0));
  endtask

  // Random geometries, faults and earlier repairs
  task automatic random_faults(input int unsigned big_memory);
    faults.delete();
    chain_q = '0;
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      int unsigned column_bits;
      int unsigned rows;
      int unsigned width;
      int unsigned count;
      column_bits = $urandom_range(3);
      rows = (memory == big_memory) ? (MEM_ROWS_MAX >> column_bits) : 1 + $urandom_range(23);
      width = 1 + $urandom_range(MEM_DATA_W - 1);
      program_geometry[memory] = make_geometry(rows, column_bits, width);
      if ($urandom_range(3) == 0) begin
        fz_repair_record_t record;
        record = '0;
        record.row0_valid = $urandom_range(1);
        record.row0 = 12'($urandom_range(rows - 1));
        record.row1_valid = $urandom_range(1);
        record.row1 = 12'($urandom_range(rows - 1));
        record.col0 = $urandom_range(1) ? 7'(1 + $urandom_range(width - 1)) : 7'd0;
        record.col1 = $urandom_range(1) ? 7'(1 + $urandom_range(width - 1)) : 7'd0;
        set_chain_record(memory, record);
      end
      count = $urandom_range(7);
      for (int k = 0; k < count; k++) begin
        int unsigned pick;
        pick = $urandom_range(19);
        faults.push_back(make_fault(
                         memory,
                         (pick == 0) ? FAULT_ROW : (pick == 1) ? FAULT_COLUMN : FAULT_CELL,
                         $urandom_range(
                             rows - 1
                         ),
                         $urandom_range(
                             (1 << column_bits) - 1
                         ),
                         $urandom_range(
                             width - 1
                         ),
                         $urandom_range(
                             1)
                         ));
      end
    end
  endtask

  // Every MBIST register against the reset values of the register chapter
  task automatic check_reset_values(input string label);
    logic [31:0] word;
    reg_read(NODE_REG_MBIST_STATUS, word);
    check(word == '0, $sformatf("%s: MBIST_STATUS reads %h, expected 0", label, word));
    reg_read(NODE_REG_MBIST_OPS_LO, word);
    check(word == '0, $sformatf("%s: MBIST_OPERATIONS reads %h, expected 0", label, word));
    reg_read(NODE_REG_MBIST_CONTROL, word);
    check(word == 32'h0000_0001, $sformatf("%s: MBIST_CONTROL reads %h", label, word));
    for (int element = 0; element < 16; element++) begin
      reg_read(NODE_REG_MARCH_BASE + 8'(element), word);
      check(word == 32'h0000_0004, $sformatf("%s: element %0d reads %h", label, element, word));
    end
    for (int memory = 0; memory < 16; memory++) begin
      reg_read(NODE_REG_GEOMETRY_BASE + 8'(memory), word);
      check(word == 32'h0000_1001, $sformatf("%s: geometry %0d reads %h", label, memory, word));
    end
    for (int index = 0; index < 22; index++) begin
      reg_read(NODE_REG_SIGNATURE_BASE + 8'(index), word);
      check(word == '0, $sformatf("%s: signature word %0d reads %h", label, index, word));
    end
    $display("%s: reset values checked", label);
  endtask

  // Reset in mid-run, then a register access in the first cycle after it
  task automatic reset_mid_run();
    logic [31:0] word;
    write_program();
    model_run();
    pulse_start();
    repeat (START_TO_FIRST_OP + 40 + $urandom_range(200)) @(posedge clk);
    #1 rst_n = 1'b0;
    @(posedge clk);
    #1;
    check(!busy && !mem_read && !mem_write && !done && !paused && !readback,
          "outputs not idle in reset");
    rst_n = 1'b1;
    expected_ops.delete();
    expected_fails.delete();
    reg_write(NODE_REG_MBIST_CONTROL, 32'h0001_0021);
    reg_read(NODE_REG_MBIST_CONTROL, word);
    check(word == 32'h0001_0021, $sformatf("control after reset reads %h", word));
    reg_read(NODE_REG_SIGNATURE_BASE + 8'd20, word);
    check(word == '0, "signature not cleared by reset");
    reg_read(NODE_REG_MARCH_BASE, word);
    check(word == 32'h0000_0004, $sformatf("element 0 after reset reads %h", word));
    reg_read(NODE_REG_GEOMETRY_BASE + 8'd5, word);
    check(word == 32'h0000_1001, $sformatf("geometry 5 after reset reads %h", word));
    reg_read(NODE_REG_MBIST_STATUS, word);
    check(word == '0, $sformatf("MBIST_STATUS after reset in mid-run reads %h", word));

    // Write raw words laid out as in the register table
    reg_write(NODE_REG_GEOMETRY_BASE + 8'd5, 32'hffff_ffff);
    reg_read(NODE_REG_GEOMETRY_BASE + 8'd5, word);
    check(word == 32'h0020_0348, $sformatf("geometry of all ones reads %h", word));
    reg_write(NODE_REG_GEOMETRY_BASE + 8'd5, 32'h0000_c110);
    reg_read(NODE_REG_GEOMETRY_BASE + 8'd5, word);
    check(word == 32'h0000_c110, $sformatf("geometry of 12 rows, C 1, 16 bits reads %h", word));
    $display("reset in mid-run: done");
  endtask

  initial begin
    int unsigned seed;
    cycle = 0;
    errors = 0;
    checks = 0;
    last_op_cycle = 0;
    rst_n = 1'b0;
    regs_mbist_write = 1'b0;
    regs_mbist_addr = '0;
    regs_mbist_wdata = '0;
    read_addr = '0;
    start = 1'b0;
    pause = 1'b0;
    resume = 1'b0;
    abort = 1'b0;
    chain_q = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      for (int address = 0; address < WORDS_MAX; address++) begin
        memory_q[memory][address] = {$urandom(), $urandom(), $urandom()};
      end
    end
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    check_reset_values("after reset");

    // Every background over the directed faults, each with its own address orders
    for (int background_kind = 0; background_kind < 4; background_kind++) begin
      directed_faults();
      set_march(fz_background_e'(background_kind), $urandom_range(7));
      program_control.mem_enable = 16'hffff;
      run_and_check($sformatf("directed background %0d", background_kind), -1, -1);
    end

    // Pause and resume at random operations, then an abort
    random_faults(16);
    set_march(BACKGROUND_CHECKERBOARD, $urandom_range(7));
    program_control.mem_enable = 16'($urandom()) | 16'h0001;
    run_and_check("pause and resume", 100 + $urandom_range(2000), -1);
    random_faults(16);
    set_march(BACKGROUND_ROW_STRIPE, $urandom_range(7));
    program_control.mem_enable = 16'hffff;
    run_and_check("abort", -1, 500 + $urandom_range(4000));

    // Random runs, one of them with a full-size memory
    for (int run = 0; run < 4; run++) begin
      random_faults((run == 0) ? $urandom_range(15) : 16);
      set_march(fz_background_e'($urandom_range(3)), $urandom_range(7));
      program_control.mem_enable = 16'($urandom());
      run_and_check($sformatf("random run %0d", run), -1, -1);
    end

    reset_mid_run();
    directed_faults();
    set_march(BACKGROUND_SOLID, 0);
    program_control.mem_enable = 16'h0c3f;
    run_and_check("after reset", -1, -1);

    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
