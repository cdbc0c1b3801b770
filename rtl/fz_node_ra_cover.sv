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

  logic                               stage1_valid_q;
  logic                               stage2_valid_q;
  logic                               stage3_valid_q;
  logic                               done_q;
  logic [  SLOTS-1:0]                 stage1_slot_valid_q;
  logic [  SLOTS-1:0][   ENTRIES-1:0] earlier_entries_q;
  logic [        1:0]                 rows_left_q;
  logic [        1:0]                 cols_left_q;
  logic                               must_over_q;
  logic [ TOTALS-1:0][CANDIDATES-1:0] fits_total_q;
  logic                               found_q;
  logic [ENTRIES-1:0]                 chosen_q;
  logic                               unrepairable_q;
  logic [ SPARES-1:0]                 row_valid_q;
  logic [ SPARES-1:0][     ROW_W-1:0] row_q;
  logic [ SPARES-1:0][   FIELD_W-1:0] col_q;

  logic [  SLOTS-1:0]                 slot_valid;
  logic [  SLOTS-1:0][     COL_W-1:0] slot_col;
  logic [  SLOTS-1:0][   ENTRIES-1:0] earlier_entries;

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

  // Register each fitting candidate under its spare total
  // The one-hot by total keeps the compare with the best total out of the
  // next stage, whose selection fans out to every candidate.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fits_total_q <= '0;
    end else if (stage1_valid_q) begin
      for (int value = 0; value < TOTALS; value++) begin
        for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
          fits_total_q[value][candidate] <= fits[candidate] && !must_over_q &&
              (32'(total[candidate]) == value);
        end
      end
    end
  end

  // Take the fitting candidate with the fewest spares, first in order
  // The first match is marked by a prefix tree instead of a chain through
  // every candidate, and only its entry set is kept for the record stage.
  // Only the flags below the candidates are read
  /* verilator lint_off UNUSEDSIGNAL */
  fz_count_below_t                  match_below;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [    TOTALS-1:0] total_seen;
  logic            [    TOTALS-1:0] best_total;
  logic                             found;
  logic            [CANDIDATES-1:0] match;
  logic            [CANDIDATES-1:0] pick;
  entry_set_t                       chosen;

  always_comb begin
    for (int value = 0; value < TOTALS; value++) begin
      total_seen[value] = |fits_total_q[value];
    end
    best_total = total_seen & ~(total_seen - 1'b1);
    found = |total_seen;
    match = '0;
    for (int value = 0; value < TOTALS; value++) begin
      match |= fits_total_q[value] & {CANDIDATES{best_total[value]}};
    end
    match_below = count_below(MEM_DATA_W'(match));
    pick = match & ~match_below.one[CANDIDATES-1:0];
    chosen = '0;
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      if (pick[candidate]) begin
        chosen = chosen | CANDIDATE_SETS[candidate];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q  <= 1'b0;
      chosen_q <= '0;
    end else if (stage2_valid_q) begin
      found_q  <= found;
      chosen_q <= chosen;
    end
  end

  // Build the record from the chosen set
  // Column fields hold the IO index plus 1. The sums are taken from the CAM
  // registers beside the selection, so no carry chain follows it.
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
  logic            [SPARES-1:0]              record_row_valid;
  logic            [SPARES-1:0][  ROW_W-1:0] record_row;
  logic            [SPARES-1:0][FIELD_W-1:0] record_col;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_field[slot] = FIELD_W'(cam_entry_col[slot/SPARES][slot%SPARES]) + 1'b1;
    end
    for (int slot = 0; slot < SPARES; slot++) begin
      must_field[slot] = FIELD_W'(cam_must_col[slot]) + 1'b1;
    end

    // Find the chosen set's first slots again from its entries
    for (int slot = 0; slot < SLOTS; slot++) begin
      chosen_first[slot] = stage1_slot_valid_q[slot] && !chosen_q[slot/SPARES] &&
          ((earlier_entries_q[slot] & ~chosen_q) == '0);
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
    chosen_below = count_below(MEM_DATA_W'(chosen_q));
    chosen_entry[0] = chosen_q & ~chosen_below.one[ENTRIES-1:0];
    chosen_entry[1] = chosen_q & chosen_below.one[ENTRIES-1:0] & ~chosen_below.two[ENTRIES-1:0];
    chosen_row = '0;
    for (int index = 0; index < SPARES; index++) begin
      chosen_valid[index] = |chosen_entry[index];
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (chosen_entry[index][entry]) begin
          chosen_row[index] = chosen_row[index] | cam_entry_row[entry];
        end
      end
    end

    // List the must-repair spares first
    case (cam_must_row_count)
      2'd0: begin
        record_row_valid = chosen_valid;
        record_row = chosen_row;
      end
      2'd1: begin
        record_row_valid = {chosen_valid[0], 1'b1};
        record_row = {chosen_row[0], cam_must_row[0]};
      end
      default: begin
        record_row_valid = 2'b11;
        record_row = cam_must_row;
      end
    endcase
    case (cam_must_col_count)
      2'd0: begin
        record_col[0] = forced_valid[0] ? forced_sorted[0] : '0;
        record_col[1] = forced_valid[1] ? forced_sorted[1] : '0;
      end
      2'd1: begin
        record_col[0] = must_field[0];
        record_col[1] = forced_valid[0] ? forced_sorted[0] : '0;
      end
      default: begin
        record_col = must_field;
      end
    endcase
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
