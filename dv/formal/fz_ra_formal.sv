// Redundancy analysis formal harness

module fz_ra_formal #(
    parameter  int unsigned ROW_W     = 2,
    parameter  int unsigned DATA_W    = 5,
    parameter  int unsigned MAX_FAILS = 5,
    localparam int unsigned ROWS      = 1 << ROW_W,
    localparam int unsigned COL_W     = $clog2(DATA_W),
    localparam int unsigned FIELD_W   = $clog2(DATA_W + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic [1:0]        free_rows,
    input logic [1:0]        free_cols,
    input logic              fail_valid,
    input logic [ROW_W-1:0]  fail_row,
    input logic [DATA_W-1:0] fail_bits,
    input logic              finish
);

  logic [7:0]                   cam_entry_valid;
  logic [7:0][ROW_W-1:0]        cam_entry_row;
  logic [7:0][1:0]              cam_entry_col_valid;
  logic [7:0][1:0][COL_W-1:0]   cam_entry_col;
  logic [1:0]                   cam_must_row_count;
  logic [1:0][ROW_W-1:0]        cam_must_row;
  logic [1:0]                   cam_must_col_count;
  logic [1:0][COL_W-1:0]        cam_must_col;
  logic [1:0]                   cam_free_rows;
  logic [1:0]                   cam_free_cols;
  logic                         cam_unrepairable;
  logic                         cam_busy;
  logic                         cover_done;
  logic                         cover_unrepairable;
  logic [1:0]                   cover_row_valid;
  logic [1:0][ROW_W-1:0]        cover_row;
  logic [1:0][FIELD_W-1:0]      cover_col;

  logic                         started_q;
  logic                         cleared_q;
  logic                         cover_sent_q;
  logic [2:0]                   fails_q;
  logic [1:0]                   free_rows_q;
  logic [1:0]                   free_cols_q;
  logic [ROWS-1:0][DATA_W-1:0]  fail_map_q;
  logic                         clear;
  logic                         cover_start;

  assign clear = rst_n && !cleared_q;
  assign cover_start = rst_n && cleared_q && !cover_sent_q && finish && !cam_busy;

  fz_node_ra_cam #(
      .ROW_W  (ROW_W),
      .DATA_W (DATA_W),
      .ENTRIES(8)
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
      .ENTRIES(8)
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

  // Keep the fail map and the spares of the memory
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      cleared_q <= 1'b0;
      cover_sent_q <= 1'b0;
      fails_q <= '0;
      fail_map_q <= '0;
    end else begin
      cleared_q <= 1'b1;
      if (clear) begin
        free_rows_q <= free_rows;
        free_cols_q <= free_cols;
      end
      if (cover_start) begin
        cover_sent_q <= 1'b1;
      end
      if (fail_valid) begin
        fails_q <= fails_q + 1'b1;
        fail_map_q[fail_row] <= fail_map_q[fail_row] | fail_bits;
      end
    end
  end

  // Search every set of spare rows and columns for a cover
  logic cover_exists;

  always_comb begin
    cover_exists = 1'b0;
    for (int rows = 0; rows < (1 << ROWS); rows++) begin
      for (int cols = 0; cols < (1 << DATA_W); cols++) begin
        logic covered;
        covered = ($countones(ROWS'(rows)) <= free_rows_q) && ($countones(DATA_W'(cols)) <= free_cols_q);
        for (int row = 0; row < ROWS; row++) begin
          if (!rows[row] && ((fail_map_q[row] & ~DATA_W'(cols)) != '0)) begin
            covered = 1'b0;
          end
        end
        if (covered) begin
          cover_exists = 1'b1;
        end
      end
    end
  end

  // Check that the record covers the map with no more than the free spares
  logic record_covers;

  always_comb begin
    logic [DATA_W-1:0] repaired_cols;
    repaired_cols = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (cover_col[slot] != '0) begin
        repaired_cols[cover_col[slot]-1'b1] = 1'b1;
      end
    end
    record_covers = (2'(cover_row_valid[0]) + 2'(cover_row_valid[1]) <= free_rows_q) &&
                    (2'(cover_col[0] != '0) + 2'(cover_col[1] != '0) <= free_cols_q);
    for (int row = 0; row < ROWS; row++) begin
      if (!(cover_row_valid[0] && (cover_row[0] == ROW_W'(row))) &&
          !(cover_row_valid[1] && (cover_row[1] == ROW_W'(row))) &&
          ((fail_map_q[row] & ~repaired_cols) != '0)) begin
        record_covers = 1'b0;
      end
    end
  end

  // Inputs: reset first, at most MAX_FAILS nonzero fails before the cover
  always @* begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (free_rows <= 2'd2);
    assume (free_cols <= 2'd2);
    if (fail_valid) begin
      assume (fail_bits != '0);
      assume (cleared_q && !cover_sent_q && !cover_start);
      assume (fails_q < 3'(MAX_FAILS));
    end
  end

  // Repairable exactly when a cover exists, and then the record is one
  always @(posedge clk) begin
    if (rst_n && cover_done) begin
      assert (cover_unrepairable == !cover_exists);
    end
    if (rst_n && cover_done && !cover_unrepairable) begin
      assert (record_covers);
    end
  end

endmodule
