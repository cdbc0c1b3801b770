// Router output port

module fz_router_output
  import fz_pkg::*;
#(
    localparam int unsigned SLOTS  = UNICAST_DEPTH + ESCAPE_DEPTH + MCAST_DEPTH + RESP_DEPTH,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned PORT_W = $clog2(NUM_PORTS)
) (
    input logic clk,
    input logic rst_n,

    // Stage 1 grant
    input logic              alloc_output_valid,
    input logic [PORT_W-1:0] alloc_output_input,
    input logic [SLOT_W-1:0] alloc_output_slot,
    input logic [  VC_W-1:0] alloc_output_vc,
    input logic              alloc_output_head,
    input logic              alloc_output_tail,

    // Crossbar sources
    input fz_flit_t [NUM_PORTS-1:0][SLOTS-1:0] input_output_slots,

    // Link
    output fz_flit_t   output_link_flit,
    input  fz_credit_t link_output_credit,

    // VC state for stage 1
    output logic [NUM_VCS-1:0]               output_input_owned,
    output logic [NUM_VCS-1:0][CREDIT_W-1:0] output_input_credits
);

  logic       [NUM_VCS-1:0][CREDIT_W-1:0] count_q;
  fz_credit_t                             credit_q;
  logic       [NUM_VCS-1:0]               owned_q;
  logic                                   valid_s2_q;
  logic       [ PORT_W-1:0]               input_s2_q;
  logic       [ SLOT_W-1:0]               slot_s2_q;
  logic       [   VC_W-1:0]               vc_s2_q;
  // The stored VC field is replaced by the output VC.
  /* verilator lint_off UNUSEDSIGNAL */
  fz_flit_t                               xbar_flit_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count credits, including the one registered this cycle
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      output_input_credits[v] = count_q[v] + CREDIT_W'(credit_q[v]);
    end
  end

  assign output_input_owned = owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      credit_q <= link_output_credit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        count_q[v] <= CREDIT_W'(vc_depth(v));
      end
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (alloc_output_valid && (alloc_output_vc == VC_W'(v))) begin
          count_q[v] <= output_input_credits[v] - 1'b1;
        end else if (credit_q[v]) begin
          count_q[v] <= output_input_credits[v];
        end
      end
    end
  end

  // Own the VC from head to tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else if (alloc_output_valid) begin
      if (alloc_output_tail) begin
        owned_q[alloc_output_vc] <= 1'b0;
      end else if (alloc_output_head) begin
        owned_q[alloc_output_vc] <= 1'b1;
      end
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
