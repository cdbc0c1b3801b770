// Router output port

module fz_router_output
  import fz_pkg::*;
#(
    localparam int unsigned SLOTS  = UNICAST_DEPTH + ESCAPE_DEPTH + MCAST_DEPTH + RESP_DEPTH,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned PORT_W = $clog2(NUM_PORTS),
    localparam int unsigned ROOM_W = MCAST_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Stage 1 grant
    input logic               alloc_output_valid,
    input logic [ PORT_W-1:0] alloc_output_input,
    input logic [ SLOT_W-1:0] alloc_output_slot,
    input logic [   VC_W-1:0] alloc_output_vc,
    input logic [NUM_VCS-1:0] alloc_output_vc_select,
    input logic               alloc_output_head,
    input logic               alloc_output_tail,

    // Crossbar sources
    input fz_flit_t [NUM_PORTS-1:0][SLOTS-1:0] input_output_slots,

    // Link
    output fz_flit_t   output_link_flit,
    input  fz_credit_t link_output_credit,

    // VC state of the next cycle, for the stage 1 flags
    output logic [NUM_VCS-1:0]             output_input_owned_next,
    output logic [NUM_VCS-1:0][ROOM_W-1:0] output_input_room_next
);

  logic     [NUM_VCS-1:0][ROOM_W-1:0] room_q;
  logic     [NUM_VCS-1:0]             owned_q;
  logic     [NUM_VCS-1:0]             vc_take;
  logic                               valid_s2_q;
  logic     [ PORT_W-1:0]             input_s2_q;
  logic     [ SLOT_W-1:0]             slot_s2_q;
  logic     [   VC_W-1:0]             vc_s2_q;
  // The stored VC field is replaced by the output VC.
  /* verilator lint_off UNUSEDSIGNAL */
  fz_flit_t                           xbar_flit_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count credits as a thermometer
  // Bit k of room_q is set while the downstream VC has room for k + 1 flits, so
  // every credit-sufficient flag of stage 1 is one flop. A returned credit is
  // registered here once, in the same edge that counts the grant.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_take[v] = alloc_output_vc_select[v];
      unique case ({
        link_output_credit[v], vc_take[v]
      })
        2'b10:   output_input_room_next[v] = {room_q[v][ROOM_W-2:0], 1'b1};
        2'b01:   output_input_room_next[v] = {1'b0, room_q[v][ROOM_W-1:1]};
        default: output_input_room_next[v] = room_q[v];
      endcase
      output_input_room_next[v] &= ROOM_W'((1 << vc_depth(v)) - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        room_q[v] <= ROOM_W'((1 << vc_depth(v)) - 1);
      end
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (link_output_credit[v] != vc_take[v]) begin
          room_q[v] <= output_input_room_next[v];
        end
      end
    end
  end

  // Own the VC from head to tail
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      output_input_owned_next[v] = owned_q[v];
      if (vc_take[v]) begin
        if (alloc_output_tail) begin
          output_input_owned_next[v] = 1'b0;
        end else if (alloc_output_head) begin
          output_input_owned_next[v] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else if (alloc_output_valid) begin
      owned_q <= output_input_owned_next;
    end
  end

  // Register the grant for stage 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= alloc_output_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_output_valid) begin
      input_s2_q <= alloc_output_input;
      slot_s2_q <= alloc_output_slot;
      vc_s2_q <= alloc_output_vc;
    end
  end

  // Drive the crossbar into the output register
  // The slot was freed by the grant one cycle ago; the upstream router cannot
  // refill it before its credit has passed the upstream credit register and
  // pipeline, so the read here still sees the granted flit.
  assign xbar_flit_s2 = input_output_slots[input_s2_q][slot_s2_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_link_flit <= '0;
    end else begin
      output_link_flit.valid <= valid_s2_q;
      if (valid_s2_q) begin
        output_link_flit.vc   <= vc_s2_q;
        output_link_flit.head <= xbar_flit_s2.head;
        output_link_flit.tail <= xbar_flit_s2.tail;
        output_link_flit.data <= xbar_flit_s2.data;
      end
    end
  end

endmodule
