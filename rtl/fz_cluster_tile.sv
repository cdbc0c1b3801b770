// Cluster tile

module fz_cluster_tile
  import fz_pkg::*;
#(
  parameter fz_boot_table_t BOOT_TABLE = BUILD_BOOT_TABLE
) (
  input  logic                                   clk,
  input  logic                                   rst_n,

  // Router position in the mesh
  input  logic         [ROUTER_COORD_W-1:0]      mesh_tile_router_x,
  input  logic         [ROUTER_COORD_W-1:0]      mesh_tile_router_y,

  // Mesh links
  input  fz_flit_t     [NUM_MESH_PORTS-1:0]      link_tile_flit,
  output fz_credit_t   [NUM_MESH_PORTS-1:0]      tile_link_credit,
  output fz_flit_t     [NUM_MESH_PORTS-1:0]      tile_link_flit,
  input  fz_credit_t   [NUM_MESH_PORTS-1:0]      link_tile_credit,

  // Tiles
  output fz_tile_ctl_t [NODES_PER_ROUTER-1:0]    tile_ctl,
  input  fz_tile_sts_t [NODES_PER_ROUTER-1:0]    tile_sts
);

  localparam int unsigned SPAN = ROUTER_SPAN;
  localparam int unsigned NODES = NODES_PER_ROUTER;
  localparam int unsigned SPAN_SHIFT = $clog2(SPAN);

  fz_flit_t   [NUM_PORTS-1:0]  link_router_flit;
  fz_credit_t [NUM_PORTS-1:0]  router_link_credit;
  fz_flit_t   [NUM_PORTS-1:0]  router_link_flit;
  fz_credit_t [NUM_PORTS-1:0]  link_router_credit;

  fz_flit_t                    hub_router_flit;
  fz_credit_t                  hub_router_credit;
  logic [NODES-1:0][3:0]       tile_hub_type;
  fz_flit_t [NODES-1:0]        hub_node_flit;
  logic [NODES-1:0]            node_hub_ready;
  fz_flit_t [NODES-1:0]        node_hub_flit;
  logic [NODES-1:0]            hub_node_ready;

  logic                        tile_rst_n;

  // Retime the core reset at the block boundary
  fz_reset_sync #(
    .STAGES(BLOCK_RESET_STAGES)
  ) u_reset_retime (
    .clk        (clk),
    .async_rst_n(rst_n),
    .sync_rst_n (tile_rst_n)
  );

  // Join mesh ports and the hub
  assign link_router_flit = {hub_router_flit, link_tile_flit};
  assign link_router_credit = {hub_router_credit, link_tile_credit};
  assign tile_link_flit = router_link_flit[NUM_MESH_PORTS-1:0];
  assign tile_link_credit = router_link_credit[NUM_MESH_PORTS-1:0];

  // Router
  fz_router #(
    .MESH_X(MESH_DIM),
    .MESH_Y(MESH_DIM),
    .SPAN  (SPAN)
  ) u_router (
    .clk               (clk),
    .rst_n             (tile_rst_n),
    .mesh_router_x     (mesh_tile_router_x),
    .mesh_router_y     (mesh_tile_router_y),
    .link_router_flit  (link_router_flit),
    .router_link_credit(router_link_credit),
    .router_link_flit  (router_link_flit),
    .link_router_credit(link_router_credit)
  );

  // Hub
  fz_hub #(
    .SPAN(SPAN)
  ) u_hub (
    .clk              (clk),
    .rst_n            (tile_rst_n),
    .mesh_hub_router_x(mesh_tile_router_x),
    .mesh_hub_router_y(mesh_tile_router_y),
    .router_hub_flit  (router_link_flit[PORT_LOCAL]),
    .hub_router_credit(hub_router_credit),
    .hub_router_flit  (hub_router_flit),
    .router_hub_credit(router_link_credit[PORT_LOCAL]),
    .tile_hub_type    (tile_hub_type),
    .hub_node_flit    (hub_node_flit),
    .node_hub_ready   (node_hub_ready),
    .node_hub_flit    (node_hub_flit),
    .hub_node_ready   (hub_node_ready)
  );

  // Test nodes
  for (genvar node_y = 0; node_y < SPAN; node_y++) begin : g_row
    for (genvar node_x = 0; node_x < SPAN; node_x++) begin : g_col
      localparam int unsigned NODE = node_y * SPAN + node_x;

      assign tile_hub_type[NODE] = tile_sts[NODE].tile_type;

      fz_node u_node (
        .clk           (clk),
        .rst_n         (tile_rst_n),
        .tile_x        ((COORD_W'(mesh_tile_router_x) << SPAN_SHIFT) | COORD_W'(node_x)),
        .tile_y        ((COORD_W'(mesh_tile_router_y) << SPAN_SHIFT) | COORD_W'(node_y)),
        .boot_program  (BOOT_TABLE.programs[tile_sts[NODE].tile_type]),
        .hub_node_flit (hub_node_flit[NODE]),
        .node_hub_ready(node_hub_ready[NODE]),
        .node_hub_flit (node_hub_flit[NODE]),
        .hub_node_ready(hub_node_ready[NODE]),
        .node_tile_ctl (tile_ctl[NODE]),
        .tile_node_sts (tile_sts[NODE])
      );
    end
  end

endmodule
