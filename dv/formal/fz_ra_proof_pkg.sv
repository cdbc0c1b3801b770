// Redundancy analysis proof sizes and checks

package fz_ra_proof_pkg;

  localparam int unsigned ROW_W = 2;
  localparam int unsigned DATA_W = 5;
  localparam int unsigned ENTRIES = 8;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned COL_W = $clog2(DATA_W);
  localparam int unsigned FIELD_W = $clog2(DATA_W + 1);

  typedef logic [ROWS-1:0][DATA_W-1:0] fail_map_t;

  // CAM state as the cover reads it
  typedef struct packed {
    logic [ENTRIES-1:0]                 entry_valid;
    logic [ENTRIES-1:0][ROW_W-1:0]      entry_row;
    logic [ENTRIES-1:0][1:0]            entry_col_valid;
    logic [ENTRIES-1:0][1:0][COL_W-1:0] entry_col;
    logic [1:0]                         must_row_count;
    logic [1:0][ROW_W-1:0]              must_row;
    logic [1:0]                         must_col_count;
    logic [1:0][COL_W-1:0]              must_col;
    logic [1:0]                         free_rows;
    logic [1:0]                         free_cols;
    logic                               unrepairable;
  } cam_state_t;

  // Spare rows and columns that cover every fail, within the free spares
  function automatic logic covers(input fail_map_t fail_map, input logic [1:0] free_rows,
                                  input logic [1:0] free_cols, input logic [ROWS-1:0] rows,
                                  input logic [DATA_W-1:0] cols);
    logic result;
    result = ($countones(rows) <= free_rows) && ($countones(cols) <= free_cols);
    for (int row = 0; row < ROWS; row++) begin
      if (!rows[row] && ((fail_map[row] & ~cols) != '0)) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic logic [ROWS-1:0] must_rows(input cam_state_t cam);
    logic [ROWS-1:0] rows;
    rows = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (2'(slot) < cam.must_row_count) begin
        rows[cam.must_row[slot]] = 1'b1;
      end
    end
    return rows;
  endfunction

  function automatic logic [DATA_W-1:0] must_cols(input cam_state_t cam);
    logic [DATA_W-1:0] cols;
    cols = '0;
    for (int slot = 0; slot < 2; slot++) begin
      for (int col = 0; col < DATA_W; col++) begin
        if ((2'(slot) < cam.must_col_count) && (cam.must_col[slot] == COL_W'(col))) begin
          cols[col] = 1'b1;
        end
      end
    end
    return cols;
  endfunction

  // Fails held in the entries
  function automatic fail_map_t entry_map(input cam_state_t cam);
    fail_map_t map;
    map = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int slot = 0; slot < 2; slot++) begin
        for (int col = 0; col < DATA_W; col++) begin
          if (cam.entry_valid[entry] && cam.entry_col_valid[entry][slot] &&
              (cam.entry_col[entry][slot] == COL_W'(col))) begin
            map[cam.entry_row[entry]][col] = 1'b1;
          end
        end
      end
    end
    return map;
  endfunction

  // Unless the memory is marked unrepairable, the entries hold exactly the fails outside the
  // must-repair rows and columns, each entry holds one row with one or two distinct columns,
  // and the must-repair lists are distinct and within the free spares. Entries are taken
  // lowest first and hold distinct rows, so no more entries than rows are ever valid.
  function automatic logic state_ok(input cam_state_t cam, input fail_map_t fail_map,
                                    input logic [1:0] free_rows, input logic [1:0] free_cols);
    logic            result;
    logic [ROWS-1:0] row_set;
    logic [DATA_W-1:0] col_set;
    fail_map_t       held;
    row_set = must_rows(cam);
    col_set = must_cols(cam);
    held = entry_map(cam);
    result = (cam.free_rows == free_rows) && (cam.free_cols == free_cols);
    if (!cam.unrepairable) begin
      result = result && (cam.must_row_count <= free_rows) && (cam.must_col_count <= free_cols);
      if ((cam.must_row_count == 2'd2) && (cam.must_row[0] == cam.must_row[1])) begin
        result = 1'b0;
      end
      if ((cam.must_col_count == 2'd2) && (cam.must_col[0] == cam.must_col[1])) begin
        result = 1'b0;
      end
      for (int slot = 0; slot < 2; slot++) begin
        if ((2'(slot) < cam.must_col_count) && (32'(cam.must_col[slot]) >= DATA_W)) begin
          result = 1'b0;
        end
      end
      for (int row = 0; row < ROWS; row++) begin
        for (int col = 0; col < DATA_W; col++) begin
          if (held[row][col] && (row_set[row] || col_set[col])) begin
            result = 1'b0;
          end
          if (!row_set[row] && !col_set[col] && (held[row][col] != fail_map[row][col])) begin
            result = 1'b0;
          end
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (cam.entry_valid[entry]) begin
          if (entry >= ROWS) begin
            result = 1'b0;
          end
          if (cam.entry_col_valid[entry] == '0) begin
            result = 1'b0;
          end
          for (int slot = 0; slot < 2; slot++) begin
            if (cam.entry_col_valid[entry][slot] && (32'(cam.entry_col[entry][slot]) >= DATA_W)) begin
              result = 1'b0;
            end
          end
          if ((cam.entry_col_valid[entry] == 2'b11) &&
              (cam.entry_col[entry][0] == cam.entry_col[entry][1])) begin
            result = 1'b0;
          end
          for (int other = entry + 1; other < ENTRIES; other++) begin
            if (cam.entry_valid[other] && (cam.entry_row[other] == cam.entry_row[entry])) begin
              result = 1'b0;
            end
          end
        end
      end
    end
    return result;
  endfunction

  // A cover of the fail map holds every must-repair row and column, and a memory marked
  // unrepairable has no cover
  function automatic logic cover_ok(input cam_state_t cam, input fail_map_t fail_map,
                                    input logic [1:0] free_rows, input logic [1:0] free_cols,
                                    input logic [ROWS-1:0] rows, input logic [DATA_W-1:0] cols);
    if (!covers(fail_map, free_rows, free_cols, rows, cols)) begin
      return 1'b1;
    end
    return !cam.unrepairable && ((must_rows(cam) & ~rows) == '0) &&
           ((must_cols(cam) & ~cols) == '0);
  endfunction

endpackage
