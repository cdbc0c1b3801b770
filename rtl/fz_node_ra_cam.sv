// Redundancy analysis fail CAM and must-repair lists

module fz_node_ra_cam
  import fz_pkg::*;
#(
    parameter  int unsigned ROW_W   = 12,
    parameter  int unsigned DATA_W  = 72,
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned COL_W   = $clog2(DATA_W),
    localparam int unsigned SPARES  = 2,
    localparam int unsigned PICKS   = 4
) (
    input logic clk,
    input logic rst_n,

    // Memory start with its free spares
    input logic       engine_ra_clear,
    input logic [1:0] engine_ra_free_rows,
    input logic [1:0] engine_ra_free_cols,

    // Fails from the compare stage
    input logic              compare_ra_fail_valid,
    input logic [ ROW_W-1:0] compare_ra_fail_row,
    input logic [DATA_W-1:0] compare_ra_fail_bits,

    // State for the cover
    output logic [ENTRIES-1:0]                        cam_entry_valid,
    output logic [ENTRIES-1:0][ ROW_W-1:0]            cam_entry_row,
    output logic [ENTRIES-1:0][SPARES-1:0]            cam_entry_col_valid,
    output logic [ENTRIES-1:0][SPARES-1:0][COL_W-1:0] cam_entry_col,
    output logic [        1:0]                        cam_must_row_count,
    output logic [ SPARES-1:0][ ROW_W-1:0]            cam_must_row,
    output logic [        1:0]                        cam_must_col_count,
    output logic [ SPARES-1:0][ COL_W-1:0]            cam_must_col,
    output logic [        1:0]                        cam_free_rows,
    output logic [        1:0]                        cam_free_cols,
    output logic                                      cam_unrepairable,
    output logic                                      cam_busy
);

  // Tell whether a count of set bits reaches a bound of up to three, with a
  // tree of threshold flags, to keep the count off an adder chain
  localparam int unsigned TREE_W = 1 << $clog2(ENTRIES);

  function automatic logic at_least(input logic [ENTRIES-1:0] bits, input logic [1:0] bound);
    logic [TREE_W-1:0] one;
    logic [TREE_W-1:0] two;
    logic [TREE_W-1:0] three;
    one   = TREE_W'(bits);
    two   = '0;
    three = '0;
    for (int span = 1; span < TREE_W; span = span * 2) begin
      for (int low = 0; low < TREE_W; low = low + 2 * span) begin
        three[low] = three[low] | three[low+span] | (two[low] & one[low+span])
                   | (one[low] & two[low+span]);
        two[low] = two[low] | two[low+span] | (one[low] & one[low+span]);
        one[low] = one[low] | one[low+span];
      end
    end
    case (bound)
      2'd0: return 1'b1;
      2'd1: return one[0];
      2'd2: return two[0];
      default: return three[0];
    endcase
  endfunction

  // Index of a one-hot vector
  function automatic logic [COL_W-1:0] one_hot_index(input logic [DATA_W-1:0] one_hot);
    logic [COL_W-1:0] index;
    index = '0;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (one_hot[bit_index]) begin
        index = index | COL_W'(bit_index);
      end
    end
    return index;
  endfunction

  // Extract stage
  logic                                                   pick_valid_q;
  logic            [  ROW_W-1:0]                          pick_row_q;
  logic            [  PICKS-1:0]                          pick_found_q;
  logic            [  PICKS-1:0][  COL_W-1:0]             pick_index_q;
  logic                                                   pick_more_q;

  // Match stage
  logic                                                   apply_valid_q;
  logic            [  ROW_W-1:0]                          apply_row_q;
  logic            [  PICKS-1:0][  COL_W-1:0]             apply_index_q;
  logic            [  PICKS-1:0]                          apply_kept_q;
  logic                                                   apply_more_q;
  logic                                                   apply_row_is_must_q;
  logic            [ENTRIES-1:0]                          apply_row_same_q;
  logic            [  PICKS-1:0][ENTRIES-1:0][SPARES-1:0] apply_slot_same_q;
  logic                                                   apply_prev_row_same_q;
  logic            [  PICKS-1:0][  PICKS-1:0]             apply_prev_pick_same_q;

  // Writes of the fail applied in the cycle before
  logic            [ENTRIES-1:0]                          written_row_q;
  logic            [ENTRIES-1:0][ SPARES-1:0][ PICKS-1:0] written_slot_pick_q;
  logic                                                   written_must_row_q;
  logic            [  PICKS-1:0]                          written_must_pick_q;

  // CAM state
  logic            [ENTRIES-1:0]                          entry_valid_q;
  logic            [ENTRIES-1:0][  ROW_W-1:0]             entry_row_q;
  logic            [ENTRIES-1:0][ SPARES-1:0]             entry_col_valid_q;
  logic            [ENTRIES-1:0][ SPARES-1:0][ COL_W-1:0] entry_col_q;
  logic            [        1:0]                          must_row_count_q;
  logic            [ SPARES-1:0][  ROW_W-1:0]             must_row_q;
  logic            [        1:0]                          must_col_count_q;
  logic            [ SPARES-1:0][  COL_W-1:0]             must_col_q;
  logic            [        1:0]                          free_rows_q;
  logic            [        1:0]                          free_cols_q;
  logic                                                   unrepairable_q;

  // Take the four lowest failing columns
  // Only the flags below the fail's width are read
  /* verilator lint_off UNUSEDSIGNAL */
  fz_count_below_t                                        fail_below;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [  PICKS-1:0][ DATA_W-1:0]             pick_bit;
  logic                                                   pick_more;

  always_comb begin
    fail_below = count_below(MEM_DATA_W'(compare_ra_fail_bits));
    pick_bit[0] = compare_ra_fail_bits & ~fail_below.one[DATA_W-1:0];
    pick_bit[1] = compare_ra_fail_bits & fail_below.one[DATA_W-1:0] & ~fail_below.two[DATA_W-1:0];
    pick_bit[2] = compare_ra_fail_bits & fail_below.two[DATA_W-1:0] & ~fail_below.three[DATA_W-1:0];
    pick_bit[3] = compare_ra_fail_bits & fail_below.three[DATA_W-1:0] & ~fail_below.four[DATA_W-1:0];
    pick_more = |(compare_ra_fail_bits & fail_below.four[DATA_W-1:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      apply_valid_q <= 1'b0;
    end else begin
      pick_valid_q  <= compare_ra_fail_valid && !engine_ra_clear;
      apply_valid_q <= pick_valid_q && !engine_ra_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_row_q   <= '0;
      pick_found_q <= '0;
      pick_index_q <= '0;
      pick_more_q  <= 1'b0;
    end else if (compare_ra_fail_valid) begin
      pick_row_q  <= compare_ra_fail_row;
      pick_more_q <= pick_more;
      for (int pick = 0; pick < PICKS; pick++) begin
        pick_found_q[pick] <= |pick_bit[pick];
        pick_index_q[pick] <= one_hot_index(pick_bit[pick]);
      end
    end
  end

  // Compare the fail with the CAM state and with the fail ahead of it
  // The fail ahead is applied in this cycle, so its writes are missing from
  // the state read here. Its row and columns are compared too, and the apply
  // stage corrects the results with the writes it records.
  logic                                        match_row_is_must;
  logic [  PICKS-1:0]                          match_kept;
  logic [ENTRIES-1:0]                          match_row_same;
  logic [  PICKS-1:0][ENTRIES-1:0][SPARES-1:0] match_slot_same;
  logic [  PICKS-1:0][  PICKS-1:0]             match_prev_pick_same;

  always_comb begin
    match_row_is_must = 1'b0;
    for (int slot = 0; slot < SPARES; slot++) begin
      if ((2'(slot) < must_row_count_q) && (must_row_q[slot] == pick_row_q)) begin
        match_row_is_must = 1'b1;
      end
    end
    for (int pick = 0; pick < PICKS; pick++) begin
      match_kept[pick] = pick_found_q[pick];
      for (int slot = 0; slot < SPARES; slot++) begin
        if ((2'(slot) < must_col_count_q) && (must_col_q[slot] == pick_index_q[pick])) begin
          match_kept[pick] = 1'b0;
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int slot = 0; slot < SPARES; slot++) begin
          match_slot_same[pick][entry][slot] = (entry_col_q[entry][slot] == pick_index_q[pick]);
        end
      end
      for (int ahead = 0; ahead < PICKS; ahead++) begin
        match_prev_pick_same[pick][ahead] = (pick_index_q[pick] == apply_index_q[ahead]);
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      match_row_same[entry] = (entry_row_q[entry] == pick_row_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_row_q <= '0;
      apply_index_q <= '0;
      apply_kept_q <= '0;
      apply_more_q <= 1'b0;
      apply_row_is_must_q <= 1'b0;
      apply_row_same_q <= '0;
      apply_slot_same_q <= '0;
      apply_prev_row_same_q <= 1'b0;
      apply_prev_pick_same_q <= '0;
    end else if (pick_valid_q) begin
      apply_row_q <= pick_row_q;
      apply_index_q <= pick_index_q;
      apply_kept_q <= match_kept;
      apply_more_q <= pick_more_q;
      apply_row_is_must_q <= match_row_is_must;
      apply_row_same_q <= match_row_same;
      apply_slot_same_q <= match_slot_same;
      apply_prev_row_same_q <= (pick_row_q == apply_row_q);
      apply_prev_pick_same_q <= match_prev_pick_same;
    end
  end

  // Add the writes of the fail ahead to the match results
  logic                                        row_is_must;
  logic [  PICKS-1:0]                          pick_kept;
  logic [ENTRIES-1:0]                          row_same;
  logic [  PICKS-1:0][ENTRIES-1:0][SPARES-1:0] pick_slot_same;

  always_comb begin
    row_is_must = apply_row_is_must_q || (written_must_row_q && apply_prev_row_same_q);
    for (int pick = 0; pick < PICKS; pick++) begin
      pick_kept[pick] = apply_kept_q[pick] &&
          !(|(written_must_pick_q & apply_prev_pick_same_q[pick]));
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int slot = 0; slot < SPARES; slot++) begin
          if (written_slot_pick_q[entry][slot] != '0) begin
            pick_slot_same[pick][entry][slot] =
                |(written_slot_pick_q[entry][slot] & apply_prev_pick_same_q[pick]);
          end else begin
            pick_slot_same[pick][entry][slot] = apply_slot_same_q[pick][entry][slot];
          end
        end
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      row_same[entry] = written_row_q[entry] ? apply_prev_row_same_q : apply_row_same_q[entry];
    end
  end

  // Keep the first two columns left, with flags in place of a count
  logic                  kept_one;
  logic                  kept_two;
  logic                  kept_three;
  logic                  any_kept;
  logic                  too_many;
  logic [1:0][COL_W-1:0] fail_col;
  logic [1:0][PICKS-1:0] fail_pick;

  always_comb begin
    kept_one   = 1'b0;
    kept_two   = 1'b0;
    kept_three = 1'b0;
    fail_pick  = '0;
    for (int pick = 0; pick < PICKS; pick++) begin
      fail_pick[0][pick] = pick_kept[pick] && !kept_one;
      fail_pick[1][pick] = pick_kept[pick] && kept_one && !kept_two;
      kept_three = kept_three || (pick_kept[pick] && kept_two);
      kept_two = kept_two || (pick_kept[pick] && kept_one);
      kept_one = kept_one || pick_kept[pick];
    end

    fail_col = '0;
    for (int index = 0; index < 2; index++) begin
      for (int pick = 0; pick < PICKS; pick++) begin
        if (fail_pick[index][pick]) begin
          fail_col[index] = fail_col[index] | apply_index_q[pick];
        end
      end
    end
    any_kept = apply_more_q || kept_one;
    too_many = apply_more_q || kept_three;
  end

  // Look up the row
  logic [ENTRIES-1:0] entry_hit;
  logic               hit;
  logic [ SPARES-1:0] hit_col_valid;
  logic [ENTRIES-1:0] free_one_hot;
  logic               any_free;

  always_comb begin
    hit = 1'b0;
    hit_col_valid = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_hit[entry] = entry_valid_q[entry] && row_same[entry];
      if (entry_hit[entry]) begin
        hit = 1'b1;
        hit_col_valid = hit_col_valid | entry_col_valid_q[entry];
      end
    end

    any_free = 1'b0;
    free_one_hot = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (!entry_valid_q[entry]) begin
        any_free = 1'b1;
        free_one_hot = '0;
        free_one_hot[entry] = 1'b1;
      end
    end
  end

  // Find the entries that hold each pick
  // Each pick's flags are worked out on their own and the fail's picks select
  // them at the end, so the kept-column chain and the entry search run side by
  // side. The entries other than the target are the valid ones that miss the
  // row, because a free target is never valid.
  logic [ENTRIES-1:0]              target_one_hot;
  logic [  PICKS-1:0][ENTRIES-1:0] pick_held;
  logic [  PICKS-1:0]              pick_in_hit;
  logic [  PICKS-1:0][ENTRIES-1:0] pick_other_entry;
  logic [  PICKS-1:0]              pick_must;

  always_comb begin
    target_one_hot = hit ? entry_hit : free_one_hot;
    for (int pick = 0; pick < PICKS; pick++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        pick_held[pick][entry] = |(entry_col_valid_q[entry] & pick_slot_same[pick][entry]);
        pick_other_entry[pick][entry] = entry_valid_q[entry] && !entry_hit[entry] &&
                                        pick_held[pick][entry];
      end
      pick_in_hit[pick] = |(entry_hit & pick_held[pick]);
      pick_must[pick]   = !pick_in_hit[pick] && at_least(pick_other_entry[pick], free_rows_q);
    end
  end

  // Union of the entry's columns with the new ones
  // Compare each outcome of the sums beforehand, for the new and must-repair
  // columns to select
  logic [1:0] col_is_new;
  logic [1:0] col_must;
  logic [1:0] old_count;
  logic [2:0] union_over_with;
  logic [2:0] must_fit_with;
  logic       union_over;
  logic       must_fit;

  always_comb begin
    old_count = 2'(hit_col_valid[0]) + 2'(hit_col_valid[1]);
    for (int added = 0; added < 3; added++) begin
      union_over_with[added] = (3'(old_count) + 3'(added)) > 3'(free_cols_q);
      must_fit_with[added]   = (3'(must_col_count_q) + 3'(added)) <= 3'(free_cols_q);
    end
    for (int index = 0; index < 2; index++) begin
      col_is_new[index] = |(fail_pick[index] & ~pick_in_hit);
      col_must[index]   = |(fail_pick[index] & pick_must);
    end
    union_over = too_many || ((col_is_new[0] && col_is_new[1]) ? union_over_with[2] :
                              (col_is_new[0] || col_is_new[1]) ? union_over_with[1] :
                                                                  union_over_with[0]);
    must_fit = (col_must[0] && col_must[1]) ? must_fit_with[2] :
               (col_must[0] || col_must[1]) ? must_fit_with[1] : must_fit_with[0];
  end

  // Place the new columns in the target's open slots
  // The column values are written whether or not the fail is placed, because
  // a slot that stays open is never read. This keeps the wide value registers
  // off the placement decision.
  logic [  PICKS-1:0]                        first_new_pick;
  logic [  PICKS-1:0]                        second_new_pick;
  logic [ SPARES-1:0]                        target_open;
  logic [ENTRIES-1:0][SPARES-1:0][PICKS-1:0] slot_pick;
  logic [ENTRIES-1:0][SPARES-1:0][COL_W-1:0] slot_col;

  always_comb begin
    first_new_pick = col_is_new[0] ? fail_pick[0] : col_is_new[1] ? fail_pick[1] : '0;
    second_new_pick = (col_is_new[0] && col_is_new[1]) ? fail_pick[1] : '0;
    slot_pick = '0;
    slot_col = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      target_open = hit ? ~entry_col_valid_q[entry] : '1;
      if (target_one_hot[entry]) begin
        if (target_open[0]) begin
          slot_pick[entry][0] = first_new_pick;
          slot_pick[entry][1] = target_open[1] ? second_new_pick : '0;
        end else begin
          slot_pick[entry][1] = target_open[1] ? first_new_pick : '0;
        end
      end
      for (int slot = 0; slot < SPARES; slot++) begin
        for (int pick = 0; pick < PICKS; pick++) begin
          if (slot_pick[entry][slot][pick]) begin
            slot_col[entry][slot] = slot_col[entry][slot] | apply_index_q[pick];
          end
        end
      end
    end
  end

  // Apply the fail
  logic                           fail_apply;
  logic                           make_must_row;
  logic                           place_entry;
  logic                           place_done;
  logic                           must_row_added;
  logic                           set_unrepairable;
  logic [  PICKS-1:0]             must_pick;
  logic [ENTRIES-1:0][SPARES-1:0] slot_removed;
  logic [ENTRIES-1:0][SPARES-1:0] placed_col_valid;
  logic [ENTRIES-1:0]             placed_valid;
  logic [ENTRIES-1:0]             entry_valid_next;
  logic [ENTRIES-1:0][SPARES-1:0] entry_col_valid_next;
  logic [        1:0]             must_row_count_next;
  logic [        1:0]             must_col_count_next;
  logic [ SPARES-1:0][ COL_W-1:0] must_col_next;

  always_comb begin
    fail_apply = apply_valid_q && !unrepairable_q && !row_is_must && any_kept;
    make_must_row = fail_apply && union_over;
    place_entry = fail_apply && !union_over;
    must_row_added = make_must_row && (must_row_count_q < free_rows_q);
    place_done = place_entry && (hit || any_free) && must_fit;
    set_unrepairable = (make_must_row && !must_row_added) || (place_entry && !place_done);

    // Take must-repair columns out of every entry. A slot written by this fail
    // holds its own pick, and the two new columns always differ.
    must_pick = (col_must[0] ? fail_pick[0] : '0) | (col_must[1] ? fail_pick[1] : '0);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int slot = 0; slot < SPARES; slot++) begin
        if (slot_pick[entry][slot] != '0) begin
          slot_removed[entry][slot] = |(slot_pick[entry][slot] & must_pick);
        end else begin
          slot_removed[entry][slot] = 1'b0;
          for (int pick = 0; pick < PICKS; pick++) begin
            slot_removed[entry][slot] |= must_pick[pick] && pick_slot_same[pick][entry][slot];
          end
        end
      end
    end

    // Place the fail, freeing an entry left without columns
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int slot = 0; slot < SPARES; slot++) begin
        placed_col_valid[entry][slot] =
            ((entry_col_valid_q[entry][slot] && (hit || !target_one_hot[entry])) ||
             (slot_pick[entry][slot] != '0)) && !slot_removed[entry][slot];
      end
      placed_valid[entry] = (entry_valid_q[entry] || target_one_hot[entry]) &&
                            (placed_col_valid[entry] != '0);
    end

    entry_valid_next = entry_valid_q;
    entry_col_valid_next = entry_col_valid_q;
    must_row_count_next = must_row_count_q;
    must_col_count_next = must_col_count_q;
    must_col_next = must_col_q;

    // Make the row must-repair
    if (must_row_added) begin
      must_row_count_next = must_row_count_q + 1'b1;
      entry_valid_next = entry_valid_q & ~entry_hit;
    end

    // Write the entry and the must-repair columns
    if (place_done) begin
      entry_valid_next = placed_valid;
      entry_col_valid_next = placed_col_valid;
      if (col_must[0]) begin
        must_col_next[must_col_count_q[0]] = fail_col[0];
      end
      if (col_must[1]) begin
        must_col_next[must_col_count_q[0]^col_must[0]] = fail_col[1];
      end
      must_col_count_next = must_col_count_q + 2'(col_must[0]) + 2'(col_must[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_col_valid_q <= '0;
      must_row_count_q <= '0;
      must_col_count_q <= '0;
      must_col_q <= '0;
      free_rows_q <= '0;
      free_cols_q <= '0;
      unrepairable_q <= 1'b0;
    end else if (engine_ra_clear) begin
      entry_valid_q <= '0;
      must_row_count_q <= '0;
      must_col_count_q <= '0;
      free_rows_q <= engine_ra_free_rows;
      free_cols_q <= engine_ra_free_cols;
      unrepairable_q <= 1'b0;
    end else if (apply_valid_q) begin
      entry_valid_q <= entry_valid_next;
      entry_col_valid_q <= entry_col_valid_next;
      must_row_count_q <= must_row_count_next;
      must_col_count_q <= must_col_count_next;
      must_col_q <= must_col_next;
      unrepairable_q <= unrepairable_q || set_unrepairable;
    end
  end

  // Write the row into the lowest free entry and a must-repair row slot past
  // the count on every fail. Either is read only once its valid flag or the
  // count covers it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_row_q <= '0;
      entry_col_q <= '0;
      must_row_q  <= '0;
    end else if (apply_valid_q) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (free_one_hot[entry]) begin
          entry_row_q[entry] <= apply_row_q;
        end
        for (int slot = 0; slot < SPARES; slot++) begin
          if (slot_pick[entry][slot] != '0) begin
            entry_col_q[entry][slot] <= slot_col[entry][slot];
          end
        end
      end
      if (must_row_count_q != 2'd2) begin
        must_row_q[must_row_count_q[0]] <= apply_row_q;
      end
    end
  end

  // Record the writes for the fail behind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_row_q <= '0;
      written_slot_pick_q <= '0;
      written_must_row_q <= 1'b0;
      written_must_pick_q <= '0;
    end else if (apply_valid_q && !engine_ra_clear) begin
      written_row_q <= free_one_hot;
      written_slot_pick_q <= slot_pick;
      written_must_row_q <= must_row_added;
      written_must_pick_q <= place_done ? must_pick : '0;
    end else begin
      written_row_q <= '0;
      written_slot_pick_q <= '0;
      written_must_row_q <= 1'b0;
      written_must_pick_q <= '0;
    end
  end

  assign cam_entry_valid = entry_valid_q;
  assign cam_entry_row = entry_row_q;
  assign cam_entry_col_valid = entry_col_valid_q;
  assign cam_entry_col = entry_col_q;
  assign cam_must_row_count = must_row_count_q;
  assign cam_must_row = must_row_q;
  assign cam_must_col_count = must_col_count_q;
  assign cam_must_col = must_col_q;
  assign cam_free_rows = free_rows_q;
  assign cam_free_cols = free_cols_q;
  assign cam_unrepairable = unrepairable_q;
  assign cam_busy = compare_ra_fail_valid || pick_valid_q || apply_valid_q;

endmodule
