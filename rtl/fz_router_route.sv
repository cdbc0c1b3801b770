// Router route compute

// Only the VC and the addressing field choose a route.
/* verilator lint_off UNUSEDSIGNAL */
module fz_router_route
  import fz_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_DIM,
    parameter int unsigned MESH_Y = MESH_DIM,
    parameter int unsigned SPAN = ROUTER_SPAN,
    parameter int unsigned IN_PORT = PORT_LOCAL
) (
    input  logic     [ROUTER_COORD_W-1:0] mesh_route_router_x,
    input  logic     [ROUTER_COORD_W-1:0] mesh_route_router_y,
    input  fz_flit_t                      link_route_flit,
    output logic     [     NUM_PORTS-1:0] route_input_ports,
    output logic     [NUM_MESH_PORTS-1:0] route_input_productive
);

  // The tile bounds are a shift of the position, so SPAN must be a power of two
  localparam int unsigned SPAN_SHIFT = $clog2(SPAN);

  localparam bit ALONG_X = (IN_PORT == PORT_WEST) || (IN_PORT == PORT_EAST) ||
                           (IN_PORT == PORT_LOCAL);

  logic           [  COORD_W-1:0] low_x;
  logic           [  COORD_W-1:0] high_x;
  logic           [  COORD_W-1:0] low_y;
  logic           [  COORD_W-1:0] high_y;
  logic                           has_north;
  logic                           has_east;
  logic                           has_south;
  logic                           has_west;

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

  // Find the tiles served by this router
  assign low_x = COORD_W'(mesh_route_router_x) << SPAN_SHIFT;
  assign high_x = low_x | COORD_W'(SPAN - 1);
  assign low_y = COORD_W'(mesh_route_router_y) << SPAN_SHIFT;
  assign high_y = low_y | COORD_W'(SPAN - 1);

  // Find the neighbours present
  assign has_north = (32'(mesh_route_router_y) + 1 < MESH_Y);
  assign has_east = (32'(mesh_route_router_x) + 1 < MESH_X);
  assign has_south = (mesh_route_router_y != '0);
  assign has_west = (mesh_route_router_x != '0);

  assign header = fz_header_t'(link_route_flit.data);
  assign ucast_addr = fz_ucast_addr_t'(header.addressing);
  assign mcast_addr = fz_mcast_addr_t'(header.addressing);

  // Pick productive directions of a unicast packet
  // A destination outside the mesh is clamped to the edge router, which hands the
  // packet to its hub, so such a packet never waits on a missing neighbour.
  assign ucast_east = has_east && (ucast_addr.tx > high_x);
  assign ucast_west = has_west && (ucast_addr.tx < low_x);
  assign ucast_north = has_north && (ucast_addr.ty > high_y);
  assign ucast_south = has_south && (ucast_addr.ty < low_y);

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
    if (has_west) begin
      resp_ports[PORT_WEST] = 1'b1;
    end else if (has_south) begin
      resp_ports[PORT_SOUTH] = 1'b1;
    end else begin
      resp_ports[PORT_WEST] = 1'b1;
    end
  end

  // Build the multicast XY tree branches
  assign rect_in_x = (mcast_addr.tx0 <= high_x) && (mcast_addr.tx1 >= low_x);
  assign rect_in_y = (mcast_addr.ty0 <= high_y) && (mcast_addr.ty1 >= low_y);

  always_comb begin
    mcast_ports = '0;
    mcast_ports[PORT_EAST] = ALONG_X && (IN_PORT != PORT_EAST) && has_east &&
                             (mcast_addr.tx1 > high_x);
    mcast_ports[PORT_WEST] = ALONG_X && (IN_PORT != PORT_WEST) && has_west &&
                             (mcast_addr.tx0 < low_x);
    mcast_ports[PORT_NORTH] = rect_in_x && (ALONG_X || (IN_PORT == PORT_SOUTH)) &&
                              has_north && (mcast_addr.ty1 > high_y);
    mcast_ports[PORT_SOUTH] = rect_in_x && (ALONG_X || (IN_PORT == PORT_NORTH)) &&
                              has_south && (mcast_addr.ty0 < low_y);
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
