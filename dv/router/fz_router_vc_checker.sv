// Router wormhole VC checker

module fz_router_vc_checker
  import fz_pkg::*;
#(
    parameter logic [VC_W-1:0] VC = VC_UNICAST,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned ROOM_W = MCAST_DEPTH,
    localparam int unsigned CREDITS_W = $clog2(ROOM_W + 1)
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic [    DEPTH-1:0][     NUM_PORTS-1:0]             slot_ports_q,
    input logic [    DEPTH-1:0][NUM_MESH_PORTS-1:0]             slot_productive_q,
    input logic [    PTR_W-1:0]                                 read_ptr_q,
    input logic [  COUNT_W-1:0]                                 count_q,
    input logic                                                 active_q,
    input logic [NUM_PORTS-1:0]                                 out_port_q,
    input logic [     VC_W-1:0]                                 out_vc_q,
    input logic [NUM_PORTS-1:0][       NUM_VCS-1:0]             output_vc_owned_next,
    input logic [NUM_PORTS-1:0][       NUM_VCS-1:0][ROOM_W-1:0] output_vc_room_next,
    input logic [NUM_PORTS-1:0]                                 vc_input_request,
    input logic                                                 vc_input_any_request,
    input logic [     VC_W-1:0]                                 vc_input_out_vc,
    input logic [NUM_PORTS-1:0]                                 input_vc_grant
);

  logic [     NUM_PORTS-1:0][NUM_VCS-1:0]                owned_q;
  logic [     NUM_PORTS-1:0][NUM_VCS-1:0][CREDITS_W-1:0] credits_q;
  logic [     NUM_PORTS-1:0][NUM_VCS-1:0]                has_credit;
  logic [     NUM_PORTS-1:0][NUM_VCS-1:0]                is_free;
  logic                                                  nonempty;
  logic [     NUM_PORTS-1:0]                             front_ports;
  logic [NUM_MESH_PORTS-1:0]                             front_productive;
  logic [NUM_MESH_PORTS-1:0]                             candidate;
  logic [NUM_MESH_PORTS-1:0]                             pick;
  logic [     CREDITS_W-1:0]                             x_credits;
  logic [     CREDITS_W-1:0]                             y_credits;
  logic [     NUM_PORTS-1:0]                             expect_request;
  logic [          VC_W-1:0]                             expect_out_vc;

  // Keep the output state of this cycle
  // The input clock stops only while every VC of the port is empty, and an
  // empty VC requests nothing, so the copy is current wherever it is read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          credits_q[o][v] <= CREDITS_W'(vc_depth(v));
        end
      end
    end else begin
      owned_q <= output_vc_owned_next;
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          credits_q[o][v] <= CREDITS_W'($countones(output_vc_room_next[o][v]));
        end
      end
    end
  end

  // Compute the request from this cycle's state, as stage 1 once did
  assign nonempty = (count_q != '0);
  assign front_ports = slot_ports_q[read_ptr_q];
  assign front_productive = slot_productive_q[read_ptr_q];

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        has_credit[o][v] = (credits_q[o][v] != '0);
        is_free[o][v] = has_credit[o][v] && !owned_q[o][v];
      end
    end
    for (int d = 0; d < NUM_MESH_PORTS; d++) begin
      candidate[d] = front_productive[d] && is_free[d][VC_UNICAST];
    end
    x_credits = candidate[PORT_EAST] ? credits_q[PORT_EAST][VC_UNICAST]
                                     : credits_q[PORT_WEST][VC_UNICAST];
    y_credits = candidate[PORT_NORTH] ? credits_q[PORT_NORTH][VC_UNICAST]
                                      : credits_q[PORT_SOUTH][VC_UNICAST];
    pick = candidate;
    if ((candidate[PORT_EAST] || candidate[PORT_WEST]) &&
        (candidate[PORT_NORTH] || candidate[PORT_SOUTH])) begin
      pick = '0;
      if (y_credits > x_credits) begin
        pick[candidate[PORT_NORTH]?PORT_NORTH : PORT_SOUTH] = 1'b1;
      end else begin
        pick[candidate[PORT_EAST]?PORT_EAST : PORT_WEST] = 1'b1;
      end
    end

    expect_request = '0;
    expect_out_vc  = VC;
    if (!nonempty) begin
      expect_request = '0;
    end else if (active_q) begin
      expect_out_vc = out_vc_q;
      for (int o = 0; o < NUM_PORTS; o++) begin
        expect_request[o] = out_port_q[o] && has_credit[o][out_vc_q];
      end
    end else if (VC == VC_RESP) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        expect_request[o] = front_ports[o] && is_free[o][VC_RESP];
      end
    end else if (front_ports[PORT_LOCAL]) begin
      expect_request[PORT_LOCAL] = is_free[PORT_LOCAL][VC];
    end else if (pick != '0) begin
      expect_request[NUM_MESH_PORTS-1:0] = pick;
      expect_out_vc = VC_UNICAST;
    end else begin
      for (int o = 0; o < NUM_MESH_PORTS; o++) begin
        expect_request[o] = front_ports[o] && is_free[o][VC_ESCAPE];
      end
      expect_out_vc = VC_ESCAPE;
    end
  end

  // Registered requests equal the requests of the registered state
  assert property (@(posedge clk) disable iff (!rst_n) vc_input_request == expect_request)
  else
    $error(
        "router VC %0d: request %b, registered state gives %b",
        VC,
        $sampled(
            vc_input_request
        ),
        $sampled(
            expect_request
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n)
    (vc_input_request != '0) |-> (vc_input_out_vc == expect_out_vc))
  else
    $error(
        "router VC %0d: output VC %0d, registered state gives %0d",
        VC,
        $sampled(
            vc_input_out_vc
        ),
        $sampled(
            expect_out_vc
        )
    );

  // A wormhole flit bids for one output and is granted that one
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(vc_input_request))
  else $error("router VC %0d: request %b for several outputs", VC, vc_input_request);

  assert property (@(posedge clk) disable iff (!rst_n)
    (input_vc_grant != '0) |-> (input_vc_grant == vc_input_request))
  else $error("router VC %0d: grant %b for request %b", VC, input_vc_grant, vc_input_request);

  // The VC arbiter's flag agrees with the request
  assert property (@(posedge clk) disable iff (!rst_n)
    vc_input_any_request == (vc_input_request != '0))
  else $error("router VC %0d: any-request flag differs from the request", VC);

endmodule
