// Tile 4:2 compressor row

module fz_tile_compressor42_row #(
    parameter int unsigned WIDTH = 32
) (
    input  logic [WIDTH-1:0] row1,
    input  logic [WIDTH-1:0] row2,
    input  logic [WIDTH-1:0] row3,
    input  logic [WIDTH-1:0] row4,
    output logic [WIDTH-1:0] sum_row,
    output logic [WIDTH-1:0] carry_row
);

  // Carries out of the top column are dropped, because the sum is taken modulo 2^WIDTH
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  WIDTH:0] column_carry;
  logic [WIDTH-1:0] carry_bit;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pass carry-out sideways to the next column, so the tree gains no level
  assign column_carry[0] = 1'b0;

  for (genvar column = 0; column < WIDTH; column++) begin : g_column
    fz_tile_compressor42 u_compressor (
        .in1      (row1[column]),
        .in2      (row2[column]),
        .in3      (row3[column]),
        .in4      (row4[column]),
        .carry_in (column_carry[column]),
        .sum      (sum_row[column]),
        .carry    (carry_bit[column]),
        .carry_out(column_carry[column+1])
    );
  end

  // Weight carries one column up and drop those past the top column
  assign carry_row = {carry_bit[WIDTH-2:0], 1'b0};

endmodule
