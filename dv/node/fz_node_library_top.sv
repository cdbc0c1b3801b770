// Test node as a Verilator library

module fz_node_library_top
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [COORD_W-1:0] tile_x,
    input logic [COORD_W-1:0] tile_y,

    input  fz_flit_t hub_node_flit,
    output logic     node_hub_ready,
    output fz_flit_t node_hub_flit,
    input  logic     hub_node_ready,

    output fz_tile_ctl_t node_tile_ctl,
    input  fz_tile_sts_t tile_node_sts
);

  logic clock_seen;
  logic node_clk;

  // Hold the node's clock low until the testbench first moves it. The library's
  // first evaluation runs with random port values, and a gated clock computed
  // from them would give the random start state a clock edge while reset is high.
  initial clock_seen = 1'b0;
  always @(clk) clock_seen = 1'b1;

  assign node_clk = clk && clock_seen;

  fz_node u_node (
      .clk           (node_clk),
      .rst_n         (rst_n),
      .tile_x        (tile_x),
      .tile_y        (tile_y),
      .hub_node_flit (hub_node_flit),
      .node_hub_ready(node_hub_ready),
      .node_hub_flit (node_hub_flit),
      .hub_node_ready(hub_node_ready),
      .node_tile_ctl (node_tile_ctl),
      .tile_node_sts (tile_node_sts)
  );

endmodule
