// Router wormhole VC buffer

module fz_router_vc
  import fz_pkg::*;
#(
    parameter logic [VC_W-1:0] VC = VC_UNICAST,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned ROOM_W = MCAST_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Link write
    input logic                          link_vc_write,
    input fz_flit_t                      link_vc_flit,
    input logic     [     NUM_PORTS-1:0] route_vc_ports,
    input logic     [NUM_MESH_PORTS-1:0] route_vc_productive,

    // Output VC state of the next cycle
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]             output_vc_owned_next,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][ROOM_W-1:0] output_vc_room_next,

    // Stage 1 request and grant
    output logic [    NUM_PORTS-1:0] vc_input_request,
    output logic                     vc_input_any_request,
    output logic [         VC_W-1:0] vc_input_out_vc,
    output logic [$clog2(DEPTH)-1:0] vc_input_slot,
    output logic                     vc_input_head,
    output logic                     vc_input_tail,
    input  logic [    NUM_PORTS-1:0] input_vc_grant,

    // Credit upstream and buffer contents
    output logic                 vc_input_pop,
    output fz_flit_t [DEPTH-1:0] vc_input_slots,
    output logic                 vc_input_busy
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Front of the buffer next cycle, without and with this cycle's pop
  localparam int unsigned STAY = 0;
  localparam int unsigned ADVANCE = 1;
  localparam int unsigned FRONTS = 2;

  fz_flit_t [    DEPTH-1:0]                     slot_q;
  logic     [    DEPTH-1:0][     NUM_PORTS-1:0] slot_ports_q;
  logic     [    DEPTH-1:0][NUM_MESH_PORTS-1:0] slot_productive_q;
  logic     [    PTR_W-1:0]                     write_ptr_q;
  logic     [    PTR_W-1:0]                     read_ptr_q;
  logic     [  COUNT_W-1:0]                     count_q;
  logic                                         active_q;
  logic     [NUM_PORTS-1:0]                     out_port_q;
  logic     [     VC_W-1:0]                     out_vc_q;
  logic     [NUM_PORTS-1:0]                     request_q;
  logic                                         any_request_q;
  logic     [     VC_W-1:0]                     request_vc_q;

  logic     [    DEPTH-1:0]                     slot_head;
  logic     [    DEPTH-1:0]                     slot_tail;
  logic                                         front_head;
  logic                                         front_tail;
  logic     [    PTR_W-1:0]                     next_ptr;
  logic     [NUM_PORTS-1:0][       NUM_VCS-1:0] credit_next;
  logic     [NUM_PORTS-1:0][       NUM_VCS-1:0] free_next;
  logic     [  NUM_VCS-1:0][     NUM_PORTS-1:0] vc_credit_next;
  logic     [  NUM_VCS-1:0][     NUM_PORTS-1:0] vc_free_next;
  logic     [   FRONTS-1:0]                     front_valid;
  logic     [   FRONTS-1:0][     NUM_PORTS-1:0] front_ports;
  logic     [   FRONTS-1:0][NUM_MESH_PORTS-1:0] front_productive;
  logic     [   FRONTS-1:0][NUM_MESH_PORTS-1:0] adaptive_candidate;
  logic     [   FRONTS-1:0][NUM_MESH_PORTS-1:0] adaptive_pick;
  logic     [   FRONTS-1:0][        ROOM_W-1:0] x_room;
  logic     [   FRONTS-1:0][        ROOM_W-1:0] y_room;
  logic     [   FRONTS-1:0][     NUM_PORTS-1:0] head_request;
  logic     [   FRONTS-1:0][          VC_W-1:0] head_out_vc;
  logic     [   FRONTS-1:0][     NUM_PORTS-1:0] body_port;
  logic     [   FRONTS-1:0][          VC_W-1:0] body_vc;
  logic     [   FRONTS-1:0][     NUM_PORTS-1:0] body_request;
  logic     [   FRONTS-1:0]                     head_any;
  logic     [   FRONTS-1:0]                     body_any;
  logic     [NUM_PORTS-1:0]                     request_next;
  logic                                         any_request_next;
  logic     [     VC_W-1:0]                     request_vc_next;
  logic                                         granted;

  // Split the framing bits out of the slots
  for (genvar k = 0; k < DEPTH; k++) begin : g_slot
    assign slot_head[k] = slot_q[k].head;
    assign slot_tail[k] = slot_q[k].tail;
  end

  assign front_head = slot_head[read_ptr_q];
  assign front_tail = slot_tail[read_ptr_q];
  assign next_ptr   = (32'(read_ptr_q) == DEPTH - 1) ? '0 : read_ptr_q + 1'b1;
  assign granted    = (input_vc_grant != '0);

  // Flag output VCs that will be free or hold a credit
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_next[o][v] = output_vc_room_next[o][v][0];
        free_next[o][v] = credit_next[o][v] && !output_vc_owned_next[o][v];
        vc_credit_next[v][o] = credit_next[o][v];
        vc_free_next[v][o] = free_next[o][v];
      end
    end
  end

  // Find the next front flit's route
  // A flit written this cycle becomes the front when the buffer would be empty
  // without it.
  assign front_valid[STAY] = (count_q != '0) || link_vc_write;
  assign front_valid[ADVANCE] = (count_q > COUNT_W'(1)) || link_vc_write;

  always_comb begin
    if (count_q != '0) begin
      front_ports[STAY] = slot_ports_q[read_ptr_q];
      front_productive[STAY] = slot_productive_q[read_ptr_q];
    end else begin
      front_ports[STAY] = route_vc_ports;
      front_productive[STAY] = route_vc_productive;
    end
    if (count_q > COUNT_W'(1)) begin
      front_ports[ADVANCE] = slot_ports_q[next_ptr];
      front_productive[ADVANCE] = slot_productive_q[next_ptr];
    end else begin
      front_ports[ADVANCE] = route_vc_ports;
      front_productive[ADVANCE] = route_vc_productive;
    end
  end

  for (genvar f = 0; f < FRONTS; f++) begin : g_front
    // Choose the adaptive direction with more credits
    // At most one X and one Y direction are productive, so one compare settles it;
    // a tie goes to the X direction, which is also the XY choice. The rooms are
    // taken by the productive directions, which are known early, rather than by
    // the candidates, which wait for this cycle's grants.
    always_comb begin
      for (int d = 0; d < NUM_MESH_PORTS; d++) begin
        adaptive_candidate[f][d] = front_productive[f][d] && free_next[d][VC_UNICAST];
      end
    end

    assign x_room[f] = front_productive[f][PORT_EAST]
                     ? output_vc_room_next[PORT_EAST][VC_UNICAST]
                     : output_vc_room_next[PORT_WEST][VC_UNICAST];
    assign y_room[f] = front_productive[f][PORT_NORTH]
                     ? output_vc_room_next[PORT_NORTH][VC_UNICAST]
                     : output_vc_room_next[PORT_SOUTH][VC_UNICAST];

    always_comb begin
      adaptive_pick[f] = adaptive_candidate[f];
      if ((adaptive_candidate[f][PORT_EAST] || adaptive_candidate[f][PORT_WEST]) &&
          (adaptive_candidate[f][PORT_NORTH] || adaptive_candidate[f][PORT_SOUTH])) begin
        if ((y_room[f] & ~x_room[f]) != '0) begin
          adaptive_pick[f][PORT_EAST]  = 1'b0;
          adaptive_pick[f][PORT_WEST]  = 1'b0;
          adaptive_pick[f][PORT_SOUTH] = !adaptive_candidate[f][PORT_NORTH];
        end else begin
          adaptive_pick[f][PORT_NORTH] = 1'b0;
          adaptive_pick[f][PORT_SOUTH] = 1'b0;
          adaptive_pick[f][PORT_WEST]  = !adaptive_candidate[f][PORT_EAST];
        end
      end
    end

    // Bid for an output VC with a head
    // A unicast head takes the adaptive VC of a productive direction when one is
    // free, else the escape VC of its XY direction. The choice is made afresh every
    // cycle the head waits, so it can always fall back to the escape network.
    always_comb begin
      head_request[f] = '0;
      head_out_vc[f]  = VC;
      if (!front_valid[f]) begin
        head_request[f] = '0;
      end else if (VC == VC_RESP) begin
        for (int o = 0; o < NUM_PORTS; o++) begin
          head_request[f][o] = front_ports[f][o] && free_next[o][VC_RESP];
        end
      end else if (front_ports[f][PORT_LOCAL]) begin
        head_request[f][PORT_LOCAL] = free_next[PORT_LOCAL][VC];
      end else if (adaptive_pick[f] != '0) begin
        head_request[f][NUM_MESH_PORTS-1:0] = adaptive_pick[f];
        head_out_vc[f] = VC_UNICAST;
      end else begin
        for (int o = 0; o < NUM_MESH_PORTS; o++) begin
          head_request[f][o] = front_ports[f][o] && free_next[o][VC_ESCAPE];
        end
        head_out_vc[f] = VC_ESCAPE;
      end
    end

    // Bid for the held output VC with a body flit
    assign body_request[f] = {NUM_PORTS{front_valid[f]}} & body_port[f] &
                             vc_credit_next[body_vc[f]];

    // Flag any bid beside the bids themselves, to keep the OR off their path
    // An adaptive pick is empty exactly when no productive direction is free.
    always_comb begin
      if (!front_valid[f]) begin
        head_any[f] = 1'b0;
      end else if (VC == VC_RESP) begin
        head_any[f] = |(front_ports[f] & vc_free_next[VC_RESP]);
      end else if (front_ports[f][PORT_LOCAL]) begin
        head_any[f] = free_next[PORT_LOCAL][VC];
      end else begin
        head_any[f] = (adaptive_candidate[f] != '0) ||
                      |(front_ports[f][NUM_MESH_PORTS-1:0] &
                        vc_free_next[VC_ESCAPE][NUM_MESH_PORTS-1:0]);
      end
    end

    assign body_any[f] = |body_request[f];
  end

  // Hold the output of the packet in flight, or of the head granted now
  assign body_port[STAY] = out_port_q;
  assign body_vc[STAY] = out_vc_q;
  assign body_port[ADVANCE] = active_q ? out_port_q : request_q;
  assign body_vc[ADVANCE] = active_q ? out_vc_q : request_vc_q;

  // Select next cycle's request by this cycle's pop
  always_comb begin
    if (granted && !front_tail) begin
      request_next = body_request[ADVANCE];
      any_request_next = body_any[ADVANCE];
      request_vc_next = body_vc[ADVANCE];
    end else if (granted) begin
      request_next = head_request[ADVANCE];
      any_request_next = head_any[ADVANCE];
      request_vc_next = head_out_vc[ADVANCE];
    end else if (active_q) begin
      request_next = body_request[STAY];
      any_request_next = body_any[STAY];
      request_vc_next = body_vc[STAY];
    end else begin
      request_next = head_request[STAY];
      any_request_next = head_any[STAY];
      request_vc_next = head_out_vc[STAY];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      any_request_q <= 1'b0;
      request_vc_q <= VC;
    end else begin
      request_q <= request_next;
      any_request_q <= any_request_next;
      request_vc_q <= request_vc_next;
    end
  end

  assign vc_input_request = request_q;
  assign vc_input_any_request = any_request_q;
  assign vc_input_out_vc = request_vc_q;
  assign vc_input_slot = read_ptr_q;
  assign vc_input_head = front_head;
  assign vc_input_tail = front_tail;
  assign vc_input_pop = granted;
  assign vc_input_slots = slot_q;
  assign vc_input_busy = (count_q != '0);

  // Write flits from the link
  always_ff @(posedge clk) begin
    if (link_vc_write) begin
      slot_q[write_ptr_q] <= link_vc_flit;
      slot_ports_q[write_ptr_q] <= route_vc_ports;
      slot_productive_q[write_ptr_q] <= route_vc_productive;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (link_vc_write) begin
        write_ptr_q <= (32'(write_ptr_q) == DEPTH - 1) ? '0 : write_ptr_q + 1'b1;
      end
      if (granted) begin
        read_ptr_q <= next_ptr;
      end
      if (link_vc_write != granted) begin
        count_q <= granted ? count_q - 1'b1 : count_q + 1'b1;
      end
    end
  end

  // Hold the output VC from head to tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      out_port_q <= '0;
      out_vc_q   <= VC;
    end else if (granted) begin
      active_q <= !front_tail;
      if (!active_q) begin
        out_port_q <= request_q;
        out_vc_q   <= request_vc_q;
      end
    end
  end

endmodule
