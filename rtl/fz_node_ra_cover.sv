// Redundancy analysis exhaustive cover

module fz_node_ra_cover
  import fz_pkg::*;
#(
    parameter  int unsigned ROW_W      = 12,
    parameter  int unsigned DATA_W     = 72,
    parameter  int unsigned ENTRIES    = 8,
    localparam int unsigned COL_W      = $clog2(DATA_W),
    localparam int unsigned SPARES     = 2,
    localparam int unsigned SLOTS      = ENTRIES * SPARES,
    localparam int unsigned CANDIDATES = 1 + ENTRIES + ENTRIES * (ENTRIES - 1) / 2,
    localparam int unsigned FIELD_W    = $clog2(DATA_W + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic engine_cover_start,

    // CAM state, steady from the start until done
    input logic [ENTRIES-1:0]                        cam_entry_valid,
    input logic [ENTRIES-1:0][ ROW_W-1:0]            cam_entry_row,
    input logic [ENTRIES-1:0][SPARES-1:0]            cam_entry_col_valid,
    input logic [ENTRIES-1:0][SPARES-1:0][COL_W-1:0] cam_entry_col,
    input logic [        1:0]                        cam_must_row_count,
    input logic [ SPARES-1:0][ ROW_W-1:0]            cam_must_row,
    input logic [        1:0]                        cam_must_col_count,
    input logic [ SPARES-1:0][ COL_W-1:0]            cam_must_col,
    input logic [        1:0]                        cam_free_rows,
    input logic [        1:0]                        cam_free_cols,
    input logic                                      cam_unrepairable,

    // Result
    output logic                           cover_done,
    output logic                           cover_unrepairable,
    output logic [SPARES-1:0]              cover_row_valid,
    output logic [SPARES-1:0][  ROW_W-1:0] cover_row,
    output logic [SPARES-1:0][FIELD_W-1:0] cover_col
);

  typedef logic [ENTRIES-1:0] entry_set_t;

  // Candidate sets in the order of the tie-break: the empty set, single entries,
  // then pairs in increasing first and second index
  function automatic entry_set_t [CANDIDATES-1:0] candidate_table();
    entry_set_t [CANDIDATES-1:0] table_sets;
    int unsigned index;
    table_sets = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      table_sets[1+entry][entry] = 1'b1;
    end
    index = ENTRIES + 1;
    for (int first = 0; first < ENTRIES; first++) begin
      for (int second = first + 1; second < ENTRIES; second++) begin
        table_sets[index][first]  = 1'b1;
        table_sets[index][second] = 1'b1;
        index++;
      end
    end
    return table_sets;
  endfunction

  localparam entry_set_t [CANDIDATES-1:0] CANDIDATE_SETS = candidate_table();

  function automatic logic [1:0] candidate_rows(input int unsigned candidate);
    return (candidate == 0) ? 2'd0 : (candidate <= ENTRIES) ? 2'd1 : 2'd2;
  endfunction

  logic                               stage1_valid_q;
  logic                               stage2_valid_q;
  logic                               stage3_valid_q;
  logic                               done_q;
  logic [     SLOTS-1:0]              stage1_slot_valid_q;
  logic [     SLOTS-1:0][ENTRIES-1:0] earlier_entries_q;
  logic [           1:0]              rows_left_q;
  logic [           1:0]              cols_left_q;
  logic                               must_over_q;
  logic [CANDIDATES-1:0]              fits_q;
  logic [CANDIDATES-1:0][        2:0] total_q;
  logic                               found_q;
  logic [CANDIDATES-1:0]              pick_q;
  logic                               unrepairable_q;
  logic [    SPARES-1:0]              row_valid_q;
  logic [    SPARES-1:0][  ROW_W-1:0] row_q;
  logic [    SPARES-1:0][FIELD_W-1:0] col_q;

  logic [     SLOTS-1:0]              slot_valid;
  logic [     SLOTS-1:0][  COL_W-1:0] slot_col;
  logic [     SLOTS-1:0][ENTRIES-1:0] earlier_entries;

  // Mark for every slot the entries holding its column in an earlier slot
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_valid[slot] = cam_entry_valid[slot/SPARES] && cam_entry_col_valid[slot/SPARES][slot%SPARES];
      slot_col[slot] = cam_entry_col[slot/SPARES][slot%SPARES];
    end
    earlier_entries = '0;
    for (int later = 0; later < SLOTS; later++) begin
      for (int earlier = 0; earlier < later; earlier++) begin
        if (slot_valid[earlier] && (slot_col[earlier] == slot_col[later])) begin
          earlier_entries[later][earlier/SPARES] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      stage1_valid_q <= engine_cover_start;
      stage2_valid_q <= stage1_valid_q;
      stage3_valid_q <= stage2_valid_q;
      done_q <= stage3_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_slot_valid_q <= '0;
      earlier_entries_q <= '0;
      rows_left_q <= '0;
      cols_left_q <= '0;
      must_over_q <= 1'b0;
    end else if (engine_cover_start) begin
      stage1_slot_valid_q <= slot_valid;
      earlier_entries_q <= earlier_entries;
      rows_left_q <= (cam_free_rows > cam_must_row_count) ? cam_free_rows - cam_must_row_count : 2'd0;
      cols_left_q <= (cam_free_cols > cam_must_col_count) ? cam_free_cols - cam_must_col_count : 2'd0;
      must_over_q <= cam_unrepairable;
    end
  end

  // Evaluate every candidate. A slot counts when it lies outside the set and
  // every entry holding its column in an earlier slot lies inside the set.
  // Each candidate's set is a constant, so the test per slot is one small
  // NOR, and the count up to three is a tree of threshold flags.
  logic            [CANDIDATES-1:0]            fits;
  logic            [CANDIDATES-1:0][      2:0] total;
  logic            [CANDIDATES-1:0][SLOTS-1:0] first;
  logic            [CANDIDATES-1:0][      1:0] forced;
  // Each of these is read only for some of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  fz_count_below_t [CANDIDATES-1:0]            first_below;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        first[candidate][slot] = stage1_slot_valid_q[slot] &&
            !CANDIDATE_SETS[candidate][slot/SPARES] &&
            ((earlier_entries_q[slot] & ~CANDIDATE_SETS[candidate]) == '0);
      end
      first_below[candidate] = count_below(MEM_DATA_W'({1'b0, first[candidate]}));
      if (first_below[candidate].three[SLOTS]) begin
        forced[candidate] = 2'd3;
      end else if (first_below[candidate].two[SLOTS]) begin
        forced[candidate] = 2'd2;
      end else begin
        forced[candidate] = {1'b0, first_below[candidate].one[SLOTS]};
      end
      fits[candidate] = (candidate_rows(candidate) <= rows_left_q) &&
          (forced[candidate] <= cols_left_q) &&
          ((CANDIDATE_SETS[candidate] & ~cam_entry_valid) == '0);
      total[candidate] = 3'(candidate_rows(candidate)) + 3'(forced[candidate]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fits_q  <= '0;
      total_q <= '0;
    end else if (stage1_valid_q) begin
      fits_q  <= fits & {CANDIDATES{!must_over_q}};
      total_q <= total;
    end
  end

  // Take the fitting candidate with the fewest spares, first in order
  // The pick is held one-hot so that the record stage selects without a
  // decoder.
  logic [           4:0] total_seen;
  logic [           2:0] best_total;
  logic                  found;
  logic [CANDIDATES-1:0] pick;
  logic                  pick_seen;

  always_comb begin
    total_seen = '0;
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      if (fits_q[candidate]) begin
        total_seen[total_q[candidate]] = 1'b1;
      end
    end
    best_total = 3'd4;
    for (int value = 4; value >= 0; value--) begin
      if (total_seen[value]) begin
        best_total = 3'(value);
      end
    end
    found = |total_seen;
    pick = '0;
    pick_seen = 1'b0;
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      pick[candidate] = fits_q[candidate] && (total_q[candidate] == best_total) && !pick_seen;
      pick_seen = pick_seen || pick[candidate];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
      pick_q  <= '0;
    end else if (stage2_valid_q) begin
      found_q <= found;
      pick_q  <= pick;
    end
  end

  // Build the record from the chosen candidate
  entry_set_t                                chosen;
  logic            [ SLOTS-1:0]              chosen_first;
  /* verilator lint_off UNUSEDSIGNAL */
  fz_count_below_t                           chosen_below;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [ SLOTS-1:0]              one_below;
  logic            [ SLOTS-1:0]              two_below;
  logic            [SPARES-1:0]              cover_col_valid;
  logic            [SPARES-1:0][  COL_W-1:0] cover_col_index;
  logic            [SPARES-1:0][  COL_W-1:0] cover_col_sorted;
  logic            [       3:0]              rows_listed;
  logic            [       3:0]              cols_listed;
  logic            [SPARES-1:0]              record_row_valid;
  logic            [SPARES-1:0][  ROW_W-1:0] record_row;
  logic            [SPARES-1:0][FIELD_W-1:0] record_col;

  always_comb begin
    chosen = '0;
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      if (pick_q[candidate]) begin
        chosen = chosen | CANDIDATE_SETS[candidate];
      end
    end

    // Find the chosen set's first slots again from its entries, which is
    // shorter than selecting them among every candidate's
    for (int slot = 0; slot < SLOTS; slot++) begin
      chosen_first[slot] = stage1_slot_valid_q[slot] && !chosen[slot/SPARES] &&
          ((earlier_entries_q[slot] & ~chosen) == '0);
    end

    // Take the columns of the two lowest first slots. Flags from a prefix
    // tree mark them, because shifting the columns through every slot made
    // a chain of 16 gates.
    chosen_below = count_below(MEM_DATA_W'(chosen_first));
    one_below = chosen_below.one[SLOTS-1:0];
    two_below = chosen_below.two[SLOTS-1:0];
    cover_col_valid = {|(chosen_first & one_below), |chosen_first};
    cover_col_index = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (chosen_first[slot] && !one_below[slot]) begin
        cover_col_index[0] = cover_col_index[0] | cam_entry_col[slot/SPARES][slot%SPARES];
      end
      if (chosen_first[slot] && one_below[slot] && !two_below[slot]) begin
        cover_col_index[1] = cover_col_index[1] | cam_entry_col[slot/SPARES][slot%SPARES];
      end
    end
    cover_col_sorted = cover_col_index;
    if (cover_col_valid[1] && (cover_col_index[1] < cover_col_index[0])) begin
      cover_col_sorted[0] = cover_col_index[1];
      cover_col_sorted[1] = cover_col_index[0];
    end

    record_row_valid = '0;
    record_row = '0;
    rows_listed = '0;
    for (int slot = 0; slot < SPARES; slot++) begin
      if (2'(slot) < cam_must_row_count) begin
        record_row_valid[rows_listed[0]] = 1'b1;
        record_row[rows_listed[0]] = cam_must_row[slot];
        rows_listed = rows_listed + 1'b1;
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (chosen[entry] && (rows_listed < 4'd2)) begin
        record_row_valid[rows_listed[0]] = 1'b1;
        record_row[rows_listed[0]] = cam_entry_row[entry];
        rows_listed = rows_listed + 1'b1;
      end
    end

    record_col  = '0;
    cols_listed = '0;
    for (int slot = 0; slot < SPARES; slot++) begin
      if (2'(slot) < cam_must_col_count) begin
        record_col[cols_listed[0]] = FIELD_W'(cam_must_col[slot]) + 1'b1;
        cols_listed = cols_listed + 1'b1;
      end
    end
    for (int slot = 0; slot < SPARES; slot++) begin
      if (cover_col_valid[slot] && (cols_listed < 4'd2)) begin
        record_col[cols_listed[0]] = FIELD_W'(cover_col_sorted[slot]) + 1'b1;
        cols_listed = cols_listed + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrepairable_q <= 1'b0;
      row_valid_q <= '0;
      row_q <= '0;
      col_q <= '0;
    end else if (stage3_valid_q) begin
      unrepairable_q <= !found_q;
      row_valid_q <= found_q ? record_row_valid : '0;
      row_q <= found_q ? record_row : '0;
      col_q <= found_q ? record_col : '0;
    end
  end

  assign cover_done = done_q;
  assign cover_unrepairable = unrepairable_q;
  assign cover_row_valid = row_valid_q;
  assign cover_row = row_q;
  assign cover_col = col_q;

endmodule
