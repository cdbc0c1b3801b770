// Redundancy analysis unit testbench

// The model computes in int and compares with the design's narrow fields
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_ra;
  import fz_pkg::*;

  localparam int unsigned ROW_W = 12;
  localparam int unsigned DATA_W = MEM_DATA_W;
  localparam int unsigned ENTRIES = 8;
  localparam int unsigned COL_W = $clog2(DATA_W);
  localparam int unsigned FIELD_W = $clog2(DATA_W + 1);
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned MEMORIES = 3000;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  typedef struct {
    int unsigned           row;
    logic [DATA_W-1:0]     bits;
  } fail_t;

  logic                                      clk;
  logic                                      rst_n;
  longint unsigned                           cycle;
  int unsigned                               errors;
  int unsigned                               checks;

  logic                                      clear;
  logic [                 1:0]               free_rows;
  logic [                 1:0]               free_cols;
  logic                                      fail_valid;
  logic [           ROW_W-1:0]               fail_row;
  logic [          DATA_W-1:0]               fail_bits;
  logic                                      cover_start;

  logic [         ENTRIES-1:0]               cam_entry_valid;
  logic [         ENTRIES-1:0][   ROW_W-1:0] cam_entry_row;
  logic [         ENTRIES-1:0][        1:0]  cam_entry_col_valid;
  logic [         ENTRIES-1:0][1:0][COL_W-1:0] cam_entry_col;
  logic [                 1:0]               cam_must_row_count;
  logic [                 1:0][   ROW_W-1:0] cam_must_row;
  logic [                 1:0]               cam_must_col_count;
  logic [                 1:0][   COL_W-1:0] cam_must_col;
  logic [                 1:0]               cam_free_rows;
  logic [                 1:0]               cam_free_cols;
  logic                                      cam_unrepairable;
  logic                                      cam_busy;
  logic                                      cover_done;
  logic                                      cover_unrepairable;
  logic [                 1:0]               cover_row_valid;
  logic [                 1:0][   ROW_W-1:0] cover_row;
  logic [                 1:0][ FIELD_W-1:0] cover_col;

  // Model state of the memory under test
  bit                                        model_valid        [ENTRIES];
  int unsigned                               model_row          [ENTRIES];
  int unsigned                               model_cols         [ENTRIES] [$];
  int unsigned                               model_must_rows    [$];
  int unsigned                               model_must_cols    [$];
  bit                                        model_unrepairable;
  int unsigned                               model_free_rows;
  int unsigned                               model_free_cols;

  fz_node_ra_cam #(
      .ROW_W  (ROW_W),
      .DATA_W (DATA_W),
      .ENTRIES(ENTRIES)
  ) u_cam (
      .clk                  (clk),
      .rst_n                (rst_n),
      .engine_ra_clear      (clear),
      .engine_ra_free_rows  (free_rows),
      .engine_ra_free_cols  (free_cols),
      .compare_ra_fail_valid(fail_valid),
      .compare_ra_fail_row  (fail_row),
      .compare_ra_fail_bits (fail_bits),
      .cam_entry_valid      (cam_entry_valid),
      .cam_entry_row        (cam_entry_row),
      .cam_entry_col_valid  (cam_entry_col_valid),
      .cam_entry_col        (cam_entry_col),
      .cam_must_row_count   (cam_must_row_count),
      .cam_must_row         (cam_must_row),
      .cam_must_col_count   (cam_must_col_count),
      .cam_must_col         (cam_must_col),
      .cam_free_rows        (cam_free_rows),
      .cam_free_cols        (cam_free_cols),
      .cam_unrepairable     (cam_unrepairable),
      .cam_busy             (cam_busy)
  );

  fz_node_ra_cover #(
      .ROW_W  (ROW_W),
      .DATA_W (DATA_W),
      .ENTRIES(ENTRIES)
  ) u_cover (
      .clk                (clk),
      .rst_n              (rst_n),
      .engine_cover_start (cover_start),
      .cam_entry_valid    (cam_entry_valid),
      .cam_entry_row      (cam_entry_row),
      .cam_entry_col_valid(cam_entry_col_valid),
      .cam_entry_col      (cam_entry_col),
      .cam_must_row_count (cam_must_row_count),
      .cam_must_row       (cam_must_row),
      .cam_must_col_count (cam_must_col_count),
      .cam_must_col       (cam_must_col),
      .cam_free_rows      (cam_free_rows),
      .cam_free_cols      (cam_free_cols),
      .cam_unrepairable   (cam_unrepairable),
      .cover_done         (cover_done),
      .cover_unrepairable (cover_unrepairable),
      .cover_row_valid    (cover_row_valid),
      .cover_row          (cover_row),
      .cover_col          (cover_col)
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
      $finish;
    end
  end

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, message);
      if (errors >= MAX_ERRORS) begin
        $display("RESULT: FAIL (%0d errors)", errors);
        $finish;
      end
    end
  endtask

  // Start a memory in the model
  function automatic void model_clear(input int unsigned rows, input int unsigned cols);
    foreach (model_valid[entry]) begin
      model_valid[entry] = 1'b0;
      model_cols[entry].delete();
    end
    model_must_rows.delete();
    model_must_cols.delete();
    model_unrepairable = 1'b0;
    model_free_rows = rows;
    model_free_cols = cols;
  endfunction

  // Apply one fail by the steps of the MBIST chapter
  function automatic void model_fail(input fail_t fail);
    int unsigned columns[$];
    int unsigned union_cols[$];
    int unsigned new_cols[$];
    int unsigned promoted[$];
    int holder;
    int target;
    if (model_unrepairable || (fail.row inside {model_must_rows})) return;
    for (int io = 0; io < DATA_W; io++) begin
      if (fail.bits[io] && !(io inside {model_must_cols})) columns.push_back(io);
    end
    if (columns.size() == 0) return;
    holder = -1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (model_valid[entry] && (model_row[entry] == fail.row)) holder = entry;
    end
    if (holder >= 0) union_cols = model_cols[holder];
    foreach (columns[k]) begin
      if (!(columns[k] inside {union_cols})) begin
        union_cols.push_back(columns[k]);
        new_cols.push_back(columns[k]);
      end
    end
    if (union_cols.size() > model_free_cols) begin
      if (model_must_rows.size() >= model_free_rows) begin
        model_unrepairable = 1'b1;
      end else begin
        model_must_rows.push_back(fail.row);
        if (holder >= 0) model_valid[holder] = 1'b0;
      end
      return;
    end
    target = holder;
    if (target < 0) begin
      for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
        if (!model_valid[entry]) target = entry;
      end
    end
    if (target < 0) begin
      model_unrepairable = 1'b1;
      return;
    end
    model_valid[target] = 1'b1;
    model_row[target]   = fail.row;
    model_cols[target]  = union_cols;
    foreach (new_cols[k]) begin
      int unsigned count;
      count = 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (model_valid[entry] && (new_cols[k] inside {model_cols[entry]})) count++;
      end
      if (count > model_free_rows) promoted.push_back(new_cols[k]);
    end
    promoted.sort();
    if (model_must_cols.size() + promoted.size() > model_free_cols) begin
      model_unrepairable = 1'b1;
      return;
    end
    foreach (promoted[k]) begin
      model_must_cols.push_back(promoted[k]);
      for (int entry = 0; entry < ENTRIES; entry++) begin
        int position[$];
        position = model_cols[entry].find_first_index(x) with (x == promoted[k]);
        if (position.size() != 0) model_cols[entry].delete(position[0]);
        if (model_valid[entry] && (model_cols[entry].size() == 0)) model_valid[entry] = 1'b0;
      end
    end
  endfunction

  // Cover the entries left and give the record fields
  function automatic void model_cover(output bit unrepairable, output logic [1:0] row_valid,
                                      output logic [1:0][ROW_W-1:0] rows,
                                      output logic [1:0][FIELD_W-1:0] cols);
    int best_first;
    int best_second;
    int unsigned best_total;
    int unsigned best_size;
    int unsigned best_forced[$];
    int unsigned rows_left;
    int unsigned cols_left;
    int unsigned row_list[$];
    int unsigned col_list[$];
    bit found;
    row_valid = '0;
    rows = '0;
    cols = '0;
    unrepairable = model_unrepairable;
    if (unrepairable) return;
    rows_left = model_free_rows - model_must_rows.size();
    cols_left = model_free_cols - model_must_cols.size();
    found = 1'b0;
    best_total = 0;
    best_size = 0;
    best_first = -1;
    best_second = -1;
    // Candidates in the chapter's order: empty, single entries, pairs
    for (int first = -1; first < int'(ENTRIES); first++) begin
      for (int second = -1; second < int'(ENTRIES); second++) begin
        int unsigned size;
        int unsigned forced[$];
        if ((first < 0) && (second >= 0)) continue;
        if ((first >= 0) && (second >= 0) && (second <= first)) continue;
        if ((first >= 0) && !model_valid[first]) continue;
        if ((second >= 0) && !model_valid[second]) continue;
        size = (first >= 0) + (second >= 0);
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (!model_valid[entry] || (entry == first) || (entry == second)) continue;
          for (int k = 0; k < model_cols[entry].size(); k++) begin
            if (!(model_cols[entry][k] inside {forced})) forced.push_back(model_cols[entry][k]);
          end
        end
        if ((size > rows_left) || (forced.size() > cols_left)) continue;
        if (!found || (size + forced.size() < best_total) ||
            ((size + forced.size() == best_total) && (size < best_size))) begin
          found = 1'b1;
          best_total = size + forced.size();
          best_size = size;
          best_first = first;
          best_second = second;
          forced.sort();
          best_forced = forced;
        end
      end
    end
    if (!found) begin
      unrepairable = 1'b1;
      return;
    end
    row_list = model_must_rows;
    if (best_first >= 0) row_list.push_back(model_row[best_first]);
    if (best_second >= 0) row_list.push_back(model_row[best_second]);
    col_list = model_must_cols;
    foreach (best_forced[k]) col_list.push_back(best_forced[k]);
    for (int slot = 0; slot < 2; slot++) begin
      if (slot < row_list.size()) begin
        row_valid[slot] = 1'b1;
        rows[slot] = ROW_W'(row_list[slot]);
      end
      if (slot < col_list.size()) cols[slot] = FIELD_W'(col_list[slot] + 1);
    end
  endfunction

  // Compare the CAM state with the model once every fail is applied
  task automatic check_state(input string label);
    bit same;
    same = (cam_unrepairable == model_unrepairable);
    check(same, $sformatf("%s: unrepairable %0b, model %0b", label, cam_unrepairable,
                          model_unrepairable));
    if (!same || model_unrepairable) return;
    check((cam_must_row_count == model_must_rows.size()) &&
          (cam_must_col_count == model_must_cols.size()),
          $sformatf("%s: must-repair counts %0d rows %0d columns, model %0d and %0d", label,
                    cam_must_row_count, cam_must_col_count, model_must_rows.size(),
                    model_must_cols.size()));
    foreach (model_must_rows[k]) begin
      if (k < 2) check(cam_must_row[k] == model_must_rows[k],
                       $sformatf("%s: must-repair row %0d is %0d, model %0d", label, k,
                                 cam_must_row[k], model_must_rows[k]));
    end
    foreach (model_must_cols[k]) begin
      if (k < 2) check(cam_must_col[k] == model_must_cols[k],
                       $sformatf("%s: must-repair column %0d is %0d, model %0d", label, k,
                                 cam_must_col[k], model_must_cols[k]));
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      int unsigned cam_cols[$];
      int unsigned model_sorted[$];
      check(cam_entry_valid[entry] == model_valid[entry],
            $sformatf("%s: entry %0d valid %0b, model %0b", label, entry, cam_entry_valid[entry],
                      model_valid[entry]));
      if (!model_valid[entry] || !cam_entry_valid[entry]) continue;
      for (int slot = 0; slot < 2; slot++) begin
        if (cam_entry_col_valid[entry][slot]) cam_cols.push_back(cam_entry_col[entry][slot]);
      end
      cam_cols.sort();
      model_sorted = model_cols[entry];
      model_sorted.sort();
      check((cam_entry_row[entry] == model_row[entry]) && (cam_cols == model_sorted),
            $sformatf("%s: entry %0d row %0d with %0d columns, model row %0d with %0d", label,
                      entry, cam_entry_row[entry], cam_cols.size(), model_row[entry],
                      model_sorted.size()));
    end
  endtask

  // Draw a fail from a small set of rows and columns, so that fails meet
  function automatic fail_t draw_fail(input int unsigned row_span,
                                      input int unsigned io_pool[$]);
    fail_t fail;
    int unsigned kind;
    int unsigned count;
    fail.row = $urandom_range(row_span - 1);
    fail.bits = '0;
    kind = $urandom_range(19);
    if (kind == 0) begin
      // Wide fail, often more than four columns
      count = 3 + $urandom_range(5);
      for (int k = 0; k < count; k++) fail.bits[$urandom_range(DATA_W-1)] = 1'b1;
    end else if (kind == 1) begin
      fail.bits[$urandom_range(DATA_W-1)] = 1'b1;
    end else begin
      count = 1 + (($urandom_range(3) == 0) ? $urandom_range(2) : 0);
      for (int k = 0; k < count; k++) fail.bits[io_pool[$urandom_range(io_pool.size()-1)]] = 1'b1;
    end
    return fail;
  endfunction

  // Run the fails of one memory, then the cover, and compare both with the model
  task automatic run_memory(input string label, input int unsigned rows, input int unsigned cols,
                            input fail_t fails[$], input int unsigned gap_percent);
    bit expected_unrepairable;
    logic [1:0] expected_row_valid;
    logic [1:0][ROW_W-1:0] expected_rows;
    logic [1:0][FIELD_W-1:0] expected_cols;
    #1 clear = 1'b1;
    free_rows = 2'(rows);
    free_cols = 2'(cols);
    @(posedge clk);
    #1 clear = 1'b0;
    model_clear(rows, cols);
    foreach (fails[index]) begin
      fail_valid = 1'b1;
      fail_row = ROW_W'(fails[index].row);
      fail_bits = fails[index].bits;
      model_fail(fails[index]);
      @(posedge clk);
      #1 fail_valid = 1'b0;
      if ($urandom_range(99) < gap_percent) repeat (1 + $urandom_range(2)) @(posedge clk);
      #0;
    end
    while (cam_busy) begin
      @(posedge clk);
      #1;
    end
    check_state(label);
    cover_start = 1'b1;
    @(posedge clk);
    #1 cover_start = 1'b0;
    while (!cover_done) begin
      @(posedge clk);
      #1;
    end
    model_cover(expected_unrepairable, expected_row_valid, expected_rows, expected_cols);
    check((cover_unrepairable == expected_unrepairable) &&
          (cover_row_valid == expected_row_valid) && (cover_row == expected_rows) &&
          (cover_col == expected_cols),
          $sformatf(
          "%s: record %0b rows %b %0d %0d columns %0d %0d, model %0b rows %b %0d %0d columns %0d %0d",
          label, cover_unrepairable, cover_row_valid, cover_row[0], cover_row[1], cover_col[0],
          cover_col[1], expected_unrepairable, expected_row_valid, expected_rows[0],
          expected_rows[1], expected_cols[0], expected_cols[1]));
    @(posedge clk);
    #1;
  endtask

  // Random memories, mostly with fails on consecutive cycles
  task automatic random_memories(input int unsigned count);
    int unsigned repairable;
    repairable = 0;
    for (int memory = 0; memory < count; memory++) begin
      fail_t fails[$];
      int unsigned io_pool[$];
      int unsigned row_span;
      int unsigned pool_size;
      int unsigned fail_count;
      row_span = 2 + $urandom_range(10);
      pool_size = 2 + $urandom_range(4);
      for (int k = 0; k < pool_size; k++) io_pool.push_back($urandom_range(DATA_W - 1));
      fail_count = 1 + $urandom_range(($urandom_range(1) == 0) ? 5 : 14);
      for (int k = 0; k < fail_count; k++) begin
        fail_t fail;
        // Repeat the fail ahead now and then, as the march's reads do
        if ((k > 0) && ($urandom_range(4) == 0)) fail = fails[k-1];
        else fail = draw_fail(row_span, io_pool);
        if (fail.bits == '0) fail.bits[0] = 1'b1;
        fails.push_back(fail);
      end
      run_memory($sformatf("memory %0d", memory), 2 - $urandom_range(2) / 2,
                 2 - $urandom_range(2) / 2, fails,
                 ($urandom_range(3) == 0) ? 30 : 0);
      if (!cover_unrepairable) repairable++;
      if ((memory + 1) % 500 == 0) begin
        $display("%0d memories, %0d repairable, %0d checks, %0d errors", memory + 1, repairable,
                 checks, errors);
      end
    end
  endtask

  // Directed fail sequences on consecutive cycles
  task automatic directed_memories();
    fail_t fails[$];
    fail_t fail;

    // A column becomes must-repair, and the next fail carries it
    fails.delete();
    for (int k = 0; k < 3; k++) begin
      fail.row = k;
      fail.bits = '0;
      fail.bits[5] = 1'b1;
      fails.push_back(fail);
    end
    fail.row = 7;
    fail.bits = '0;
    fail.bits[5] = 1'b1;
    fail.bits[9] = 1'b1;
    fails.push_back(fail);
    run_memory("must-repair column forwarded", 2, 2, fails, 0);

    // A row becomes must-repair, and the next fail hits it
    fails.delete();
    fail.row = 3;
    fail.bits = '0;
    fail.bits[1] = 1'b1;
    fail.bits[2] = 1'b1;
    fail.bits[4] = 1'b1;
    fails.push_back(fail);
    fail.bits = '0;
    fail.bits[8] = 1'b1;
    fails.push_back(fail);
    fail.row = 4;
    fails.push_back(fail);
    run_memory("must-repair row forwarded", 2, 2, fails, 0);

    // A new entry, then the same row with a second column, then a third
    fails.delete();
    fail.row = 6;
    fail.bits = '0;
    fail.bits[10] = 1'b1;
    fails.push_back(fail);
    fail.bits = '0;
    fail.bits[11] = 1'b1;
    fails.push_back(fail);
    fail.bits = '0;
    fail.bits[10] = 1'b1;
    fails.push_back(fail);
    fail.bits = '0;
    fail.bits[12] = 1'b1;
    fails.push_back(fail);
    run_memory("entry columns forwarded", 2, 2, fails, 0);

    // Nine rows on consecutive cycles overflow the CAM
    fails.delete();
    for (int k = 0; k < 9; k++) begin
      fail.row = k;
      fail.bits = '0;
      fail.bits[k] = 1'b1;
      fails.push_back(fail);
    end
    run_memory("overflow", 2, 2, fails, 0);

    // Six columns in one fail
    fails.delete();
    fail.row = 2;
    fail.bits = '0;
    for (int k = 0; k < 6; k++) fail.bits[3*k+1] = 1'b1;
    fails.push_back(fail);
    run_memory("six columns", 1, 2, fails, 0);
    $display("directed memories: done, %0d checks", checks);
  endtask

  // Reset with fails in flight, then a memory started in the first cycle after it
  task automatic reset_mid_stream();
    fail_t fails[$];
    fail_t fail;
    #1 clear = 1'b1;
    free_rows = 2'd2;
    free_cols = 2'd2;
    @(posedge clk);
    #1 clear = 1'b0;
    for (int k = 0; k < 3; k++) begin
      fail_valid = 1'b1;
      fail_row = ROW_W'(k);
      fail_bits = '0;
      fail_bits[k] = 1'b1;
      @(posedge clk);
      #1;
    end
    rst_n = 1'b0;
    fail_valid = 1'b0;
    #1;
    check(!cam_busy && !cover_done && (cam_entry_valid == '0) && !cam_unrepairable,
          "CAM not idle in reset");
    @(posedge clk);
    #1 rst_n = 1'b1;
    fail.row = 1;
    fail.bits = '0;
    fail.bits[3] = 1'b1;
    fails.push_back(fail);
    run_memory("after reset", 1, 1, fails, 0);
    $display("reset with fails in flight: done");
  endtask

  initial begin
    int unsigned seed;
    cycle = 0;
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    free_rows = '0;
    free_cols = '0;
    fail_valid = 1'b0;
    fail_row = '0;
    fail_bits = '0;
    cover_start = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    directed_memories();
    random_memories(MEMORIES);
    reset_mid_stream();

    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
