// Router wormhole VC buffer

module fz_router_vc
  import fz_pkg::*;
#(
    parameter logic [VC_W-1:0] VC = VC_UNICAST,
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Link write
    input logic                          link_vc_write,
    input fz_flit_t                      link_vc_flit,
    input logic     [     NUM_PORTS-1:0] route_vc_ports,
    input logic     [NUM_MESH_PORTS-1:0] route_vc_productive,

    // Output VC state
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]               output_vc_owned,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] output_vc_credits,

    // Stage 1 request and grant
    output logic [    NUM_PORTS-1:0] vc_input_request,
    output logic [         VC_W-1:0] vc_input_out_vc,
    output logic [$clog2(DEPTH)-1:0] vc_input_slot,
    input  logic [    NUM_PORTS-1:0] input_vc_grant,

    // Credit upstream and buffer contents
    output logic                 vc_input_pop,
    output fz_flit_t [DEPTH-1:0] vc_input_slots,
    output logic                 vc_input_busy
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  fz_flit_t [         DEPTH-1:0]                     slot_q;
  logic     [         DEPTH-1:0][     NUM_PORTS-1:0] slot_ports_q;
  logic     [         DEPTH-1:0][NUM_MESH_PORTS-1:0] slot_productive_q;
  logic     [         PTR_W-1:0]                     write_ptr_q;
  logic     [         PTR_W-1:0]                     read_ptr_q;
  logic     [       COUNT_W-1:0]                     count_q;
  logic                                              active_q;
  logic     [     NUM_PORTS-1:0]                     out_port_q;
  logic     [          VC_W-1:0]                     out_vc_q;

  // Only the framing bits of the front flit steer the VC.
  /* verilator lint_off UNUSEDSIGNAL */
  fz_flit_t                                          front_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [     NUM_PORTS-1:0]                     front_ports;
  logic     [NUM_MESH_PORTS-1:0]                     front_productive;
  logic                                              nonempty;
  logic     [     NUM_PORTS-1:0][       NUM_VCS-1:0] vc_free;
  logic     [     NUM_PORTS-1:0][       NUM_VCS-1:0] vc_credit;
  logic     [NUM_MESH_PORTS-1:0]                     adaptive_candidate;
  logic     [NUM_MESH_PORTS-1:0]                     adaptive_pick;
  logic                                              x_east;
  logic                                              y_north;
  logic     [      CREDIT_W-1:0]                     x_credits;
  logic     [      CREDIT_W-1:0]                     y_credits;
  logic     [     NUM_PORTS-1:0]                     head_request;
  logic     [          VC_W-1:0]                     head_out_vc;
  logic                                              granted;

  assign nonempty = (count_q != '0);
  assign front_flit = slot_q[read_ptr_q];
  assign front_ports = slot_ports_q[read_ptr_q];
  assign front_productive = slot_productive_q[read_ptr_q];

  // Flag output VCs that are free or hold a credit
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        vc_credit[o][v] = (output_vc_credits[o][v] != '0);
        vc_free[o][v]   = vc_credit[o][v] && !output_vc_owned[o][v];
      end
    end
  end

  // Choose the adaptive direction with more credits
  // At most one X and one Y direction are productive, so one compare settles it;
  // a tie goes to the X direction, which is also the XY choice.
  always_comb begin
    for (int d = 0; d < NUM_MESH_PORTS; d++) begin
      adaptive_candidate[d] = front_productive[d] && vc_free[d][VC_UNICAST];
    end
  end

  assign x_east = adaptive_candidate[PORT_EAST];
  assign y_north = adaptive_candidate[PORT_NORTH];
  assign x_credits = x_east ? output_vc_credits[PORT_EAST][VC_UNICAST]
                            : output_vc_credits[PORT_WEST][VC_UNICAST];
  assign y_credits = y_north ? output_vc_credits[PORT_NORTH][VC_UNICAST]
                             : output_vc_credits[PORT_SOUTH][VC_UNICAST];

  always_comb begin
    adaptive_pick = '0;
    if ((adaptive_candidate[PORT_EAST] || adaptive_candidate[PORT_WEST]) &&
        (adaptive_candidate[PORT_NORTH] || adaptive_candidate[PORT_SOUTH])) begin
      if (y_credits > x_credits) begin
        adaptive_pick[y_north?PORT_NORTH : PORT_SOUTH] = 1'b1;
      end else begin
        adaptive_pick[x_east?PORT_EAST : PORT_WEST] = 1'b1;
      end
    end else begin
      adaptive_pick = adaptive_candidate;
    end
  end

  // Bid for an output VC with the head
  // A unicast head takes the adaptive VC of a productive direction when one is
  // free, else the escape VC of its XY direction. The choice is made afresh every
  // cycle the head waits, so it can always fall back to the escape network.
  always_comb begin
    head_request = '0;
    head_out_vc  = VC;
    if (VC == VC_RESP) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        head_request[o] = front_ports[o] && vc_free[o][VC_RESP];
      end
    end else if (front_ports[PORT_LOCAL]) begin
      head_request[PORT_LOCAL] = vc_free[PORT_LOCAL][VC];
    end else if (adaptive_pick != '0) begin
      head_request[NUM_MESH_PORTS-1:0] = adaptive_pick;
      head_out_vc = VC_UNICAST;
    end else begin
      for (int o = 0; o < NUM_MESH_PORTS; o++) begin
        head_request[o] = front_ports[o] && vc_free[o][VC_ESCAPE];
      end
      head_out_vc = VC_ESCAPE;
    end
  end

  // Request the held output, or bid with the head
  always_comb begin
    vc_input_request = '0;
    vc_input_out_vc  = head_out_vc;
    if (active_q) begin
      vc_input_out_vc = out_vc_q;
      for (int o = 0; o < NUM_PORTS; o++) begin
        vc_input_request[o] = nonempty && out_port_q[o] && vc_credit[o][out_vc_q];
      end
    end else if (nonempty) begin
      vc_input_request = head_request;
    end
  end

  assign vc_input_slot = read_ptr_q;
  assign granted = (input_vc_grant != '0);
  assign vc_input_pop = granted;
  assign vc_input_slots = slot_q;
  assign vc_input_busy = nonempty;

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
        read_ptr_q <= (32'(read_ptr_q) == DEPTH - 1) ? '0 : read_ptr_q + 1'b1;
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
      active_q <= !front_flit.tail;
      if (!active_q) begin
        out_port_q <= input_vc_grant;
        out_vc_q   <= head_out_vc;
      end
    end
  end

endmodule
