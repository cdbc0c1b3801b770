// Mesh router

module fz_router
  import fz_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_DIM,
    parameter int unsigned MESH_Y = MESH_DIM,
    parameter int unsigned SPAN = ROUTER_SPAN
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic       [ROUTER_COORD_W-1:0] mesh_router_x,
    input  logic       [ROUTER_COORD_W-1:0] mesh_router_y,
    input  fz_flit_t   [     NUM_PORTS-1:0] link_router_flit,
    output fz_credit_t [     NUM_PORTS-1:0] router_link_credit,
    output fz_flit_t   [     NUM_PORTS-1:0] router_link_flit,
    input  fz_credit_t [     NUM_PORTS-1:0] link_router_credit
);

  localparam int unsigned SLOTS = UNICAST_DEPTH + ESCAPE_DEPTH + MCAST_DEPTH + RESP_DEPTH;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned PORT_W = $clog2(NUM_PORTS);
  localparam int unsigned ROOM_W = MCAST_DEPTH;

  logic       [NUM_PORTS-1:0]                            input_clk;
  logic       [NUM_PORTS-1:0]                            input_gate_busy;
  logic       [NUM_PORTS-1:0]                            input_gate_enable;

  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]             output_input_owned_next;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0][ROOM_W-1:0] output_input_room_next;

  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0]             input_alloc_request;
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0][SLOT_W-1:0] input_alloc_slot;
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0][  VC_W-1:0] input_alloc_vc;
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0]             input_alloc_head;
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0]             input_alloc_tail;
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0]             alloc_input_grant;

  logic       [NUM_PORTS-1:0]                            alloc_output_valid;
  logic       [NUM_PORTS-1:0][   PORT_W-1:0]             alloc_output_input;
  logic       [NUM_PORTS-1:0][   SLOT_W-1:0]             alloc_output_slot;
  logic       [NUM_PORTS-1:0][     VC_W-1:0]             alloc_output_vc;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]             alloc_output_vc_select;
  logic       [NUM_PORTS-1:0]                            alloc_output_head;
  logic       [NUM_PORTS-1:0]                            alloc_output_tail;

  fz_flit_t   [NUM_PORTS-1:0][    SLOTS-1:0]             input_output_slots;
  fz_credit_t [NUM_PORTS-1:0]                            input_link_credit;

  // Input ports behind their clock gates
  // The gate opens in reset, while a flit arrives or the buffers hold flits. Credits that
  // arrive for the port's output side are counted on the free-running clock.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input
    assign input_gate_enable[p] = link_router_flit[p].valid || input_gate_busy[p];

    fz_clk_gate u_clk_gate (
        .clk        (clk),
        .enable     (input_gate_enable[p]),
        .test_enable(!rst_n),
        .gated_clk  (input_clk[p])
    );

    fz_router_input #(
        .MESH_X (MESH_X),
        .MESH_Y (MESH_Y),
        .SPAN   (SPAN),
        .IN_PORT(p)
    ) u_input (
        .clk                    (input_clk[p]),
        .rst_n                  (rst_n),
        .mesh_input_router_x    (mesh_router_x),
        .mesh_input_router_y    (mesh_router_y),
        .link_input_flit        (link_router_flit[p]),
        .input_link_credit      (input_link_credit[p]),
        .output_input_owned_next(output_input_owned_next),
        .output_input_room_next (output_input_room_next),
        .input_alloc_request    (input_alloc_request[p]),
        .input_alloc_slot       (input_alloc_slot[p]),
        .input_alloc_vc         (input_alloc_vc[p]),
        .input_alloc_head       (input_alloc_head[p]),
        .input_alloc_tail       (input_alloc_tail[p]),
        .alloc_input_grant      (alloc_input_grant[p]),
        .input_output_slots     (input_output_slots[p]),
        .input_gate_busy        (input_gate_busy[p])
    );
  end

  // Register the credits sent upstream
  // Every credit leaves the router from a flop, so the upstream room flags get
  // nearly a whole period across the link. The register adds a cycle to the
  // credit loop, which the buffer depths in the package cover. It runs on the
  // free clock because an input's gate may close in the cycle after its pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      router_link_credit <= '0;
    end else begin
      router_link_credit <= input_link_credit;
    end
  end

  // Separable allocation, output side
  fz_router_alloc u_alloc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .input_alloc_request   (input_alloc_request),
      .input_alloc_slot      (input_alloc_slot),
      .input_alloc_vc        (input_alloc_vc),
      .input_alloc_head      (input_alloc_head),
      .input_alloc_tail      (input_alloc_tail),
      .alloc_input_grant     (alloc_input_grant),
      .alloc_output_valid    (alloc_output_valid),
      .alloc_output_input    (alloc_output_input),
      .alloc_output_slot     (alloc_output_slot),
      .alloc_output_vc       (alloc_output_vc),
      .alloc_output_vc_select(alloc_output_vc_select),
      .alloc_output_head     (alloc_output_head),
      .alloc_output_tail     (alloc_output_tail)
  );

  // Output ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_output
    fz_router_output u_output (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .alloc_output_valid     (alloc_output_valid[p]),
        .alloc_output_input     (alloc_output_input[p]),
        .alloc_output_slot      (alloc_output_slot[p]),
        .alloc_output_vc        (alloc_output_vc[p]),
        .alloc_output_vc_select (alloc_output_vc_select[p]),
        .alloc_output_head      (alloc_output_head[p]),
        .alloc_output_tail      (alloc_output_tail[p]),
        .input_output_slots     (input_output_slots),
        .output_link_flit       (router_link_flit[p]),
        .link_output_credit     (link_router_credit[p]),
        .output_input_owned_next(output_input_owned_next[p]),
        .output_input_room_next (output_input_room_next[p])
    );
  end

endmodule
