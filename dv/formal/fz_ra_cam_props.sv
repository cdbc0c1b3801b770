// Redundancy analysis CAM properties

`ifndef SYNTHESIS
`ifndef FORMAL

module fz_ra_cam_props #(
  parameter int unsigned ROW_W = 12,
  parameter int unsigned DATA_W = 72,
  parameter int unsigned ENTRIES = 8,
  localparam int unsigned COL_W = $clog2(DATA_W),
  localparam int unsigned PICKS = 4
) (
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   engine_ra_clear,
  input logic [1:0]                             engine_ra_free_rows,
  input logic [1:0]                             engine_ra_free_cols,
  input logic                                   compare_ra_fail_valid,
  input logic [ROW_W-1:0]                       compare_ra_fail_row,
  input logic [DATA_W-1:0]                      compare_ra_fail_bits,
  input logic [ENTRIES-1:0]                     entry_valid_q,
  input logic [ENTRIES-1:0][ROW_W-1:0]          entry_row_q,
  input logic [ENTRIES-1:0][1:0]                entry_col_valid_q,
  input logic [ENTRIES-1:0][1:0][COL_W-1:0]     entry_col_q,
  input logic [1:0]                             must_row_count_q,
  input logic [1:0][ROW_W-1:0]                  must_row_q,
  input logic [1:0]                             must_col_count_q,
  input logic [1:0][COL_W-1:0]                  must_col_q,
  input logic [1:0]                             free_rows_q,
  input logic [1:0]                             free_cols_q,
  input logic                                   unrepairable_q,
  input logic                                   pick_valid_q,
  input logic [ROW_W-1:0]                       pick_row_q,
  input logic [PICKS-1:0]                       pick_found_q,
  input logic [PICKS-1:0][COL_W-1:0]            pick_index_q,
  input logic                                   pick_more_q,
  input logic                                   apply_valid_q,
  input logic [ROW_W-1:0]                       apply_row_q,
  input logic [PICKS-1:0][COL_W-1:0]            apply_index_q,
  input logic                                   apply_more_q,
  input logic                                   row_is_must,
  input logic [PICKS-1:0]                       pick_kept,
  input logic [ENTRIES-1:0]                     row_same,
  input logic [PICKS-1:0][ENTRIES-1:0][1:0]     pick_slot_same
);

  logic                     cleared_q;
  logic [1:0]               stage_valid_q;
  logic [1:0][ROW_W-1:0]    stage_row_q;
  logic [1:0][DATA_W-1:0]   stage_bits_q;
  logic [1:0]               spare_rows_q;
  logic [1:0]               spare_cols_q;
  logic [DATA_W-1:0]        fail_map[int unsigned];
  bit                       state_ok;
  bit                       pick_current;
  bit                       apply_current;

  // Follow each fail through the two CAM stages and add it to the map when it is applied
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
      stage_valid_q <= '0;
      fail_map.delete();
    end else begin
      stage_valid_q <= {stage_valid_q[0] && !engine_ra_clear,
                        compare_ra_fail_valid && !engine_ra_clear};
      stage_row_q <= {stage_row_q[0], compare_ra_fail_row};
      stage_bits_q <= {stage_bits_q[0], compare_ra_fail_bits};
      if (engine_ra_clear) begin
        cleared_q <= 1'b1;
        spare_rows_q <= engine_ra_free_rows;
        spare_cols_q <= engine_ra_free_cols;
        fail_map.delete();
      end else if (stage_valid_q[1]) begin
        if (fail_map.exists(int'(stage_row_q[1]))) begin
          fail_map[int'(stage_row_q[1])] = fail_map[int'(stage_row_q[1])] | stage_bits_q[1];
        end else begin
          fail_map[int'(stage_row_q[1])] = stage_bits_q[1];
        end
      end
    end
  end

  // Lowest four failing columns of a fail
  function automatic void picks_of(input logic [DATA_W-1:0] bits, output logic [PICKS-1:0] found,
                                   output logic [PICKS-1:0][COL_W-1:0] index, output logic more);
    int unsigned seen;
    seen = 0;
    found = '0;
    index = '0;
    more = 1'b0;
    for (int col = 0; col < DATA_W; col++) begin
      if (bits[col]) begin
        if (seen < PICKS) begin
          found[seen] = 1'b1;
          index[seen] = COL_W'(col);
        end else begin
          more = 1'b1;
        end
        seen++;
      end
    end
  endfunction

  function automatic bit is_must_row(input logic [ROW_W-1:0] row);
    for (int slot = 0; slot < 2; slot++) begin
      if ((2'(slot) < must_row_count_q) && (must_row_q[slot] == row)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_must_col(input logic [COL_W-1:0] col);
    for (int slot = 0; slot < 2; slot++) begin
      if ((2'(slot) < must_col_count_q) && (must_col_q[slot] == col)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Evaluate the properties on the state after each clock edge
  always @(negedge clk) begin
    logic [PICKS-1:0]            found;
    logic [PICKS-1:0][COL_W-1:0] index;
    logic                        more;
    logic [DATA_W-1:0]           must_cols;

    must_cols = '0;
    for (int col = 0; col < DATA_W; col++) begin
      if (is_must_col(COL_W'(col))) must_cols[col] = 1'b1;
    end

    // Entries against the map of applied fails
    state_ok = (free_rows_q == spare_rows_q) && (free_cols_q == spare_cols_q);
    if (!unrepairable_q) begin
      state_ok &= (must_row_count_q <= spare_rows_q) && (must_col_count_q <= spare_cols_q);
      if ((must_row_count_q == 2'd2) && (must_row_q[0] == must_row_q[1])) state_ok = 1'b0;
      if ((must_col_count_q == 2'd2) && (must_col_q[0] == must_col_q[1])) state_ok = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (entry_valid_q[entry]) begin
          logic [DATA_W-1:0] held;
          logic [DATA_W-1:0] expected;
          held = '0;
          for (int slot = 0; slot < 2; slot++) begin
            if (entry_col_valid_q[entry][slot]) begin
              if ((32'(entry_col_q[entry][slot]) >= DATA_W) || is_must_col(entry_col_q[entry][slot])) begin
                state_ok = 1'b0;
              end else begin
                held[entry_col_q[entry][slot]] = 1'b1;
              end
            end
          end
          if ((entry_col_valid_q[entry] == '0) || is_must_row(entry_row_q[entry])) state_ok = 1'b0;
          if ((entry_col_valid_q[entry] == 2'b11) &&
              (entry_col_q[entry][0] == entry_col_q[entry][1])) begin
            state_ok = 1'b0;
          end
          for (int other = entry + 1; other < ENTRIES; other++) begin
            if (entry_valid_q[other] && (entry_row_q[other] == entry_row_q[entry])) state_ok = 1'b0;
          end
          expected = fail_map.exists(int'(entry_row_q[entry]))
                   ? (fail_map[int'(entry_row_q[entry])] & ~must_cols) : '0;
          if (held != expected) state_ok = 1'b0;
        end
      end

      // Every fail outside the must-repair rows and columns has an entry
      foreach (fail_map[row]) begin
        bit found_entry;
        found_entry = 1'b0;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (entry_valid_q[entry] && (int'(entry_row_q[entry]) == row)) found_entry = 1'b1;
        end
        if (!is_must_row(ROW_W'(row)) && ((fail_map[row] & ~must_cols) != '0) && !found_entry) begin
          state_ok = 1'b0;
        end
      end
    end

    // Pick stage
    picks_of(stage_bits_q[0], found, index, more);
    pick_current = (pick_valid_q == stage_valid_q[0]);
    if (stage_valid_q[0]) begin
      pick_current &= (pick_row_q == stage_row_q[0]) && (pick_found_q == found) &&
                      (pick_more_q == more);
      for (int pick = 0; pick < PICKS; pick++) begin
        if (found[pick] && (pick_index_q[pick] != index[pick])) pick_current = 1'b0;
      end
    end

    // Apply stage, with the writes of the fail ahead added
    picks_of(stage_bits_q[1], found, index, more);
    apply_current = (apply_valid_q == stage_valid_q[1]);
    if (stage_valid_q[1] && !unrepairable_q) begin
      apply_current &= (apply_row_q == stage_row_q[1]) && (apply_more_q == more) &&
                       (row_is_must == is_must_row(stage_row_q[1]));
      for (int pick = 0; pick < PICKS; pick++) begin
        if (found[pick] && (apply_index_q[pick] != index[pick])) apply_current = 1'b0;
        if (pick_kept[pick] != (found[pick] && !is_must_col(index[pick]))) apply_current = 1'b0;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          for (int slot = 0; slot < 2; slot++) begin
            if (pick_slot_same[pick][entry][slot] != (entry_col_q[entry][slot] == apply_index_q[pick])) begin
              apply_current = 1'b0;
            end
          end
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (row_same[entry] != (entry_row_q[entry] == stage_row_q[1])) apply_current = 1'b0;
      end
    end
  end

  p_state: assert property (@(posedge clk) disable iff (!rst_n) cleared_q |-> state_ok)
  else $error("the CAM state does not stand for the applied fails");
  p_pick: assert property (@(posedge clk) disable iff (!rst_n) pick_current)
  else $error("the pick stage does not hold its fail");
  p_apply: assert property (@(posedge clk) disable iff (!rst_n) apply_current)
  else $error("the apply stage's match results are not current");

endmodule

bind fz_node_ra_cam fz_ra_cam_props #(
  .ROW_W  (ROW_W),
  .DATA_W (DATA_W),
  .ENTRIES(ENTRIES)
) u_ra_cam_props (
  .clk                  (clk),
  .rst_n                (rst_n),
  .engine_ra_clear      (engine_ra_clear),
  .engine_ra_free_rows  (engine_ra_free_rows),
  .engine_ra_free_cols  (engine_ra_free_cols),
  .compare_ra_fail_valid(compare_ra_fail_valid),
  .compare_ra_fail_row  (compare_ra_fail_row),
  .compare_ra_fail_bits (compare_ra_fail_bits),
  .entry_valid_q        (entry_valid_q),
  .entry_row_q          (entry_row_q),
  .entry_col_valid_q    (entry_col_valid_q),
  .entry_col_q          (entry_col_q),
  .must_row_count_q     (must_row_count_q),
  .must_row_q           (must_row_q),
  .must_col_count_q     (must_col_count_q),
  .must_col_q           (must_col_q),
  .free_rows_q          (free_rows_q),
  .free_cols_q          (free_cols_q),
  .unrepairable_q       (unrepairable_q),
  .pick_valid_q         (pick_valid_q),
  .pick_row_q           (pick_row_q),
  .pick_found_q         (pick_found_q),
  .pick_index_q         (pick_index_q),
  .pick_more_q          (pick_more_q),
  .apply_valid_q        (apply_valid_q),
  .apply_row_q          (apply_row_q),
  .apply_index_q        (apply_index_q),
  .apply_more_q         (apply_more_q),
  .row_is_must          (row_is_must),
  .pick_kept            (pick_kept),
  .row_same             (row_same),
  .pick_slot_same       (pick_slot_same)
);

`endif
`endif
