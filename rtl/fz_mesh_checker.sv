// Mesh reset checker

`ifndef SYNTHESIS

module fz_mesh_checker
  import fz_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  localparam int unsigned CLUSTERS = MESH_DIM * MESH_DIM;

  logic [CLUSTERS-1:0] cluster_rst_n;

  // Collect the retimed reset of every cluster tile. The names resolve upward
  // into the mesh that this checker is bound to, and stop at the cluster tile
  // because the node may be compiled on its own.
  for (genvar x = 0; x < MESH_DIM; x++) begin : g_x
    for (genvar y = 0; y < MESH_DIM; y++) begin : g_y
      assign cluster_rst_n[x*MESH_DIM+y] = fz_mesh.g_x[x].g_y[y].u_cluster.tile_rst_n;
    end
  end

  // Skip the first clock edge: a start with the reset already low gives the flops
  // no reset event before it. Testbench code, so the start value is declared.
  logic started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Every cluster tile leaves reset in the same cycle
  a_release_together :
  assert property (@(posedge clk) started_q |-> (&cluster_rst_n) || !(|cluster_rst_n));

  // Release after exactly the block stages
  a_release_late :
  assert property (@(posedge clk) (started_q && rst_n) [* BLOCK_RESET_STAGES + 1]
    |-> &cluster_rst_n);
  a_release_early :
  assert property (@(posedge clk) started_q && (|cluster_rst_n)
    |-> rst_n && $past(rst_n, BLOCK_RESET_STAGES));

endmodule

bind fz_mesh fz_mesh_checker u_checker (
  .clk  (clk),
  .rst_n(rst_n)
);

`endif
