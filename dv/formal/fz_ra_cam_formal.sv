// Redundancy analysis CAM harness

module fz_ra_cam_formal
  import fz_ra_proof_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [1:0]        free_rows,
    input logic [1:0]        free_cols,
    input logic              fail_valid,
    input logic [ROW_W-1:0]  fail_row,
    input logic [DATA_W-1:0] fail_bits,
    input logic [ROWS-1:0]   witness_rows,
    input logic [DATA_W-1:0] witness_cols
);

  cam_state_t cam;
  logic       cam_busy;
  logic       started_q;
  logic       cleared_q;
  logic [1:0] free_rows_q;
  logic [1:0] free_cols_q;
  fail_map_t  fail_map_q;
  logic       clear;
  logic [1:0]              stage_valid_q;
  logic [1:0][ROW_W-1:0]   stage_row_q;
  logic [1:0][DATA_W-1:0]  stage_bits_q;
  logic [ROWS-1:0]         witness_rows_q;
  logic [DATA_W-1:0]       witness_cols_q;

  assign clear = rst_n && !cleared_q;

  fz_node_ra_cam #(
      .ROW_W  (ROW_W),
      .DATA_W (DATA_W),
      .ENTRIES(ENTRIES)
  ) u_cam (
      .clk                  (clk),
      .rst_n                (rst_n),
      .engine_ra_clear      (clear),
      .engine_ra_free_rows  (free_rows),
      .engine_ra_free_cols  (free_cols),
      .compare_ra_fail_valid(fail_valid),
      .compare_ra_fail_row  (fail_row),
      .compare_ra_fail_bits (fail_bits),
      .cam_entry_valid      (cam.entry_valid),
      .cam_entry_row        (cam.entry_row),
      .cam_entry_col_valid  (cam.entry_col_valid),
      .cam_entry_col        (cam.entry_col),
      .cam_must_row_count   (cam.must_row_count),
      .cam_must_row         (cam.must_row),
      .cam_must_col_count   (cam.must_col_count),
      .cam_must_col         (cam.must_col),
      .cam_free_rows        (cam.free_rows),
      .cam_free_cols        (cam.free_cols),
      .cam_unrepairable     (cam.unrepairable),
      .cam_busy             (cam_busy)
  );

  // Keep the spares, the fails in the two CAM stages and the map of the fails applied. The
  // map takes a fail in the cycle the CAM applies it.
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) begin
      witness_rows_q <= witness_rows;
      witness_cols_q <= witness_cols;
    end
    if (!rst_n) begin
      cleared_q <= 1'b0;
      fail_map_q <= '0;
      stage_valid_q <= '0;
    end else begin
      cleared_q <= 1'b1;
      stage_valid_q <= {stage_valid_q[0] && !clear, fail_valid && !clear};
      stage_row_q <= {stage_row_q[0], fail_row};
      stage_bits_q <= {stage_bits_q[0], fail_bits};
      if (clear) begin
        free_rows_q <= free_rows;
        free_cols_q <= free_cols;
        fail_map_q <= '0;
      end else if (stage_valid_q[1]) begin
        fail_map_q[stage_row_q[1]] <= fail_map_q[stage_row_q[1]] | stage_bits_q[1];
      end
    end
  end

  // Lowest four failing columns of each fail in the CAM
  logic [1:0][3:0]            stage_found;
  logic [1:0][3:0][COL_W-1:0] stage_index;
  logic [1:0]                 stage_more;

  always_comb begin
    for (int stage = 0; stage < 2; stage++) begin
      int unsigned seen;
      seen = 0;
      stage_found[stage] = '0;
      stage_index[stage] = '0;
      stage_more[stage] = 1'b0;
      for (int col = 0; col < DATA_W; col++) begin
        if (stage_bits_q[stage][col]) begin
          if (seen < 4) begin
            stage_found[stage][seen] = 1'b1;
            stage_index[stage][seen] = COL_W'(col);
          end else begin
            stage_more[stage] = 1'b1;
          end
          seen++;
        end
      end
    end
  end

  // The pick stage holds its fail, and the apply stage's match results, with the writes of
  // the fail ahead added, equal compares with the current state
  logic [ROWS-1:0]   row_set;
  logic [DATA_W-1:0] col_set;
  logic              pick_current;
  logic              apply_current;

  assign row_set = must_rows(cam);
  assign col_set = must_cols(cam);

  always_comb begin
    pick_current = (u_cam.pick_valid_q == stage_valid_q[0]);
    if (stage_valid_q[0]) begin
      pick_current = pick_current && (u_cam.pick_row_q == stage_row_q[0]) &&
                     (u_cam.pick_found_q == stage_found[0]) &&
                     (u_cam.pick_more_q == stage_more[0]);
      for (int pick = 0; pick < 4; pick++) begin
        if (stage_found[0][pick] && (u_cam.pick_index_q[pick] != stage_index[0][pick])) begin
          pick_current = 1'b0;
        end
      end
    end
    apply_current = (u_cam.apply_valid_q == stage_valid_q[1]);
    if (stage_valid_q[1] && !cam.unrepairable) begin
      apply_current = apply_current && (u_cam.apply_row_q == stage_row_q[1]) &&
                      (u_cam.apply_more_q == stage_more[1]) &&
                      (u_cam.row_is_must == row_set[stage_row_q[1]]);
      for (int pick = 0; pick < 4; pick++) begin
        if (stage_found[1][pick] && (u_cam.apply_index_q[pick] != stage_index[1][pick])) begin
          apply_current = 1'b0;
        end
        if (u_cam.pick_kept[pick] != (stage_found[1][pick] && !col_set[stage_index[1][pick]])) begin
          apply_current = 1'b0;
        end
        for (int entry = 0; entry < ENTRIES; entry++) begin
          for (int slot = 0; slot < 2; slot++) begin
            if (u_cam.pick_slot_same[pick][entry][slot] !=
                (cam.entry_col[entry][slot] == u_cam.apply_index_q[pick])) begin
              apply_current = 1'b0;
            end
          end
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_cam.row_same[entry] != (cam.entry_row[entry] == stage_row_q[1])) begin
          apply_current = 1'b0;
        end
      end
    end
  end

  // Inputs: reset first, then the clear, then nonzero fails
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
      assume (cleared_q);
    end
  end

  // The CAM state stands for the map of the fails applied, in every cycle after the clear
  always @(posedge clk) begin
    if (rst_n) begin
      assert (pick_current);
      assert (apply_current);
    end
    if (rst_n && cleared_q) begin
      assert ((free_rows_q <= 2'd2) && (free_cols_q <= 2'd2));
      assert (state_ok(cam, fail_map_q, free_rows_q, free_cols_q));
      assert (cover_ok(cam, fail_map_q, free_rows_q, free_cols_q, witness_rows_q, witness_cols_q));
    end
  end

endmodule
