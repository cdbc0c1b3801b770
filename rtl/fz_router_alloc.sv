// Router output allocator

module fz_router_alloc
  import fz_pkg::*;
#(
    localparam int unsigned SLOTS  = UNICAST_DEPTH + ESCAPE_DEPTH + MCAST_DEPTH + RESP_DEPTH,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned PORT_W = $clog2(NUM_PORTS)
) (
    input logic clk,
    input logic rst_n,

    // Requests of the VC each input chose, indexed [input][output]
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]             input_alloc_request,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][SLOT_W-1:0] input_alloc_slot,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][  VC_W-1:0] input_alloc_vc,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]             input_alloc_head,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]             input_alloc_tail,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0]             alloc_input_grant,

    // Winner per output
    output logic [NUM_PORTS-1:0]              alloc_output_valid,
    output logic [NUM_PORTS-1:0][ PORT_W-1:0] alloc_output_input,
    output logic [NUM_PORTS-1:0][ SLOT_W-1:0] alloc_output_slot,
    output logic [NUM_PORTS-1:0][   VC_W-1:0] alloc_output_vc,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] alloc_output_vc_select,
    output logic [NUM_PORTS-1:0]              alloc_output_head,
    output logic [NUM_PORTS-1:0]              alloc_output_tail
);

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]              output_request;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]              output_grant;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_VCS-1:0] input_vc_select;

  // Decode each request's VC while the outputs arbitrate
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          input_vc_select[i][o][v] = (input_alloc_vc[i][o] == VC_W'(v));
        end
      end
    end
  end

  // Arbitrate each output among the inputs
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output
    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        output_request[o][i] = input_alloc_request[i][o];
      end
    end

    fz_rr_arb #(
        .N(NUM_PORTS)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(output_request[o]),
        .advance(1'b1),
        .grant  (output_grant[o])
    );
  end

  // Return grants to the inputs and select the winner's flit
  // The grant is one-hot, which lets an AND-OR mux select the winner. The
  // winner's VC also comes one-hot, so that the credit and owner updates of
  // the output need no compare after the grant.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      alloc_output_valid[o] = (output_grant[o] != '0);
      alloc_output_input[o] = '0;
      alloc_output_slot[o] = '0;
      alloc_output_vc[o] = '0;
      alloc_output_vc_select[o] = '0;
      alloc_output_head[o] = 1'b0;
      alloc_output_tail[o] = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        alloc_input_grant[i][o] = output_grant[o][i];
        alloc_output_input[o] |= {PORT_W{output_grant[o][i]}} & PORT_W'(i);
        alloc_output_slot[o] |= {SLOT_W{output_grant[o][i]}} & input_alloc_slot[i][o];
        alloc_output_vc[o] |= {VC_W{output_grant[o][i]}} & input_alloc_vc[i][o];
        alloc_output_vc_select[o] |= {NUM_VCS{output_grant[o][i]}} & input_vc_select[i][o];
        alloc_output_head[o] |= output_grant[o][i] && input_alloc_head[i][o];
        alloc_output_tail[o] |= output_grant[o][i] && input_alloc_tail[i][o];
      end
    end
  end

endmodule
