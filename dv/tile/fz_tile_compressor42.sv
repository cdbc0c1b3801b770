// Tile 4:2 compressor

module fz_tile_compressor42 (
    input  logic in1,
    input  logic in2,
    input  logic in3,
    input  logic in4,
    input  logic carry_in,
    output logic sum,
    output logic carry,
    output logic carry_out
);

  logic pair_xor;
  logic all_xor;

  // Form the XOR of the four inputs
  assign pair_xor = in1 ^ in2;
  assign all_xor = pair_xor ^ in3 ^ in4;

  // Resolve sum and both carries with multiplexers, after "Functional Units: Integer
  // Arithmetic", section "Gate-level implementation of the 4:2 compressor"
  assign sum = all_xor ^ carry_in;
  assign carry_out = pair_xor ? in3 : in1;
  assign carry = all_xor ? carry_in : in4;

endmodule
