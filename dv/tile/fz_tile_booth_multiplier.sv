// Tile radix-4 Booth multiplier

module fz_tile_booth_multiplier
  import fz_tile_pkg::*;
(
    input  logic [    MUL_W-1:0] operand_a,
    input  logic [    MUL_W-1:0] operand_b,
    input  logic                 a_signed,
    input  logic                 b_signed,
    output logic [PRODUCT_W-1:0] product
);

  localparam int unsigned ROWS = MUL_W / 2 + 1;
  localparam int unsigned ROW_W = MUL_W + 2;
  localparam int unsigned MULTIPLIER_W = 2 * ROWS;

  logic [     ROW_W-1:0] multiplicand;
  logic [     ROW_W-1:0] multiplicand_lower;
  logic [MULTIPLIER_W:0] multiplier;
  logic [      ROWS-1:0] select_one;
  logic [      ROWS-1:0] select_two;
  logic [      ROWS-1:0] negate;
  logic [     ROW_W-1:0] partial            [ROWS];
  logic [ PRODUCT_W-1:0] aligned            [ROWS];
  logic [ PRODUCT_W-1:0] negate_row;
  logic [ PRODUCT_W-1:0] stage1_sum         [   2];
  logic [ PRODUCT_W-1:0] stage1_carry       [   2];
  logic [ PRODUCT_W-1:0] stage2_sum;
  logic [ PRODUCT_W-1:0] stage2_carry;
  logic [ PRODUCT_W-1:0] stage3_sum;
  logic [ PRODUCT_W-1:0] stage3_carry;
  logic                  unused_carry_out;

  // Extend both operands by their sign or by zero
  assign multiplicand = {{2{a_signed & operand_a[MUL_W-1]}}, operand_a};
  assign multiplier = {{2{b_signed & operand_b[MUL_W-1]}}, operand_b, 1'b0};
  assign multiplicand_lower = {multiplicand[ROW_W-2:0], 1'b0};

  // Encode overlapping multiplier triplets and select partial products, after
  // "Functional Units: Integer Arithmetic", section "Radix-4 Booth encoding table"
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    fz_tile_booth_encoder u_encoder (
        .bit_high  (multiplier[2*row+2]),
        .bit_middle(multiplier[2*row+1]),
        .bit_low   (multiplier[2*row]),
        .select_one(select_one[row]),
        .select_two(select_two[row]),
        .negate    (negate[row])
    );

    for (genvar position = 0; position < ROW_W; position++) begin : g_bit
      fz_tile_booth_select u_select (
          .select_one            (select_one[row]),
          .select_two            (select_two[row]),
          .negate                (negate[row]),
          .multiplicand_bit      (multiplicand[position]),
          .multiplicand_lower_bit(multiplicand_lower[position]),
          .product_bit           (partial[row][position])
      );
    end

    // Align each row at bit 2*row and sign-extend it to the product width
    for (genvar column = 0; column < PRODUCT_W; column++) begin : g_align
      if (column < 2 * row) begin : g_zero
        assign aligned[row][column] = 1'b0;
      end else if (column - 2 * row < ROW_W) begin : g_partial
        assign aligned[row][column] = partial[row][column-2*row];
      end else begin : g_sign
        assign aligned[row][column] = partial[row][ROW_W-1];
      end
    end
  end

  // Collect the two's complement increments of negated rows in one extra row
  for (genvar column = 0; column < PRODUCT_W; column++) begin : g_negate_row
    if (column % 2 == 0 && column / 2 < ROWS) begin : g_increment
      assign negate_row[column] = negate[column/2];
    end else begin : g_zero
      assign negate_row[column] = 1'b0;
    end
  end

  // Reduce ten rows to two in three levels of 4:2 compressors
  fz_tile_compressor42_row #(
      .WIDTH(PRODUCT_W)
  ) u_stage1_low (
      .row1     (aligned[0]),
      .row2     (aligned[1]),
      .row3     (aligned[2]),
      .row4     (aligned[3]),
      .sum_row  (stage1_sum[0]),
      .carry_row(stage1_carry[0])
  );

  fz_tile_compressor42_row #(
      .WIDTH(PRODUCT_W)
  ) u_stage1_high (
      .row1     (aligned[4]),
      .row2     (aligned[5]),
      .row3     (aligned[6]),
      .row4     (aligned[7]),
      .sum_row  (stage1_sum[1]),
      .carry_row(stage1_carry[1])
  );

  fz_tile_compressor42_row #(
      .WIDTH(PRODUCT_W)
  ) u_stage2 (
      .row1     (stage1_sum[0]),
      .row2     (stage1_carry[0]),
      .row3     (stage1_sum[1]),
      .row4     (stage1_carry[1]),
      .sum_row  (stage2_sum),
      .carry_row(stage2_carry)
  );

  fz_tile_compressor42_row #(
      .WIDTH(PRODUCT_W)
  ) u_stage3 (
      .row1     (stage2_sum),
      .row2     (stage2_carry),
      .row3     (aligned[8]),
      .row4     (negate_row),
      .sum_row  (stage3_sum),
      .carry_row(stage3_carry)
  );

  // Add the last two rows
  fz_tile_hc_adder #(
      .WIDTH(PRODUCT_W)
  ) u_final_adder (
      .operand_a(stage3_sum),
      .operand_b(stage3_carry),
      .carry_in (1'b0),
      .sum      (product),
      .carry_out(unused_carry_out)
  );

endmodule
