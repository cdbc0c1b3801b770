// Tile two-input multiplexer

module fz_tile_mux2 (
    input  logic select,
    input  logic in0,
    input  logic in1,
    output logic out
);

  assign out = (in1 & select) | (in0 & ~select);

endmodule
