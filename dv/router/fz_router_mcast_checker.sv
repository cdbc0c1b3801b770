// Router multicast VC checker

module fz_router_mcast_checker
  import fz_pkg::*;
#(
    parameter int unsigned DEPTH = MCAST_DEPTH,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned AHEAD_W = $clog2(MAX_PKT_FLITS + 1),
    localparam int unsigned ROOM_W = MCAST_DEPTH,
    localparam int unsigned CREDITS_W = $clog2(ROOM_W + 1)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input fz_flit_t [    DEPTH-1:0]                slot_q,
    input logic     [    DEPTH-1:0][NUM_PORTS-1:0] slot_ports_q,
    input logic     [    PTR_W-1:0]                free_ptr_q,
    input logic     [  COUNT_W-1:0]                count_q,
    input logic     [NUM_PORTS-1:0][  AHEAD_W-1:0] ahead_q,
    input logic     [NUM_PORTS-1:0][    PTR_W-1:0] branch_slot_q,
    input logic     [NUM_PORTS-1:0]                branch_active_q,
    input logic     [NUM_PORTS-1:0]                branch_done_q,
    input logic     [NUM_PORTS-1:0]                output_mcast_owned_next,
    input logic     [NUM_PORTS-1:0][   ROOM_W-1:0] output_mcast_room_next,
    input logic     [NUM_PORTS-1:0]                mcast_input_request,
    input logic                                    mcast_input_any_request
);

  logic       [NUM_PORTS-1:0]                owned_q;
  logic       [NUM_PORTS-1:0][CREDITS_W-1:0] credits_q;
  logic                                      nonempty;
  fz_header_t                                front_header;
  logic       [NUM_PORTS-1:0]                front_ports;
  logic       [NUM_PORTS-1:0]                expect_request;

  // Keep the output state of this cycle
  // The input clock stops only while every VC of the port is empty, and an
  // empty VC requests nothing, so the copy is current wherever it is read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        credits_q[o] <= CREDITS_W'(MCAST_DEPTH);
      end
    end else begin
      owned_q <= output_mcast_owned_next;
      for (int o = 0; o < NUM_PORTS; o++) begin
        credits_q[o] <= CREDITS_W'($countones(output_mcast_room_next[o]));
      end
    end
  end

  // Compute the request from this cycle's state, as stage 1 once did
  assign nonempty = (count_q != '0);
  assign front_header = fz_header_t'(slot_q[free_ptr_q].data);
  assign front_ports = slot_ports_q[free_ptr_q];

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (branch_done_q[o] || !front_ports[o] || !nonempty) begin
        expect_request[o] = 1'b0;
      end else if (branch_active_q[o]) begin
        expect_request[o] = (COUNT_W'(ahead_q[o]) < count_q) && (credits_q[o] != '0);
      end else begin
        expect_request[o] = !owned_q[o] && (32'(credits_q[o]) >= 32'(front_header.length) + 1);
      end
    end
  end

  // Registered requests equal the requests of the registered state
  assert property (@(posedge clk) disable iff (!rst_n) mcast_input_request == expect_request)
  else
    $error(
        "router multicast VC: request %b, registered state gives %b",
        $sampled(
            mcast_input_request
        ),
        $sampled(
            expect_request
        )
    );

  // An empty buffer between packets holds no branch state
  assert property (@(posedge clk) disable iff (!rst_n)
    (count_q == '0) && (branch_active_q == '0) |-> (branch_done_q == '0) && (ahead_q == '0))
  else $error("router multicast VC: branch state left in an empty buffer");

  // Each branch's slot is the free pointer plus the branch's lead
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_branch
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(branch_slot_q[o]) == (32'(free_ptr_q) + 32'(ahead_q[o])) % DEPTH)
    else
      $error(
          "router multicast VC: branch %0d slot %0d, free pointer %0d plus lead %0d",
          o,
          $sampled(
              branch_slot_q[o]
          ),
          $sampled(
              free_ptr_q
          ),
          $sampled(
              ahead_q[o]
          )
      );
  end

  // The VC arbiter's flag agrees with the request
  assert property (@(posedge clk) disable iff (!rst_n)
    mcast_input_any_request == (mcast_input_request != '0))
  else $error("router multicast VC: any-request flag differs from the request");

endmodule
