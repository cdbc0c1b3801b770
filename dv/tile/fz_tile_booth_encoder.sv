// Tile radix-4 Booth encoder

module fz_tile_booth_encoder (
    input  logic bit_high,
    input  logic bit_middle,
    input  logic bit_low,
    output logic select_one,
    output logic select_two,
    output logic negate
);

  assign select_one = bit_middle ^ bit_low;
  assign select_two = (bit_high & ~bit_middle & ~bit_low) | (~bit_high & bit_middle & bit_low);

  // Treat 111 as plus zero so that the row stays all zeros
  assign negate = bit_high & ~(bit_middle & bit_low);

endmodule
