// Router multicast VC buffer

module fz_router_mcast
  import fz_pkg::*;
#(
    parameter  int unsigned DEPTH  = MCAST_DEPTH,
    localparam int unsigned ROOM_W = MCAST_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Link write
    input logic                     link_mcast_write,
    input fz_flit_t                 link_mcast_flit,
    input logic     [NUM_PORTS-1:0] route_mcast_ports,

    // Output VC state of the next cycle
    input logic [NUM_PORTS-1:0]             output_mcast_owned_next,
    input logic [NUM_PORTS-1:0][ROOM_W-1:0] output_mcast_room_next,

    // Stage 1 request and grant, one branch per output
    output logic [NUM_PORTS-1:0]                    mcast_input_request,
    output logic                                    mcast_input_any_request,
    output logic [NUM_PORTS-1:0][$clog2(DEPTH)-1:0] mcast_input_slot,
    output logic [NUM_PORTS-1:0]                    mcast_input_head,
    output logic [NUM_PORTS-1:0]                    mcast_input_tail,
    input  logic [NUM_PORTS-1:0]                    input_mcast_grant,

    // Credit upstream and buffer contents
    output logic                 mcast_input_pop,
    output fz_flit_t [DEPTH-1:0] mcast_input_slots,
    output logic                 mcast_input_busy
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned AHEAD_W = $clog2(MAX_PKT_FLITS + 1);
  localparam int unsigned LENGTH_W = $clog2(MAX_PKT_FLITS);

  // Front of the buffer next cycle, without and with freeing this cycle's front
  localparam int unsigned STAY = 0;
  localparam int unsigned ADVANCE = 1;
  localparam int unsigned FRONTS = 2;

  fz_flit_t   [    DEPTH-1:0]                slot_q;
  logic       [    DEPTH-1:0][NUM_PORTS-1:0] slot_ports_q;
  logic       [NUM_PORTS-1:0]                write_ports_q;
  logic       [    PTR_W-1:0]                write_ptr_q;
  logic       [    PTR_W-1:0]                free_ptr_q;
  logic       [  COUNT_W-1:0]                count_q;
  logic       [NUM_PORTS-1:0][  AHEAD_W-1:0] ahead_q;
  logic       [NUM_PORTS-1:0][    PTR_W-1:0] branch_slot_q;
  logic       [NUM_PORTS-1:0]                branch_active_q;
  logic       [NUM_PORTS-1:0]                branch_done_q;
  logic       [NUM_PORTS-1:0]                request_q;
  logic                                      any_request_q;

  logic       [NUM_PORTS-1:0]                write_ports;
  logic                                      nonempty;
  // Only the heads' length fields steer the branches.
  /* verilator lint_off UNUSEDSIGNAL */
  fz_header_t                                link_header;
  fz_header_t [    DEPTH-1:0]                slot_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    DEPTH-1:0]                slot_head;
  logic       [    DEPTH-1:0]                slot_tail;
  logic       [    DEPTH-1:0][ LENGTH_W-1:0] slot_length;
  logic                                      front_tail;
  logic       [    PTR_W-1:0]                next_ptr;
  logic       [   FRONTS-1:0]                front_valid;
  logic       [   FRONTS-1:0][NUM_PORTS-1:0] front_ports;
  logic       [   FRONTS-1:0][ LENGTH_W-1:0] front_length;
  logic       [   FRONTS-1:0][NUM_PORTS-1:0] head_fits;
  logic       [NUM_PORTS-1:0][    PTR_W-1:0] branch_slot;
  logic       [NUM_PORTS-1:0]                branch_tail;
  logic       [NUM_PORTS-1:0][  COUNT_W-1:0] branch_waiting;
  logic       [NUM_PORTS-1:0]                branch_ready_held;
  logic       [NUM_PORTS-1:0]                branch_ready_sent;
  logic       [NUM_PORTS-1:0]                branch_sent;
  logic       [NUM_PORTS-1:0]                branch_behind;
  logic       [NUM_PORTS-1:0]                branch_credit;
  logic       [   FRONTS-1:0][NUM_PORTS-1:0] packet_room;
  logic       [NUM_PORTS-1:0]                request_next;
  logic                                      free_front;
  logic                                      packet_end;

  assign nonempty = (count_q != '0);

  // Split the framing and length fields out of the slots
  for (genvar k = 0; k < DEPTH; k++) begin : g_slot
    assign slot_header[k] = fz_header_t'(slot_q[k].data);
    assign slot_head[k]   = slot_q[k].head;
    assign slot_tail[k]   = slot_q[k].tail;
    assign slot_length[k] = slot_header[k].length;
  end

  assign front_tail = slot_tail[free_ptr_q];
  assign next_ptr = (32'(free_ptr_q) == DEPTH - 1) ? '0 : free_ptr_q + 1'b1;

  // Keep the head's branches with every flit of the packet
  assign write_ports = link_mcast_flit.head ? route_mcast_ports : write_ports_q;

  // Locate the next flit of each branch
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      branch_slot[o] = branch_slot_q[o];
      branch_tail[o] = slot_tail[branch_slot[o]];
      branch_waiting[o] = count_q - COUNT_W'(ahead_q[o]);
    end
  end

  assign mcast_input_slot  = branch_slot;
  assign mcast_input_slots = slot_q;
  assign mcast_input_busy  = nonempty;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      mcast_input_head[o] = slot_head[branch_slot[o]];
      mcast_input_tail[o] = branch_tail[o];
    end
  end

  // Free the front slot once every branch has sent it
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      branch_behind[o] = (ahead_q[o] != '0);
      branch_credit[o] = output_mcast_room_next[o][0];
    end
  end

  assign branch_sent = ~slot_ports_q[free_ptr_q] | branch_behind | input_mcast_grant;

  assign free_front = nonempty && (&branch_sent);
  assign packet_end = free_front && front_tail;
  assign mcast_input_pop = free_front;

  // Find the next front head
  // A flit written this cycle becomes the front when the buffer would be empty
  // without it.
  assign link_header = fz_header_t'(link_mcast_flit.data);
  assign front_valid[STAY] = nonempty || link_mcast_write;
  assign front_valid[ADVANCE] = (count_q > COUNT_W'(1)) || link_mcast_write;

  always_comb begin
    if (nonempty) begin
      front_ports[STAY]  = slot_ports_q[free_ptr_q];
      front_length[STAY] = slot_length[free_ptr_q];
    end else begin
      front_ports[STAY]  = write_ports;
      front_length[STAY] = link_header.length;
    end
    if (count_q > COUNT_W'(1)) begin
      front_ports[ADVANCE]  = slot_ports_q[next_ptr];
      front_length[ADVANCE] = slot_length[next_ptr];
    end else begin
      front_ports[ADVANCE]  = write_ports;
      front_length[ADVANCE] = link_header.length;
    end
  end

  // Check room for the whole packet of each candidate head
  // Bit L of the room thermometer is set with room for L + 1 flits, and a
  // packet of length field L has L + 1 flits.
  always_comb begin
    for (int f = 0; f < FRONTS; f++) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        packet_room[f][o] = output_mcast_room_next[o][$clog2(ROOM_W)'(front_length[f])];
      end
      head_fits[f] = {NUM_PORTS{front_valid[f]}} & front_ports[f] & ~output_mcast_owned_next &
                     packet_room[f];
    end
  end

  // Flag branches with a flit to send next cycle
  // A branch has a flit when it is behind the buffer's fill, counting this
  // cycle's write and, for a granted branch, this cycle's flit.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      branch_ready_held[o] = (branch_waiting[o] != '0) || link_mcast_write;
      branch_ready_sent[o] = (branch_waiting[o] > COUNT_W'(1)) ||
                             ((branch_waiting[o] == COUNT_W'(1)) && link_mcast_write);
    end
  end

  // Bid per branch for next cycle
  // A branch that has not sent the head needs room for the whole packet in its
  // output VC and keeps that VC until the tail, so packets never interleave.
  // The priority of granted, done, active and waiting branches is written as
  // masks over all branches at once, which keeps the simulation model small.
  always_comb begin
    if (packet_end) begin
      request_next = head_fits[ADVANCE];
    end else begin
      request_next = (input_mcast_grant & ~branch_tail & branch_ready_sent & branch_credit) |
                     (~input_mcast_grant & ~branch_done_q & branch_active_q &
                      branch_ready_held & branch_credit) |
                     (~input_mcast_grant & ~branch_done_q & ~branch_active_q & head_fits[STAY]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      any_request_q <= 1'b0;
    end else begin
      request_q <= request_next;
      any_request_q <= (request_next != '0);
    end
  end

  assign mcast_input_request = request_q;
  assign mcast_input_any_request = any_request_q;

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
        free_ptr_q <= next_ptr;
      end
      if (link_mcast_write != free_front) begin
        count_q <= free_front ? count_q - 1'b1 : count_q + 1'b1;
      end
    end
  end

  // Track each branch through the packet
  // The branch's slot is the free pointer plus its lead, kept as a register of
  // its own so that no adder sits ahead of the slot reads. It steps with the
  // branch's grant, and with a free that the branch takes no part in.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
      branch_slot_q <= '0;
      branch_active_q <= '0;
      branch_done_q <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (packet_end) begin
          ahead_q[o] <= '0;
          branch_slot_q[o] <= next_ptr;
          branch_active_q[o] <= 1'b0;
          branch_done_q[o] <= 1'b0;
        end else begin
          if (input_mcast_grant[o] || (free_front && !slot_ports_q[free_ptr_q][o])) begin
            branch_slot_q[o] <= (32'(branch_slot_q[o]) == DEPTH - 1) ? '0 : branch_slot_q[o] + 1'b1;
          end
          if (input_mcast_grant[o] != (free_front && slot_ports_q[free_ptr_q][o])) begin
            ahead_q[o] <= input_mcast_grant[o] ? ahead_q[o] + 1'b1 : ahead_q[o] - 1'b1;
          end
          if (input_mcast_grant[o]) begin
            branch_active_q[o] <= !branch_tail[o];
            branch_done_q[o]   <= branch_tail[o];
          end
        end
      end
    end
  end

endmodule
