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

  // Spare totals of a fitting candidate, from none to every spare row and column
  localparam int unsigned TOTALS = 2 * SPARES + 1;

  typedef logic [SLOTS-1:0][ENTRIES-1:0] slot_entries_t;
  typedef logic [TOTALS-1:0][CANDIDATES-1:0] total_sets_t;

  typedef struct packed {
    logic [SPARES-1:0]              row_valid;
    logic [SPARES-1:0][ROW_W-1:0]   row;
    logic [SPARES-1:0][FIELD_W-1:0] col;
  } record_t;

  // Each stage's logic is a function called only from the enabled branch of
  // the registers it loads. A simulator then evaluates the candidates in the
  // cycle of a cover alone, instead of in every cycle of every node.

  // Mark the valid column slots
  function automatic logic [SLOTS-1:0] slots_valid(
      input entry_set_t entry_valid, input logic [ENTRIES-1:0][SPARES-1:0] entry_col_valid);
    logic [SLOTS-1:0] valid;
    for (int slot = 0; slot < SLOTS; slot++) begin
      valid[slot] = entry_valid[slot/SPARES] && entry_col_valid[slot/SPARES][slot%SPARES];
    end
    return valid;
  endfunction

  // Mark for every slot the entries holding its column in an earlier slot
  function automatic slot_entries_t earlier_slot_entries(
      input entry_set_t entry_valid, input logic [ENTRIES-1:0][SPARES-1:0] entry_col_valid,
      input logic [ENTRIES-1:0][SPARES-1:0][COL_W-1:0] entry_col);
    logic          [SLOTS-1:0]            slot_valid;
    logic          [SLOTS-1:0][COL_W-1:0] slot_col;
    slot_entries_t                        earlier_entries;
    slot_valid = slots_valid(entry_valid, entry_col_valid);
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_col[slot] = entry_col[slot/SPARES][slot%SPARES];
    end
    earlier_entries = '0;
    for (int later = 0; later < SLOTS; later++) begin
      for (int earlier = 0; earlier < later; earlier++) begin
        if (slot_valid[earlier] && (slot_col[earlier] == slot_col[later])) begin
          earlier_entries[later][earlier/SPARES] = 1'b1;
        end
      end
    end
    return earlier_entries;
  endfunction

  // Evaluate every candidate and file each fitting one under its spare total.
  // A slot counts when it lies outside the set and every entry holding its
  // column in an earlier slot lies inside the set. Each candidate's set is a
  // constant, so the test per slot is one small NOR, and the count up to three
  // is a tree of threshold flags.
  function automatic total_sets_t candidates_by_total(
      input logic [SLOTS-1:0] slot_valid, input slot_entries_t earlier_entries,
      input logic [1:0] rows_left, input logic [1:0] cols_left, input entry_set_t entry_valid);
    total_sets_t                 by_total;
    logic            [SLOTS-1:0] first;
    // Only the flags below the slots are read
    /* verilator lint_off UNUSEDSIGNAL */
    fz_count_below_t             first_below;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            [      1:0] forced;
    logic                        fits;
    logic            [      2:0] total;
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        first[slot] = slot_valid[slot] && !CANDIDATE_SETS[candidate][slot/SPARES] &&
            ((earlier_entries[slot] & ~CANDIDATE_SETS[candidate]) == '0);
      end
      first_below = count_below(MEM_DATA_W'({1'b0, first}));
      if (first_below.three[SLOTS]) begin
        forced = 2'd3;
      end else if (first_below.two[SLOTS]) begin
        forced = 2'd2;
      end else begin
        forced = {1'b0, first_below.one[SLOTS]};
      end
      fits = (candidate_rows(candidate) <= rows_left) && (forced <= cols_left) &&
          ((CANDIDATE_SETS[candidate] & ~entry_valid) == '0);
      total = 3'(candidate_rows(candidate)) + 3'(forced);

      // The one-hot by total keeps the compare with the best total out of the
      // next stage, whose selection fans out to every candidate.
      for (int value = 0; value < TOTALS; value++) begin
        by_total[value][candidate] = fits && (32'(total) == value);
      end
    end
    return by_total;
  endfunction

  // Take the fitting candidate with the fewest spares, first in order.
  // The first match is marked by a prefix tree instead of a chain through
  // every candidate, and only its entry set is kept for the record stage.
  function automatic entry_set_t chosen_set(input total_sets_t fits_total);
    // Only the flags below the candidates are read
    /* verilator lint_off UNUSEDSIGNAL */
    fz_count_below_t                  match_below;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            [    TOTALS-1:0] total_seen;
    logic            [    TOTALS-1:0] best_total;
    logic            [CANDIDATES-1:0] match;
    logic            [CANDIDATES-1:0] pick;
    entry_set_t                       chosen;
    for (int value = 0; value < TOTALS; value++) begin
      total_seen[value] = |fits_total[value];
    end
    best_total = total_seen & ~(total_seen - 1'b1);
    match = '0;
    for (int value = 0; value < TOTALS; value++) begin
      match |= fits_total[value] & {CANDIDATES{best_total[value]}};
    end
    match_below = count_below(MEM_DATA_W'(match));
    pick = match & ~match_below.one[CANDIDATES-1:0];
    chosen = '0;
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      if (pick[candidate]) begin
        chosen = chosen | CANDIDATE_SETS[candidate];
      end
    end
    return chosen;
  endfunction

  // Build the record from the chosen set.
  // Column fields hold the IO index plus 1. The sums are taken from the CAM
  // registers beside the selection, so no carry chain follows it.
  function automatic record_t repair_record(
      input logic [SLOTS-1:0] slot_valid, input slot_entries_t earlier_entries,
      input entry_set_t chosen, input logic [ENTRIES-1:0][ROW_W-1:0] entry_row,
      input logic [ENTRIES-1:0][SPARES-1:0][COL_W-1:0] entry_col, input logic [1:0] must_row_count,
      input logic [SPARES-1:0][ROW_W-1:0] must_row, input logic [1:0] must_col_count,
      input logic [SPARES-1:0][COL_W-1:0] must_col);
    // Only the flags below the slots and entries are read
    /* verilator lint_off UNUSEDSIGNAL */
    fz_count_below_t                           forced_below;
    fz_count_below_t                           chosen_below;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            [ SLOTS-1:0]              chosen_first;
    logic            [ SLOTS-1:0][FIELD_W-1:0] slot_field;
    logic            [SPARES-1:0][FIELD_W-1:0] must_field;
    logic            [SPARES-1:0][  SLOTS-1:0] forced_slot;
    logic            [SPARES-1:0]              forced_valid;
    logic            [SPARES-1:0][FIELD_W-1:0] forced_field;
    logic            [SPARES-1:0][FIELD_W-1:0] forced_sorted;
    logic            [SPARES-1:0][ENTRIES-1:0] chosen_entry;
    logic            [SPARES-1:0]              chosen_valid;
    logic            [SPARES-1:0][  ROW_W-1:0] chosen_row;
    record_t                                   record;

    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_field[slot] = FIELD_W'(entry_col[slot/SPARES][slot%SPARES]) + 1'b1;
    end
    for (int slot = 0; slot < SPARES; slot++) begin
      must_field[slot] = FIELD_W'(must_col[slot]) + 1'b1;
    end

    // Find the chosen set's first slots again from its entries
    for (int slot = 0; slot < SLOTS; slot++) begin
      chosen_first[slot] = slot_valid[slot] && !chosen[slot/SPARES] &&
          ((earlier_entries[slot] & ~chosen) == '0);
    end

    // Take the columns of the two lowest first slots, in increasing IO order
    forced_below   = count_below(MEM_DATA_W'(chosen_first));
    forced_slot[0] = chosen_first & ~forced_below.one[SLOTS-1:0];
    forced_slot[1] = chosen_first & forced_below.one[SLOTS-1:0] & ~forced_below.two[SLOTS-1:0];
    forced_field   = '0;
    for (int index = 0; index < SPARES; index++) begin
      forced_valid[index] = |forced_slot[index];
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (forced_slot[index][slot]) begin
          forced_field[index] = forced_field[index] | slot_field[slot];
        end
      end
    end
    forced_sorted = forced_field;
    if (forced_valid[1] && (forced_field[1] < forced_field[0])) begin
      forced_sorted[0] = forced_field[1];
      forced_sorted[1] = forced_field[0];
    end

    // Take the rows of the chosen entries in increasing entry order
    chosen_below = count_below(MEM_DATA_W'(chosen));
    chosen_entry[0] = chosen & ~chosen_below.one[ENTRIES-1:0];
    chosen_entry[1] = chosen & chosen_below.one[ENTRIES-1:0] & ~chosen_below.two[ENTRIES-1:0];
    chosen_row = '0;
    for (int index = 0; index < SPARES; index++) begin
      chosen_valid[index] = |chosen_entry[index];
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (chosen_entry[index][entry]) begin
          chosen_row[index] = chosen_row[index] | entry_row[entry];
        end
      end
    end

    // List the must-repair spares first
    case (must_row_count)
      2'd0: begin
        record.row_valid = chosen_valid;
        record.row = chosen_row;
      end
      2'd1: begin
        record.row_valid = {chosen_valid[0], 1'b1};
        record.row = {chosen_row[0], must_row[0]};
      end
      default: begin
        record.row_valid = 2'b11;
        record.row = must_row;
      end
    endcase
    case (must_col_count)
      2'd0: begin
        record.col[0] = forced_valid[0] ? forced_sorted[0] : '0;
        record.col[1] = forced_valid[1] ? forced_sorted[1] : '0;
      end
      2'd1: begin
        record.col[0] = must_field[0];
        record.col[1] = forced_valid[0] ? forced_sorted[0] : '0;
      end
      default: begin
        record.col = must_field;
      end
    endcase
    return record;
  endfunction

  logic                                    stage1_valid_q;
  logic                                    stage2_valid_q;
  logic                                    stage3_valid_q;
  logic                                    done_q;
  logic          [ SLOTS-1:0]              stage1_slot_valid_q;
  slot_entries_t                           earlier_entries_q;
  logic          [       1:0]              rows_left_q;
  logic          [       1:0]              cols_left_q;
  logic                                    must_over_q;
  total_sets_t                             fits_total_q;
  logic                                    found_q;
  entry_set_t                              chosen_q;
  logic                                    unrepairable_q;
  logic          [SPARES-1:0]              row_valid_q;
  logic          [SPARES-1:0][  ROW_W-1:0] row_q;
  logic          [SPARES-1:0][FIELD_W-1:0] col_q;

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

  // Capture the slots and the spares left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_slot_valid_q <= '0;
      earlier_entries_q <= '0;
      rows_left_q <= '0;
      cols_left_q <= '0;
      must_over_q <= 1'b0;
    end else if (engine_cover_start) begin
      stage1_slot_valid_q <= slots_valid(cam_entry_valid, cam_entry_col_valid);
      earlier_entries_q <= earlier_slot_entries(
          cam_entry_valid, cam_entry_col_valid, cam_entry_col
      );
      rows_left_q <= (cam_free_rows > cam_must_row_count) ? cam_free_rows - cam_must_row_count : 2'd0;
      cols_left_q <= (cam_free_cols > cam_must_col_count) ? cam_free_cols - cam_must_col_count : 2'd0;
      must_over_q <= cam_unrepairable;
    end
  end

  // Register each fitting candidate under its spare total
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fits_total_q <= '0;
    end else if (stage1_valid_q) begin
      fits_total_q <= must_over_q ? '0 : candidates_by_total(
          stage1_slot_valid_q, earlier_entries_q, rows_left_q, cols_left_q, cam_entry_valid);
    end
  end

  // Select the cheapest candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q  <= 1'b0;
      chosen_q <= '0;
    end else if (stage2_valid_q) begin
      found_q  <= |fits_total_q;
      chosen_q <= chosen_set(fits_total_q);
    end
  end

  // Register the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrepairable_q <= 1'b0;
      row_valid_q <= '0;
      row_q <= '0;
      col_q <= '0;
    end else if (stage3_valid_q) begin
      unrepairable_q <= !found_q;
      {row_valid_q, row_q, col_q} <= found_q ? repair_record(
          stage1_slot_valid_q,
          earlier_entries_q,
          chosen_q,
          cam_entry_row,
          cam_entry_col,
          cam_must_row_count,
          cam_must_row,
          cam_must_col_count,
          cam_must_col
      ) : '0;
    end
  end

  assign cover_done = done_q;
  assign cover_unrepairable = unrepairable_q;
  assign cover_row_valid = row_valid_q;
  assign cover_row = row_q;
  assign cover_col = col_q;

endmodule
