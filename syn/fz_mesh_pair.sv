// Two cluster tiles for synthesis

module fz_mesh_pair
  import fz_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Controller on the West port of tile (0,0)
  input  fz_flit_t                             ctrl_mesh_flit,
  output fz_credit_t                           mesh_ctrl_credit,
  output fz_flit_t                             mesh_ctrl_flit,
  input  fz_credit_t                           ctrl_mesh_credit,

  // Tiles of both clusters, West cluster first
  output fz_tile_ctl_t [2*NODES_PER_ROUTER-1:0] tile_ctl,
  input  fz_tile_sts_t [2*NODES_PER_ROUTER-1:0] tile_sts
);

  localparam int unsigned NODES = NODES_PER_ROUTER;

  fz_flit_t   [NUM_MESH_PORTS-1:0] west_in_flit;
  fz_credit_t [NUM_MESH_PORTS-1:0] west_in_credit;
  fz_flit_t   [NUM_MESH_PORTS-1:0] east_in_flit;
  fz_credit_t [NUM_MESH_PORTS-1:0] east_in_credit;

  // The outward edges carry nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  fz_flit_t   [NUM_MESH_PORTS-1:0] west_out_flit;
  fz_credit_t [NUM_MESH_PORTS-1:0] west_out_credit;
  fz_flit_t   [NUM_MESH_PORTS-1:0] east_out_flit;
  fz_credit_t [NUM_MESH_PORTS-1:0] east_out_credit;
  /* verilator lint_on UNUSEDSIGNAL */

  // Join the two tiles and close the edges
  always_comb begin
    west_in_flit = '0;
    west_in_credit = '0;
    east_in_flit = '0;
    east_in_credit = '0;

    west_in_flit[PORT_WEST] = ctrl_mesh_flit;
    west_in_credit[PORT_WEST] = ctrl_mesh_credit;
    west_in_flit[PORT_EAST] = east_out_flit[PORT_WEST];
    west_in_credit[PORT_EAST] = east_out_credit[PORT_WEST];
    east_in_flit[PORT_WEST] = west_out_flit[PORT_EAST];
    east_in_credit[PORT_WEST] = west_out_credit[PORT_EAST];
  end

  assign mesh_ctrl_flit = west_out_flit[PORT_WEST];
  assign mesh_ctrl_credit = west_out_credit[PORT_WEST];

  // Cluster tiles (0,0) and (1,0)
  fz_cluster_tile u_west (
    .clk               (clk),
    .rst_n             (rst_n),
    .mesh_tile_router_x(ROUTER_COORD_W'(0)),
    .mesh_tile_router_y(ROUTER_COORD_W'(0)),
    .link_tile_flit    (west_in_flit),
    .tile_link_credit  (west_out_credit),
    .tile_link_flit    (west_out_flit),
    .link_tile_credit  (west_in_credit),
    .tile_ctl          (tile_ctl[NODES-1:0]),
    .tile_sts          (tile_sts[NODES-1:0])
  );

  fz_cluster_tile u_east (
    .clk               (clk),
    .rst_n             (rst_n),
    .mesh_tile_router_x(ROUTER_COORD_W'(1)),
    .mesh_tile_router_y(ROUTER_COORD_W'(0)),
    .link_tile_flit    (east_in_flit),
    .tile_link_credit  (east_out_credit),
    .tile_link_flit    (east_out_flit),
    .link_tile_credit  (east_in_credit),
    .tile_ctl          (tile_ctl[2*NODES-1:NODES]),
    .tile_sts          (tile_sts[2*NODES-1:NODES])
  );

endmodule
