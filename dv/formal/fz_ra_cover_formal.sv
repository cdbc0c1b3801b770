// Redundancy analysis cover harness

module fz_ra_cover_formal
  import fz_ra_proof_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input cam_state_t cam,
    input fail_map_t  fail_map,
    input logic [1:0] free_rows,
    input logic [1:0] free_cols,
    input logic [ROWS-1:0]   witness_rows,
    input logic [DATA_W-1:0] witness_cols
);

  logic                        started_q;
  logic                        sent_q;
  cam_state_t                  cam_q;
  fail_map_t                   fail_map_q;
  logic [1:0]                  free_rows_q;
  logic [1:0]                  free_cols_q;
  logic [ROWS-1:0]             witness_rows_q;
  logic [DATA_W-1:0]           witness_cols_q;
  logic                        cover_start;
  logic                        cover_done;
  logic                        cover_unrepairable;
  logic [1:0]                  cover_row_valid;
  logic [1:0][ROW_W-1:0]       cover_row;
  logic [1:0][FIELD_W-1:0]     cover_col;

  // Take a CAM state and its fail map in the reset cycle and hold them through the cover
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) begin
      cam_q <= cam;
      fail_map_q <= fail_map;
      free_rows_q <= free_rows;
      free_cols_q <= free_cols;
      witness_rows_q <= witness_rows;
      witness_cols_q <= witness_cols;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
    end else if (cover_start) begin
      sent_q <= 1'b1;
    end
  end

  assign cover_start = rst_n && !sent_q;

  fz_node_ra_cover #(
      .ROW_W  (ROW_W),
      .DATA_W (DATA_W),
      .ENTRIES(ENTRIES)
  ) u_cover (
      .clk                (clk),
      .rst_n              (rst_n),
      .engine_cover_start (cover_start),
      .cam_entry_valid    (cam_q.entry_valid),
      .cam_entry_row      (cam_q.entry_row),
      .cam_entry_col_valid(cam_q.entry_col_valid),
      .cam_entry_col      (cam_q.entry_col),
      .cam_must_row_count (cam_q.must_row_count),
      .cam_must_row       (cam_q.must_row),
      .cam_must_col_count (cam_q.must_col_count),
      .cam_must_col       (cam_q.must_col),
      .cam_free_rows      (cam_q.free_rows),
      .cam_free_cols      (cam_q.free_cols),
      .cam_unrepairable   (cam_q.unrepairable),
      .cover_done         (cover_done),
      .cover_unrepairable (cover_unrepairable),
      .cover_row_valid    (cover_row_valid),
      .cover_row          (cover_row),
      .cover_col          (cover_col)
  );

  // Test a free set of spare rows and columns as a cover. The solver tries every set.
  logic witness_covers;
  logic cam_state_held;

  assign witness_covers = covers(fail_map_q, free_rows_q, free_cols_q, witness_rows_q,
                                 witness_cols_q);
  assign cam_state_held = state_ok(cam_q, fail_map_q, free_rows_q, free_cols_q) &&
      cover_ok(cam_q, fail_map_q, free_rows_q, free_cols_q, witness_rows_q, witness_cols_q);

  // Check that the record covers the map with no more than the free spares
  logic record_covers;

  always_comb begin
    logic [DATA_W-1:0] repaired_cols;
    logic [ROWS-1:0]   repaired_rows;
    repaired_cols = '0;
    repaired_rows = '0;
    for (int slot = 0; slot < 2; slot++) begin
      for (int col = 0; col < DATA_W; col++) begin
        if (cover_col[slot] == FIELD_W'(col + 1)) begin
          repaired_cols[col] = 1'b1;
        end
      end
      if (cover_row_valid[slot]) begin
        repaired_rows[cover_row[slot]] = 1'b1;
      end
    end
    record_covers = (2'(cover_row_valid[0]) + 2'(cover_row_valid[1]) <= free_rows_q) &&
                    (2'(cover_col[0] != '0) + 2'(cover_col[1] != '0) <= free_cols_q) &&
                    (32'(cover_col[0]) <= DATA_W) && (32'(cover_col[1]) <= DATA_W) &&
                    covers(fail_map_q, 2'd2, 2'd2, repaired_rows, repaired_cols);
  end

  // Inputs: reset first, then a CAM state that the CAM proof allows
  always @* begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume ((free_rows_q <= 2'd2) && (free_cols_q <= 2'd2));
      assume (cam_state_held);
    end
  end

  // Repairable exactly when a cover exists, and then the record is one
  always @(posedge clk) begin
    if (rst_n && cover_done) begin
      assert (!(cover_unrepairable && witness_covers));
    end
    if (rst_n && cover_done && !cover_unrepairable) begin
      assert (record_covers);
    end
  end

endmodule
