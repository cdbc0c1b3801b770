// Redundancy analysis fail CAM and must-repair lists

module fz_node_ra_cam #(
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

  // Mark the positions with at least one and at least two set bits below
  // them. The counts form a log-depth prefix tree, because a carry chain
  // through the vector, taken twice per stage, did not fit the clock.
  function automatic void count_below(input logic [DATA_W-1:0] bits,
                                      output logic [DATA_W-1:0] one_below,
                                      output logic [DATA_W-1:0] two_below);
    logic [DATA_W-1:0] one;
    logic [DATA_W-1:0] two;
    logic [DATA_W-1:0] one_next;
    logic [DATA_W-1:0] two_next;
    one = bits;
    two = '0;
    for (int span = 1; span < DATA_W; span = span * 2) begin
      one_next = one;
      two_next = two;
      for (int index = span; index < DATA_W; index++) begin
        one_next[index] = one[index] | one[index-span];
        two_next[index] = two[index] | two[index-span] | (one[index] & one[index-span]);
      end
      one = one_next;
      two = two_next;
    end
    one_below = {one[DATA_W-2:0], 1'b0};
    two_below = {two[DATA_W-2:0], 1'b0};
  endfunction

  // Count set bits up to three with a tree of threshold flags, to keep the
  // count off an adder chain
  localparam int unsigned TREE_W = 1 << $clog2(ENTRIES);

  function automatic logic [1:0] count_to_three(input logic [ENTRIES-1:0] bits);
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
    return three[0] ? 2'd3 : two[0] ? 2'd2 : {1'b0, one[0]};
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

  // Extract stage 1
  logic                                      pick1_valid_q;
  logic [  ROW_W-1:0]                        pick1_row_q;
  logic [        1:0]                        pick1_found_q;
  logic [        1:0][ COL_W-1:0]            pick1_index_q;
  logic [ DATA_W-1:0]                        pick1_rest_q;

  // Extract stage 2
  logic                                      pick2_valid_q;
  logic [  ROW_W-1:0]                        pick2_row_q;
  logic [  PICKS-1:0]                        pick2_found_q;
  logic [  PICKS-1:0][ COL_W-1:0]            pick2_index_q;
  logic                                      pick2_more_q;

  // CAM state
  logic [ENTRIES-1:0]                        entry_valid_q;
  logic [ENTRIES-1:0][ ROW_W-1:0]            entry_row_q;
  logic [ENTRIES-1:0][SPARES-1:0]            entry_col_valid_q;
  logic [ENTRIES-1:0][SPARES-1:0][COL_W-1:0] entry_col_q;
  logic [        1:0]                        must_row_count_q;
  logic [ SPARES-1:0][ ROW_W-1:0]            must_row_q;
  logic [        1:0]                        must_col_count_q;
  logic [ SPARES-1:0][ COL_W-1:0]            must_col_q;
  logic [        1:0]                        free_rows_q;
  logic [        1:0]                        free_cols_q;
  logic                                      unrepairable_q;

  logic [ DATA_W-1:0]                        fail_one_below;
  logic [ DATA_W-1:0]                        fail_two_below;
  logic [ DATA_W-1:0]                        rest_one_below;
  logic [ DATA_W-1:0]                        rest_two_below;
  logic [ DATA_W-1:0]                        first_bit;
  logic [ DATA_W-1:0]                        second_bit;
  logic [ DATA_W-1:0]                        third_bit;
  logic [ DATA_W-1:0]                        fourth_bit;

  // Take the two lowest failing columns, then the next two
  always_comb begin
    count_below(compare_ra_fail_bits, fail_one_below, fail_two_below);
    count_below(pick1_rest_q, rest_one_below, rest_two_below);
  end

  assign first_bit  = compare_ra_fail_bits & ~fail_one_below;
  assign second_bit = compare_ra_fail_bits & fail_one_below & ~fail_two_below;
  assign third_bit  = pick1_rest_q & ~rest_one_below;
  assign fourth_bit = pick1_rest_q & rest_one_below & ~rest_two_below;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick1_valid_q <= 1'b0;
      pick2_valid_q <= 1'b0;
    end else begin
      pick1_valid_q <= compare_ra_fail_valid && !engine_ra_clear;
      pick2_valid_q <= pick1_valid_q && !engine_ra_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick1_row_q   <= '0;
      pick1_found_q <= '0;
      pick1_index_q <= '0;
      pick1_rest_q  <= '0;
    end else if (compare_ra_fail_valid) begin
      pick1_row_q      <= compare_ra_fail_row;
      pick1_found_q[0] <= |first_bit;
      pick1_found_q[1] <= |second_bit;
      pick1_index_q[0] <= one_hot_index(first_bit);
      pick1_index_q[1] <= one_hot_index(second_bit);
      pick1_rest_q     <= compare_ra_fail_bits & fail_two_below;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick2_row_q   <= '0;
      pick2_found_q <= '0;
      pick2_index_q <= '0;
      pick2_more_q  <= 1'b0;
    end else if (pick1_valid_q) begin
      pick2_row_q        <= pick1_row_q;
      pick2_found_q[1:0] <= pick1_found_q;
      pick2_found_q[2]   <= |third_bit;
      pick2_found_q[3]   <= |fourth_bit;
      pick2_index_q[0]   <= pick1_index_q[0];
      pick2_index_q[1]   <= pick1_index_q[1];
      pick2_index_q[2]   <= one_hot_index(third_bit);
      pick2_index_q[3]   <= one_hot_index(fourth_bit);
      pick2_more_q       <= |(pick1_rest_q & rest_two_below);
    end
  end

  // Filter the failing columns through the must-repair columns
  logic [PICKS-1:0]            pick_kept;
  logic                        kept_one;
  logic                        kept_two;
  logic                        kept_three;
  logic [      1:0]            new_count_raw;
  logic [      1:0]            fail_col_valid;
  logic [      1:0][COL_W-1:0] fail_col;
  logic [      1:0][PICKS-1:0] fail_pick;
  logic                        row_is_must;

  always_comb begin
    row_is_must = 1'b0;
    for (int slot = 0; slot < SPARES; slot++) begin
      if ((2'(slot) < must_row_count_q) && (must_row_q[slot] == pick2_row_q)) begin
        row_is_must = 1'b1;
      end
    end

    // Keep the first two columns left, with flags in place of a count
    kept_one   = 1'b0;
    kept_two   = 1'b0;
    kept_three = 1'b0;
    fail_pick  = '0;
    for (int pick = 0; pick < PICKS; pick++) begin
      pick_kept[pick] = pick2_found_q[pick];
      for (int slot = 0; slot < SPARES; slot++) begin
        if ((2'(slot) < must_col_count_q) && (must_col_q[slot] == pick2_index_q[pick])) begin
          pick_kept[pick] = 1'b0;
        end
      end
      fail_pick[0][pick] = pick_kept[pick] && !kept_one;
      fail_pick[1][pick] = pick_kept[pick] && kept_one && !kept_two;
      kept_three = kept_three || (pick_kept[pick] && kept_two);
      kept_two = kept_two || (pick_kept[pick] && kept_one);
      kept_one = kept_one || pick_kept[pick];
    end

    fail_col = '0;
    for (int index = 0; index < 2; index++) begin
      fail_col_valid[index] = |fail_pick[index];
      for (int pick = 0; pick < PICKS; pick++) begin
        if (fail_pick[index][pick]) begin
          fail_col[index] = fail_col[index] | pick2_index_q[pick];
        end
      end
    end
    new_count_raw = (pick2_more_q || kept_three) ? 2'd3 : {kept_two, kept_one && !kept_two};
  end

  // Look up the row
  logic [ENTRIES-1:0] entry_hit;
  logic               hit;
  logic [ENTRIES-1:0] hit_one_hot;
  logic [ SPARES-1:0] hit_col_valid;
  logic [ENTRIES-1:0] free_one_hot;
  logic               any_free;

  always_comb begin
    hit = 1'b0;
    hit_col_valid = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_hit[entry] = entry_valid_q[entry] && (entry_row_q[entry] == pick2_row_q);
      if (entry_hit[entry]) begin
        hit = 1'b1;
        hit_col_valid = hit_col_valid | entry_col_valid_q[entry];
      end
    end
    hit_one_hot = entry_hit;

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

  // Compare every pick with every stored column
  // The compares start from the pick registers and run beside the must-repair
  // filter. The filter then only selects their results, because comparing the
  // filtered columns put the filter, the compares and the counts in series.
  logic [ENTRIES-1:0]                          target_one_hot;
  logic [  PICKS-1:0][ENTRIES-1:0][SPARES-1:0] pick_slot_same;
  logic [  PICKS-1:0]                          pick_in_hit;
  logic [  PICKS-1:0][ENTRIES-1:0]             pick_other_entry;
  logic [  PICKS-1:0][        1:0]             pick_others;

  always_comb begin
    target_one_hot = hit ? hit_one_hot : free_one_hot;
    for (int pick = 0; pick < PICKS; pick++) begin
      pick_in_hit[pick] = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int slot = 0; slot < SPARES; slot++) begin
          pick_slot_same[pick][entry][slot] = (entry_col_q[entry][slot] == pick2_index_q[pick]);
        end
        pick_other_entry[pick][entry] = entry_valid_q[entry] && !target_one_hot[entry]
                                     && |(entry_col_valid_q[entry] & pick_slot_same[pick][entry]);
        if (entry_hit[entry] && |(entry_col_valid_q[entry] & pick_slot_same[pick][entry])) begin
          pick_in_hit[pick] = 1'b1;
        end
      end
      pick_others[pick] = count_to_three(pick_other_entry[pick]);
    end
  end

  // Union of the entry's columns with the new ones
  logic [1:0] col_is_new;
  logic [2:0] old_count;
  logic [2:0] union_count;
  logic       union_over;

  always_comb begin
    old_count = 3'(hit_col_valid[0]) + 3'(hit_col_valid[1]);
    for (int index = 0; index < 2; index++) begin
      col_is_new[index] = fail_col_valid[index] && !(|(fail_pick[index] & pick_in_hit));
    end
    union_count = old_count + 3'(col_is_new[0]) + 3'(col_is_new[1]);
    union_over  = (new_count_raw == 2'd3) || (union_count > 3'(free_cols_q));
  end

  // Count the other entries that hold each new column
  logic [1:0][1:0] col_others;
  logic [1:0]      col_must;
  logic [1:0]      col_must_count;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      col_others[index] = '0;
      for (int pick = 0; pick < PICKS; pick++) begin
        if (fail_pick[index][pick]) begin
          col_others[index] = pick_others[pick];
        end
      end
      col_must[index] = col_is_new[index] && (col_others[index] >= free_rows_q);
    end
    col_must_count = 2'(col_must[0]) + 2'(col_must[1]);
  end

  // Apply the fail
  logic                                      fail_apply;
  logic                                      make_must_row;
  logic                                      place_entry;
  logic                                      set_unrepairable;
  logic [ENTRIES-1:0]                        entry_valid_next;
  logic [ENTRIES-1:0][ ROW_W-1:0]            entry_row_next;
  logic [ENTRIES-1:0][SPARES-1:0]            entry_col_valid_next;
  logic [ENTRIES-1:0][SPARES-1:0][COL_W-1:0] entry_col_next;
  logic [        1:0]                        must_row_count_next;
  logic [ SPARES-1:0][ ROW_W-1:0]            must_row_next;
  logic [        1:0]                        must_col_count_next;
  logic [ SPARES-1:0][ COL_W-1:0]            must_col_next;
  logic [        2:0]                        must_col_total;
  logic                                      append_slot;
  logic [ENTRIES-1:0][SPARES-1:0]            slot_written;
  logic [ENTRIES-1:0][SPARES-1:0]            slot_written_index;
  logic                                      slot_same;
  logic [  PICKS-1:0]                        slot_picks;

  always_comb begin
    fail_apply = pick2_valid_q && !unrepairable_q && !row_is_must && (new_count_raw != 2'd0);
    make_must_row = fail_apply && union_over;
    place_entry = fail_apply && !union_over;
    must_col_total = 3'(must_col_count_q) + 3'(col_must_count);
    append_slot = '0;
    set_unrepairable = 1'b0;
    slot_written = '0;
    slot_written_index = '0;
    slot_same = 1'b0;
    slot_picks = '0;

    entry_valid_next = entry_valid_q;
    entry_row_next = entry_row_q;
    entry_col_valid_next = entry_col_valid_q;
    entry_col_next = entry_col_q;
    must_row_count_next = must_row_count_q;
    must_row_next = must_row_q;
    must_col_count_next = must_col_count_q;
    must_col_next = must_col_q;

    // Make the row must-repair
    if (make_must_row) begin
      if (must_row_count_q >= free_rows_q) begin
        set_unrepairable = 1'b1;
      end else begin
        must_row_count_next = must_row_count_q + 1'b1;
        must_row_next[must_row_count_q[0]] = pick2_row_q;
        entry_valid_next = entry_valid_q & ~hit_one_hot;
      end
    end

    // Write the entry, or overflow
    if (place_entry) begin
      if (!hit && !any_free) begin
        set_unrepairable = 1'b1;
      end else if (must_col_total > 3'(free_cols_q)) begin
        set_unrepairable = 1'b1;
      end else begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (target_one_hot[entry]) begin
            entry_valid_next[entry] = 1'b1;
            entry_row_next[entry]   = pick2_row_q;
            if (!hit) begin
              entry_col_valid_next[entry] = '0;
            end
            for (int index = 0; index < 2; index++) begin
              if (col_is_new[index]) begin
                append_slot = entry_col_valid_next[entry][0];
                entry_col_valid_next[entry][append_slot] = 1'b1;
                entry_col_next[entry][append_slot] = fail_col[index];
                slot_written[entry][append_slot] = 1'b1;
                slot_written_index[entry][append_slot] = 1'(index);
              end
            end
          end
        end

        // Make columns must-repair and take them out of every entry
        for (int index = 0; index < 2; index++) begin
          if (col_must[index]) begin
            must_col_next[must_col_count_next[0]] = fail_col[index];
            must_col_count_next = must_col_count_next + 1'b1;
            for (int entry = 0; entry < ENTRIES; entry++) begin
              for (int slot = 0; slot < SPARES; slot++) begin
                // A slot written by this fail holds its own column, and the
                // two new columns always differ.
                if (slot_written[entry][slot]) begin
                  slot_same = (slot_written_index[entry][slot] == 1'(index));
                end else begin
                  for (int pick = 0; pick < PICKS; pick++) begin
                    slot_picks[pick] = pick_slot_same[pick][entry][slot];
                  end
                  slot_same = |(fail_pick[index] & slot_picks);
                end
                if (slot_same) begin
                  entry_col_valid_next[entry][slot] = 1'b0;
                end
              end
            end
          end
        end
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (entry_col_valid_next[entry] == '0) begin
            entry_valid_next[entry] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      must_row_count_q <= '0;
      must_col_count_q <= '0;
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
    end else if (pick2_valid_q) begin
      entry_valid_q <= entry_valid_next;
      must_row_count_q <= must_row_count_next;
      must_col_count_q <= must_col_count_next;
      unrepairable_q <= unrepairable_q || set_unrepairable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_row_q <= '0;
      entry_col_valid_q <= '0;
      entry_col_q <= '0;
      must_row_q <= '0;
      must_col_q <= '0;
    end else if (pick2_valid_q && !set_unrepairable) begin
      entry_row_q <= entry_row_next;
      entry_col_valid_q <= entry_col_valid_next;
      entry_col_q <= entry_col_next;
      must_row_q <= must_row_next;
      must_col_q <= must_col_next;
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
  assign cam_busy = compare_ra_fail_valid || pick1_valid_q || pick2_valid_q;

endmodule
