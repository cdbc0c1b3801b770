// Router input port

module fz_router_input
  import fz_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_DIM,
    parameter int unsigned MESH_Y = MESH_DIM,
    parameter int unsigned SPAN = ROUTER_SPAN,
    parameter int unsigned IN_PORT = PORT_LOCAL,
    localparam int unsigned SLOTS = UNICAST_DEPTH + ESCAPE_DEPTH + MCAST_DEPTH + RESP_DEPTH,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ROOM_W = MCAST_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Position in the mesh
    input logic [ROUTER_COORD_W-1:0] mesh_input_router_x,
    input logic [ROUTER_COORD_W-1:0] mesh_input_router_y,

    // Link
    input  fz_flit_t   link_input_flit,
    output fz_credit_t input_link_credit,

    // Output VC state of the next cycle
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]             output_input_owned_next,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][ROOM_W-1:0] output_input_room_next,

    // Stage 1 request per output and its flit
    output logic [NUM_PORTS-1:0]             input_alloc_request,
    output logic [NUM_PORTS-1:0][SLOT_W-1:0] input_alloc_slot,
    output logic [NUM_PORTS-1:0][  VC_W-1:0] input_alloc_vc,
    output logic [NUM_PORTS-1:0]             input_alloc_head,
    output logic [NUM_PORTS-1:0]             input_alloc_tail,
    input  logic [NUM_PORTS-1:0]             alloc_input_grant,

    // Buffer contents for the crossbar
    output fz_flit_t [SLOTS-1:0] input_output_slots,
    output logic                 input_gate_busy
);

  localparam int unsigned BASE_UNICAST = 0;
  localparam int unsigned BASE_ESCAPE = BASE_UNICAST + UNICAST_DEPTH;
  localparam int unsigned BASE_MCAST = BASE_ESCAPE + ESCAPE_DEPTH;
  localparam int unsigned BASE_RESP = BASE_MCAST + MCAST_DEPTH;
  localparam int unsigned UCAST_PTR_W = $clog2(UNICAST_DEPTH);
  localparam int unsigned ESCAPE_PTR_W = $clog2(ESCAPE_DEPTH);
  localparam int unsigned RESP_PTR_W = $clog2(RESP_DEPTH);
  localparam int unsigned MCAST_PTR_W = $clog2(MCAST_DEPTH);

  logic     [     NUM_PORTS-1:0]                              route_ports;
  logic     [NUM_MESH_PORTS-1:0]                              route_productive;
  logic     [       NUM_VCS-1:0]                              link_write;

  logic     [       NUM_VCS-1:0][  NUM_PORTS-1:0]             vc_request;
  logic     [       NUM_VCS-1:0][       VC_W-1:0]             vc_out_vc;
  logic     [       NUM_VCS-1:0][  NUM_PORTS-1:0]             vc_head;
  logic     [       NUM_VCS-1:0][  NUM_PORTS-1:0]             vc_tail;
  logic     [       NUM_VCS-1:0]                              vc_any_request;
  logic     [       NUM_VCS-1:0]                              vc_grant;
  logic     [       NUM_VCS-1:0][  NUM_PORTS-1:0]             vc_out_grant;
  logic     [       NUM_VCS-1:0]                              vc_pop;
  logic     [       NUM_VCS-1:0]                              vc_busy;

  logic                                                       ucast_head;
  logic                                                       ucast_tail;
  logic                                                       escape_head;
  logic                                                       escape_tail;
  logic                                                       resp_head;
  logic                                                       resp_tail;
  logic     [   UCAST_PTR_W-1:0]                              ucast_slot;
  logic     [  ESCAPE_PTR_W-1:0]                              escape_slot;
  logic     [    RESP_PTR_W-1:0]                              resp_slot;
  logic     [     NUM_PORTS-1:0][MCAST_PTR_W-1:0]             mcast_slot;
  fz_flit_t [ UNICAST_DEPTH-1:0]                              ucast_slots;
  fz_flit_t [  ESCAPE_DEPTH-1:0]                              escape_slots;
  fz_flit_t [   MCAST_DEPTH-1:0]                              mcast_slots;
  fz_flit_t [    RESP_DEPTH-1:0]                              resp_slots;
  logic     [     NUM_PORTS-1:0][    NUM_VCS-1:0][SLOT_W-1:0] vc_slot;

  logic     [     NUM_PORTS-1:0]                              mcast_head;
  logic     [     NUM_PORTS-1:0]                              mcast_tail;
  logic     [     NUM_PORTS-1:0]                              mcast_owned_next;
  logic     [     NUM_PORTS-1:0][     ROOM_W-1:0]             mcast_room_next;

  // Compute the route as the head is written
  fz_router_route #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .SPAN   (SPAN),
      .IN_PORT(IN_PORT)
  ) u_route (
      .mesh_route_router_x   (mesh_input_router_x),
      .mesh_route_router_y   (mesh_input_router_y),
      .link_route_flit       (link_input_flit),
      .route_input_ports     (route_ports),
      .route_input_productive(route_productive)
  );

  always_comb begin
    link_write = '0;
    if (link_input_flit.valid) begin
      link_write[link_input_flit.vc] = 1'b1;
    end
  end

  // Buffer the four VCs
  fz_router_vc #(
      .VC   (VC_UNICAST),
      .DEPTH(UNICAST_DEPTH)
  ) u_unicast (
      .clk                 (clk),
      .rst_n               (rst_n),
      .link_vc_write       (link_write[VC_UNICAST]),
      .link_vc_flit        (link_input_flit),
      .route_vc_ports      (route_ports),
      .route_vc_productive (route_productive),
      .output_vc_owned_next(output_input_owned_next),
      .output_vc_room_next (output_input_room_next),
      .vc_input_request    (vc_request[VC_UNICAST]),
      .vc_input_any_request(vc_any_request[VC_UNICAST]),
      .vc_input_out_vc     (vc_out_vc[VC_UNICAST]),
      .vc_input_slot       (ucast_slot),
      .vc_input_head       (ucast_head),
      .vc_input_tail       (ucast_tail),
      .input_vc_grant      (vc_out_grant[VC_UNICAST]),
      .vc_input_pop        (vc_pop[VC_UNICAST]),
      .vc_input_slots      (ucast_slots),
      .vc_input_busy       (vc_busy[VC_UNICAST])
  );

  fz_router_vc #(
      .VC   (VC_ESCAPE),
      .DEPTH(ESCAPE_DEPTH)
  ) u_escape (
      .clk                 (clk),
      .rst_n               (rst_n),
      .link_vc_write       (link_write[VC_ESCAPE]),
      .link_vc_flit        (link_input_flit),
      .route_vc_ports      (route_ports),
      .route_vc_productive (route_productive),
      .output_vc_owned_next(output_input_owned_next),
      .output_vc_room_next (output_input_room_next),
      .vc_input_request    (vc_request[VC_ESCAPE]),
      .vc_input_any_request(vc_any_request[VC_ESCAPE]),
      .vc_input_out_vc     (vc_out_vc[VC_ESCAPE]),
      .vc_input_slot       (escape_slot),
      .vc_input_head       (escape_head),
      .vc_input_tail       (escape_tail),
      .input_vc_grant      (vc_out_grant[VC_ESCAPE]),
      .vc_input_pop        (vc_pop[VC_ESCAPE]),
      .vc_input_slots      (escape_slots),
      .vc_input_busy       (vc_busy[VC_ESCAPE])
  );

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      mcast_owned_next[o] = output_input_owned_next[o][VC_MCAST];
      mcast_room_next[o]  = output_input_room_next[o][VC_MCAST];
    end
  end

  fz_router_mcast #(
      .DEPTH(MCAST_DEPTH)
  ) u_mcast (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .link_mcast_write       (link_write[VC_MCAST]),
      .link_mcast_flit        (link_input_flit),
      .route_mcast_ports      (route_ports),
      .output_mcast_owned_next(mcast_owned_next),
      .output_mcast_room_next (mcast_room_next),
      .mcast_input_request    (vc_request[VC_MCAST]),
      .mcast_input_any_request(vc_any_request[VC_MCAST]),
      .mcast_input_slot       (mcast_slot),
      .mcast_input_head       (mcast_head),
      .mcast_input_tail       (mcast_tail),
      .input_mcast_grant      (vc_out_grant[VC_MCAST]),
      .mcast_input_pop        (vc_pop[VC_MCAST]),
      .mcast_input_slots      (mcast_slots),
      .mcast_input_busy       (vc_busy[VC_MCAST])
  );

  assign vc_out_vc[VC_MCAST] = VC_MCAST;

  fz_router_vc #(
      .VC   (VC_RESP),
      .DEPTH(RESP_DEPTH)
  ) u_resp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .link_vc_write       (link_write[VC_RESP]),
      .link_vc_flit        (link_input_flit),
      .route_vc_ports      (route_ports),
      .route_vc_productive (route_productive),
      .output_vc_owned_next(output_input_owned_next),
      .output_vc_room_next (output_input_room_next),
      .vc_input_request    (vc_request[VC_RESP]),
      .vc_input_any_request(vc_any_request[VC_RESP]),
      .vc_input_out_vc     (vc_out_vc[VC_RESP]),
      .vc_input_slot       (resp_slot),
      .vc_input_head       (resp_head),
      .vc_input_tail       (resp_tail),
      .input_vc_grant      (vc_out_grant[VC_RESP]),
      .vc_input_pop        (vc_pop[VC_RESP]),
      .vc_input_slots      (resp_slots),
      .vc_input_busy       (vc_busy[VC_RESP])
  );

  // Give every output the framing of its flit
  assign vc_head[VC_UNICAST] = {NUM_PORTS{ucast_head}};
  assign vc_tail[VC_UNICAST] = {NUM_PORTS{ucast_tail}};
  assign vc_head[VC_ESCAPE] = {NUM_PORTS{escape_head}};
  assign vc_tail[VC_ESCAPE] = {NUM_PORTS{escape_tail}};
  assign vc_head[VC_MCAST] = mcast_head;
  assign vc_tail[VC_MCAST] = mcast_tail;
  assign vc_head[VC_RESP] = {NUM_PORTS{resp_head}};
  assign vc_tail[VC_RESP] = {NUM_PORTS{resp_tail}};

  // Pick one VC per cycle from the registered requests
  fz_rr_arb #(
      .N(NUM_VCS)
  ) u_vc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(vc_any_request),
      .advance(alloc_input_grant != '0),
      .grant  (vc_grant)
  );

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_out_grant[v] = vc_grant[v] ? alloc_input_grant : '0;
    end
  end

  // Present the chosen VC's flit to each output
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      vc_slot[o][VC_UNICAST] = SLOT_W'(BASE_UNICAST) + SLOT_W'(ucast_slot);
      vc_slot[o][VC_ESCAPE] = SLOT_W'(BASE_ESCAPE) + SLOT_W'(escape_slot);
      vc_slot[o][VC_MCAST] = SLOT_W'(BASE_MCAST) + SLOT_W'(mcast_slot[o]);
      vc_slot[o][VC_RESP] = SLOT_W'(BASE_RESP) + SLOT_W'(resp_slot);
    end
  end

  // Select the chosen VC with an AND-OR mux, because its grant is one-hot
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      input_alloc_request[o] = 1'b0;
      input_alloc_slot[o] = '0;
      input_alloc_vc[o] = '0;
      input_alloc_head[o] = 1'b0;
      input_alloc_tail[o] = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        input_alloc_request[o] |= vc_grant[v] && vc_request[v][o];
        input_alloc_slot[o] |= {SLOT_W{vc_grant[v]}} & vc_slot[o][v];
        input_alloc_vc[o] |= {VC_W{vc_grant[v]}} & vc_out_vc[v];
        input_alloc_head[o] |= vc_grant[v] && vc_head[v][o];
        input_alloc_tail[o] |= vc_grant[v] && vc_tail[v][o];
      end
    end
  end

  assign input_output_slots = {resp_slots, mcast_slots, escape_slots, ucast_slots};
  assign input_link_credit = vc_pop;
  assign input_gate_busy = (vc_busy != '0);

endmodule
