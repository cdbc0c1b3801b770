// Tile Booth partial product bit

module fz_tile_booth_select (
    input  logic select_one,
    input  logic select_two,
    input  logic negate,
    input  logic multiplicand_bit,
    input  logic multiplicand_lower_bit,
    output logic product_bit
);

  assign product_bit = ((select_one & multiplicand_bit)
                        | (select_two & multiplicand_lower_bit)) ^ negate;

endmodule
