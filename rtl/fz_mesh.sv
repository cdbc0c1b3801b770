// Mesh of cluster tiles

module fz_mesh
  import fz_pkg::*;
#(
  parameter fz_boot_table_t BOOT_TABLE = BUILD_BOOT_TABLE
) (
  input  logic                              clk,
  input  logic                              rst_n,

  // Controller on the West port of router (0,0)
  input  fz_flit_t                          ctrl_mesh_flit,
  output fz_credit_t                        mesh_ctrl_credit,
  output fz_flit_t                          mesh_ctrl_flit,
  input  fz_credit_t                        ctrl_mesh_credit,

  // Tiles, indexed by ty * TILE_GRID_DIM + tx
  output fz_tile_ctl_t [NUM_TILES-1:0]      tile_ctl,
  input  fz_tile_sts_t [NUM_TILES-1:0]      tile_sts
);

  localparam int unsigned SPAN = ROUTER_SPAN;
  localparam int unsigned NODES = NODES_PER_ROUTER;

  fz_flit_t     [NUM_MESH_PORTS-1:0] cluster_in_flit    [MESH_DIM][MESH_DIM];
  fz_credit_t   [NUM_MESH_PORTS-1:0] cluster_out_credit [MESH_DIM][MESH_DIM];
  fz_credit_t   [NUM_MESH_PORTS-1:0] cluster_in_credit  [MESH_DIM][MESH_DIM];
  fz_tile_ctl_t [NODES-1:0]          cluster_tile_ctl   [MESH_DIM][MESH_DIM];
  fz_tile_sts_t [NODES-1:0]          cluster_tile_sts   [MESH_DIM][MESH_DIM];

  // Edge ports facing outward carry nothing, so their outputs are left open.
  /* verilator lint_off UNUSEDSIGNAL */
  fz_flit_t     [NUM_MESH_PORTS-1:0] cluster_out_flit   [MESH_DIM][MESH_DIM];
  /* verilator lint_on UNUSEDSIGNAL */

  // Connect neighbours and close the edges
  always_comb begin
    for (int x = 0; x < MESH_DIM; x++) begin
      for (int y = 0; y < MESH_DIM; y++) begin
        cluster_in_flit[x][y] = '0;
        cluster_in_credit[x][y] = '0;

        if (y + 1 < MESH_DIM) begin
          cluster_in_flit[x][y][PORT_NORTH] = cluster_out_flit[x][y+1][PORT_SOUTH];
          cluster_in_credit[x][y][PORT_NORTH] = cluster_out_credit[x][y+1][PORT_SOUTH];
        end
        if (x + 1 < MESH_DIM) begin
          cluster_in_flit[x][y][PORT_EAST] = cluster_out_flit[x+1][y][PORT_WEST];
          cluster_in_credit[x][y][PORT_EAST] = cluster_out_credit[x+1][y][PORT_WEST];
        end
        if (y > 0) begin
          cluster_in_flit[x][y][PORT_SOUTH] = cluster_out_flit[x][y-1][PORT_NORTH];
          cluster_in_credit[x][y][PORT_SOUTH] = cluster_out_credit[x][y-1][PORT_NORTH];
        end
        if (x > 0) begin
          cluster_in_flit[x][y][PORT_WEST] = cluster_out_flit[x-1][y][PORT_EAST];
          cluster_in_credit[x][y][PORT_WEST] = cluster_out_credit[x-1][y][PORT_EAST];
        end
      end
    end

    cluster_in_flit[0][0][PORT_WEST] = ctrl_mesh_flit;
    cluster_in_credit[0][0][PORT_WEST] = ctrl_mesh_credit;
  end

  assign mesh_ctrl_flit = cluster_out_flit[0][0][PORT_WEST];
  assign mesh_ctrl_credit = cluster_out_credit[0][0][PORT_WEST];

  // Map cluster nodes to top-level tiles
  always_comb begin
    for (int x = 0; x < MESH_DIM; x++) begin
      for (int y = 0; y < MESH_DIM; y++) begin
        for (int node_y = 0; node_y < SPAN; node_y++) begin
          for (int node_x = 0; node_x < SPAN; node_x++) begin
            tile_ctl[(y * SPAN + node_y) * TILE_GRID_DIM + x * SPAN + node_x] =
                cluster_tile_ctl[x][y][node_y * SPAN + node_x];
            cluster_tile_sts[x][y][node_y * SPAN + node_x] =
                tile_sts[(y * SPAN + node_y) * TILE_GRID_DIM + x * SPAN + node_x];
          end
        end
      end
    end
  end

  // Cluster tiles
  for (genvar x = 0; x < MESH_DIM; x++) begin : g_x
    for (genvar y = 0; y < MESH_DIM; y++) begin : g_y
      // Keep the build's boot table in synthesis, whose block netlists take no
      // parameters
      fz_cluster_tile #(
`ifndef SYNTHESIS
        .BOOT_TABLE(BOOT_TABLE)
`endif
      ) u_cluster (
        .clk               (clk),
        .rst_n             (rst_n),
        .mesh_tile_router_x(ROUTER_COORD_W'(x)),
        .mesh_tile_router_y(ROUTER_COORD_W'(y)),
        .link_tile_flit    (cluster_in_flit[x][y]),
        .tile_link_credit  (cluster_out_credit[x][y]),
        .tile_link_flit    (cluster_out_flit[x][y]),
        .link_tile_credit  (cluster_in_credit[x][y]),
        .tile_ctl          (cluster_tile_ctl[x][y]),
        .tile_sts          (cluster_tile_sts[x][y])
      );
    end
  end

endmodule
