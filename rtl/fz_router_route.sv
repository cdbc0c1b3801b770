// Router route compute

// Only the VC and the addressing field choose a route.
/* verilator lint_off UNUSEDSIGNAL */
module fz_router_route
  import fz_pkg::*;
#(
    parameter int unsigned ROUTER_X = 0,
    parameter int unsigned ROUTER_Y = 0,
    parameter int unsigned MESH_X = MESH_DIM,
    parameter int unsigned MESH_Y = MESH_DIM,
    parameter int unsigned SPAN = ROUTER_SPAN,
    parameter int unsigned IN_PORT = PORT_LOCAL
) (
    input  fz_flit_t                      link_route_flit,
    output logic     [     NUM_PORTS-1:0] route_input_ports,
    output logic     [NUM_MESH_PORTS-1:0] route_input_productive
);

  // Tiles served by this router
  localparam int unsigned LOW_X = ROUTER_X * SPAN;
  localparam int unsigned HIGH_X = LOW_X + SPAN - 1;
  localparam int unsigned LOW_Y = ROUTER_Y * SPAN;
  localparam int unsigned HIGH_Y = LOW_Y + SPAN - 1;

  localparam bit HAS_NORTH = (ROUTER_Y + 1 < MESH_Y);
  localparam bit HAS_EAST = (ROUTER_X + 1 < MESH_X);
  localparam bit HAS_SOUTH = (ROUTER_Y > 0);
  localparam bit HAS_WEST = (ROUTER_X > 0);

  localparam bit ALONG_X = (IN_PORT == PORT_WEST) || (IN_PORT == PORT_EAST) ||
                           (IN_PORT == PORT_LOCAL);

  fz_header_t                     header;
  fz_ucast_addr_t                 ucast_addr;
  fz_mcast_addr_t                 mcast_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                           ucast_east;
  logic                           ucast_west;
  logic                           ucast_north;
  logic                           ucast_south;
  logic           [NUM_PORTS-1:0] ucast_ports;

  logic                           rect_in_x;
  logic                           rect_in_y;
  logic           [NUM_PORTS-1:0] mcast_ports;
  logic           [NUM_PORTS-1:0] resp_ports;

  assign header = fz_header_t'(link_route_flit.data);
  assign ucast_addr = fz_ucast_addr_t'(header.addressing);
  assign mcast_addr = fz_mcast_addr_t'(header.addressing);

  // Pick productive directions of a unicast packet
  // A destination outside the mesh is clamped to the edge router, which hands the
  // packet to its hub, so such a packet never waits on a missing neighbour.
  assign ucast_east = HAS_EAST && (32'(ucast_addr.tx) > HIGH_X);
  assign ucast_west = HAS_WEST && (32'(ucast_addr.tx) < LOW_X);
  assign ucast_north = HAS_NORTH && (32'(ucast_addr.ty) > HIGH_Y);
  assign ucast_south = HAS_SOUTH && (32'(ucast_addr.ty) < LOW_Y);

  // Order the unicast XY route
  always_comb begin
    ucast_ports = '0;
    if (ucast_east) begin
      ucast_ports[PORT_EAST] = 1'b1;
    end else if (ucast_west) begin
      ucast_ports[PORT_WEST] = 1'b1;
    end else if (ucast_north) begin
      ucast_ports[PORT_NORTH] = 1'b1;
    end else if (ucast_south) begin
      ucast_ports[PORT_SOUTH] = 1'b1;
    end else begin
      ucast_ports[PORT_LOCAL] = 1'b1;
    end
  end

  // Route responses toward router (0,0) and out of its West port
  always_comb begin
    resp_ports = '0;
    if (HAS_WEST) begin
      resp_ports[PORT_WEST] = 1'b1;
    end else if (HAS_SOUTH) begin
      resp_ports[PORT_SOUTH] = 1'b1;
    end else begin
      resp_ports[PORT_WEST] = 1'b1;
    end
  end

  // Build the multicast XY tree branches
  // The bounds reach the ends of the coordinate range on the edge routers, where
  // these compares are constant.
  /* verilator lint_off UNSIGNED */
  /* verilator lint_off CMPCONST */
  assign rect_in_x = (32'(mcast_addr.tx0) <= HIGH_X) && (32'(mcast_addr.tx1) >= LOW_X);
  assign rect_in_y = (32'(mcast_addr.ty0) <= HIGH_Y) && (32'(mcast_addr.ty1) >= LOW_Y);
  /* verilator lint_on CMPCONST */
  /* verilator lint_on UNSIGNED */

  always_comb begin
    mcast_ports = '0;
    mcast_ports[PORT_EAST] = ALONG_X && (IN_PORT != PORT_EAST) && HAS_EAST &&
                             (32'(mcast_addr.tx1) > HIGH_X);
    mcast_ports[PORT_WEST] = ALONG_X && (IN_PORT != PORT_WEST) && HAS_WEST &&
                             (32'(mcast_addr.tx0) < LOW_X);
    mcast_ports[PORT_NORTH] = rect_in_x && (ALONG_X || (IN_PORT == PORT_SOUTH)) &&
                              HAS_NORTH && (32'(mcast_addr.ty1) > HIGH_Y);
    mcast_ports[PORT_SOUTH] = rect_in_x && (ALONG_X || (IN_PORT == PORT_NORTH)) &&
                              HAS_SOUTH && (32'(mcast_addr.ty0) < LOW_Y);
    mcast_ports[PORT_LOCAL] = rect_in_x && rect_in_y;
  end

  // Select by VC
  always_comb begin
    route_input_productive = '0;
    unique case (link_route_flit.vc)
      VC_MCAST: begin
        route_input_ports = mcast_ports;
      end
      VC_RESP: begin
        route_input_ports = resp_ports;
      end
      default: begin
        route_input_ports = ucast_ports;
        route_input_productive[PORT_NORTH] = ucast_north;
        route_input_productive[PORT_EAST] = ucast_east;
        route_input_productive[PORT_SOUTH] = ucast_south;
        route_input_productive[PORT_WEST] = ucast_west;
      end
    endcase
  end

endmodule
