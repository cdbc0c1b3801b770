// Router multicast VC buffer

module fz_router_mcast
  import fz_pkg::*;
#(
    parameter int unsigned DEPTH = MCAST_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Link write
    input logic                     link_mcast_write,
    input fz_flit_t                 link_mcast_flit,
    input logic     [NUM_PORTS-1:0] route_mcast_ports,

    // Output VC state
    input logic [NUM_PORTS-1:0]               output_mcast_owned,
    input logic [NUM_PORTS-1:0][CREDIT_W-1:0] output_mcast_credits,

    // Stage 1 request and grant, one branch per output
    output logic [NUM_PORTS-1:0]                    mcast_input_request,
    output logic [NUM_PORTS-1:0][$clog2(DEPTH)-1:0] mcast_input_slot,
    input  logic [NUM_PORTS-1:0]                    input_mcast_grant,

    // Credit upstream and buffer contents
    output logic                 mcast_input_pop,
    output fz_flit_t [DEPTH-1:0] mcast_input_slots,
    output logic                 mcast_input_busy
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned AHEAD_W = $clog2(MAX_PKT_FLITS + 1);

  fz_flit_t   [    DEPTH-1:0]                slot_q;
  logic       [    DEPTH-1:0][NUM_PORTS-1:0] slot_ports_q;
  logic       [NUM_PORTS-1:0]                write_ports_q;
  logic       [    PTR_W-1:0]                write_ptr_q;
  logic       [    PTR_W-1:0]                free_ptr_q;
  logic       [  COUNT_W-1:0]                count_q;
  logic       [NUM_PORTS-1:0][  AHEAD_W-1:0] ahead_q;
  logic       [NUM_PORTS-1:0]                branch_active_q;
  logic       [NUM_PORTS-1:0]                branch_done_q;

  logic       [NUM_PORTS-1:0]                write_ports;
  logic                                      nonempty;
  // The front flit's tail bit and the head's length field steer the branches.
  /* verilator lint_off UNUSEDSIGNAL */
  fz_flit_t                                  front_flit;
  fz_header_t                                front_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NUM_PORTS-1:0]                front_ports;
  logic       [ CREDIT_W-1:0]                packet_flits;
  logic       [NUM_PORTS-1:0][    PTR_W-1:0] branch_slot;
  fz_flit_t   [NUM_PORTS-1:0]                branch_flit;
  logic       [NUM_PORTS-1:0]                branch_ready;
  logic       [NUM_PORTS-1:0]                branch_sent;
  logic                                      free_front;

  assign nonempty = (count_q != '0);
  assign front_flit = slot_q[free_ptr_q];
  assign front_header = fz_header_t'(front_flit.data);
  assign front_ports = slot_ports_q[free_ptr_q];
  assign packet_flits = CREDIT_W'(front_header.length) + 1'b1;

  // Keep the head's branches with every flit of the packet
  assign write_ports = link_mcast_flit.head ? route_mcast_ports : write_ports_q;

  // Locate the next flit of each branch
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      logic [PTR_W:0] sum;
      sum = (PTR_W + 1)'(free_ptr_q) + (PTR_W + 1)'(ahead_q[o]);
      branch_slot[o] = (32'(sum) >= DEPTH) ? PTR_W'(32'(sum) - DEPTH) : PTR_W'(sum);
      branch_flit[o] = slot_q[branch_slot[o]];
      branch_ready[o] = (COUNT_W'(ahead_q[o]) < count_q);
    end
  end

  // Bid per branch
  // A branch that has not sent the head needs room for the whole packet in its
  // output VC and keeps that VC until the tail, so packets never interleave.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (branch_done_q[o] || !front_ports[o] || !nonempty) begin
        mcast_input_request[o] = 1'b0;
      end else if (branch_active_q[o]) begin
        mcast_input_request[o] = branch_ready[o] && (output_mcast_credits[o] != '0);
      end else begin
        mcast_input_request[o] = !output_mcast_owned[o] &&
                                 (output_mcast_credits[o] >= packet_flits);
      end
    end
  end

  assign mcast_input_slot  = branch_slot;
  assign mcast_input_slots = slot_q;
  assign mcast_input_busy  = nonempty;

  // Free the front slot once every branch has sent it
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      branch_sent[o] = !front_ports[o] || (ahead_q[o] != '0) || input_mcast_grant[o];
    end
  end

  assign free_front = nonempty && (&branch_sent);
  assign mcast_input_pop = free_front;

  // Write flits from the link
  always_ff @(posedge clk) begin
    if (link_mcast_write) begin
      slot_q[write_ptr_q] <= link_mcast_flit;
      slot_ports_q[write_ptr_q] <= write_ports;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ports_q <= '0;
    end else if (link_mcast_write && link_mcast_flit.head) begin
      write_ports_q <= route_mcast_ports;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      free_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (link_mcast_write) begin
        write_ptr_q <= (32'(write_ptr_q) == DEPTH - 1) ? '0 : write_ptr_q + 1'b1;
      end
      if (free_front) begin
        free_ptr_q <= (32'(free_ptr_q) == DEPTH - 1) ? '0 : free_ptr_q + 1'b1;
      end
      if (link_mcast_write != free_front) begin
        count_q <= free_front ? count_q - 1'b1 : count_q + 1'b1;
      end
    end
  end

  // Track each branch through the packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
      branch_active_q <= '0;
      branch_done_q <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (free_front && front_flit.tail) begin
          ahead_q[o] <= '0;
          branch_active_q[o] <= 1'b0;
          branch_done_q[o] <= 1'b0;
        end else begin
          if (input_mcast_grant[o] != (free_front && front_ports[o])) begin
            ahead_q[o] <= input_mcast_grant[o] ? ahead_q[o] + 1'b1 : ahead_q[o] - 1'b1;
          end
          if (input_mcast_grant[o]) begin
            branch_active_q[o] <= !branch_flit[o].tail;
            branch_done_q[o]   <= branch_flit[o].tail;
          end
        end
      end
    end
  end

endmodule
