// Tile prefix cell

module fz_tile_prefix_cell (
    input  logic upper_generate,
    input  logic upper_propagate,
    input  logic lower_generate,
    input  logic lower_propagate,
    output logic group_generate,
    output logic group_propagate
);

  assign group_generate  = upper_generate | (upper_propagate & lower_generate);
  assign group_propagate = upper_propagate & lower_propagate;

endmodule
