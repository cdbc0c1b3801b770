// MBIST engine and redundancy analysis checker

// The search computes in int and compares with the design's narrow fields
/* verilator lint_off WIDTHEXPAND */

module fz_node_mbist_checker
  import fz_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned ROW_W   = $clog2(MEM_ROWS_MAX)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               mem_read,
    input logic                               mem_write,
    input logic                               engine_paused,
    input logic                               data_busy,
    input logic                               cam_busy,
    input logic              [   ENTRIES-1:0] cam_entry_valid,
    input logic              [   ENTRIES-1:0][ROW_W-1:0] cam_entry_row,
    input logic                               engine_ra_clear,
    input logic              [           1:0] engine_ra_free_rows,
    input logic              [           1:0] engine_ra_free_cols,
    input logic                               fail_valid,
    input logic              [     ROW_W-1:0] fail_row,
    input logic              [MEM_DATA_W-1:0] fail_bits,
    input logic                               cover_start,
    input logic                               cover_done,
    input logic                               cover_unrepairable,
    input fz_repair_record_t                  cover_record,
    input logic                               readback,
    input logic                               readback_done,
    input logic                               start,
    input logic                               done,
    input logic                               busy
);

  logic [MEM_DATA_W-1:0] fail_map         [int unsigned];
  logic [           1:0] free_rows_q;
  logic [           1:0] free_cols_q;
  logic                  cover_exists_q;
  logic                  record_covers_q;
  logic                  started_q = 1'b0;

  // Search every pair of spare columns among the failing IOs and count the rows left
  function automatic bit search_cover(input int unsigned free_rows, input int unsigned free_cols);
    logic [MEM_DATA_W-1:0] failing_ios;
    int ios[$];
    failing_ios = '0;
    foreach (fail_map[row]) failing_ios |= fail_map[row];
    for (int io = 0; io < MEM_DATA_W; io++) if (failing_ios[io]) ios.push_back(io);
    for (int first = -1; first < int'(ios.size()); first++) begin
      for (int second = first; second < int'(ios.size()); second++) begin
        logic [MEM_DATA_W-1:0] spare_cols;
        int unsigned rows_left;
        spare_cols = '0;
        if (first >= 0) spare_cols[ios[first]] = 1'b1;
        if (second >= 0) spare_cols[ios[second]] = 1'b1;
        if ($countones(spare_cols) <= free_cols) begin
          rows_left = 0;
          foreach (fail_map[row]) if ((fail_map[row] & ~spare_cols) != '0) rows_left++;
          if (rows_left <= free_rows) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Check that a record repairs every failing cell within the free spares
  function automatic bit record_covers(input fz_repair_record_t record,
                                       input int unsigned free_rows, input int unsigned free_cols);
    if ((record.row0_valid + record.row1_valid > free_rows) ||
        ((record.col0 != 0) + (record.col1 != 0) > free_cols)) begin
      return 1'b0;
    end
    foreach (fail_map[row]) begin
      logic [MEM_DATA_W-1:0] left;
      left = fail_map[row];
      if ((record.row0_valid && (record.row0 == row)) || (record.row1_valid && (record.row1 == row))) begin
        left = '0;
      end
      if (record.col0 != 0) left[record.col0-1] = 1'b0;
      if (record.col1 != 0) left[record.col1-1] = 1'b0;
      if (left != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Collect the fail map of the memory under test
  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n || engine_ra_clear) begin
      fail_map.delete();
    end
    if (rst_n && engine_ra_clear) begin
      free_rows_q <= engine_ra_free_rows;
      free_cols_q <= engine_ra_free_cols;
    end
    if (rst_n && fail_valid) begin
      if (!fail_map.exists(fail_row)) fail_map[fail_row] = '0;
      fail_map[fail_row] |= fail_bits;
    end
    if (rst_n && cover_start) begin
      cover_exists_q <= search_cover(free_rows_q, free_cols_q);
    end
    if (rst_n && cover_done) begin
      record_covers_q <= record_covers(cover_record, free_rows_q, free_cols_q);
    end
  end

  // Repairable exactly when an exhaustive search finds a cover
  assert property (@(posedge clk) disable iff (!rst_n) cover_done |-> (cover_unrepairable == !cover_exists_q))
  else $error("redundancy analysis disagrees with the exhaustive search");

  assert property (@(posedge clk) disable iff (!rst_n)
                   cover_done && !cover_unrepairable |=> record_covers_q)
  else $error("the repair record does not cover the fail map");

  assert property (@(posedge clk) disable iff (!rst_n) cover_done && cover_unrepairable |-> (cover_record == '0))
  else $error("an unrepairable memory has a record");

  // The fixed drain outlasts the compare and CAM pipeline
  assert property (@(posedge clk) disable iff (!rst_n) cover_start |-> !data_busy && !cam_busy)
  else $error("cover started with fails in flight");

  // Rows stay unique in the CAM, which the column compares of a fail rely on
  function automatic logic rows_unique(input logic [ENTRIES-1:0] valid,
                                       input logic [ENTRIES-1:0][ROW_W-1:0] rows);
    for (int later = 0; later < ENTRIES; later++) begin
      for (int earlier = 0; earlier < later; earlier++) begin
        if (valid[later] && valid[earlier] && (rows[later] == rows[earlier])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) rows_unique(cam_entry_valid, cam_entry_row))
  else $error("two CAM entries hold the same row");

  // Test port
  assert property (@(posedge clk) disable iff (!rst_n) !(mem_read && mem_write))
  else $error("read and write together");

  assert property (@(posedge clk) disable iff (!rst_n) engine_paused |-> !mem_read && !mem_write)
  else $error("test port active while paused");

  // Read-back request held until it is answered
  assert property (@(posedge clk) disable iff (!rst_n) readback && !readback_done |=> readback)
  else $error("read-back request dropped before it was answered");

  // Done ends a run
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy)
  else $error("done outside a run");

  assert property (@(posedge clk) disable iff (!rst_n) started_q && start && !busy |=> busy)
  else $error("start did not begin a run");

endmodule
