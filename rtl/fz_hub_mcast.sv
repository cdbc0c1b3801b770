// Hub multicast replication buffer

module fz_hub_mcast
  import fz_pkg::*;
#(
    parameter  int unsigned NODES   = NODES_PER_ROUTER,
    parameter  int unsigned DEPTH   = MCAST_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Link side
    input  logic              link_mcast_valid,
    input  logic              link_mcast_head,
    input  logic              link_mcast_tail,
    input  logic [FLIT_W-1:0] link_mcast_data,
    input  logic [ NODES-1:0] link_mcast_mask,
    output logic              mcast_link_credit,

    // Node branches
    output logic     [NODES-1:0] mcast_port_valid,
    output fz_flit_t [NODES-1:0] mcast_port_flit,
    input  logic     [NODES-1:0] port_mcast_take,

    output logic [COUNT_W-1:0] mcast_count
);

  typedef struct packed {
    logic              head;
    logic              tail;
    logic [FLIT_W-1:0] data;
    logic [NODES-1:0]  mask;
  } mcast_entry_t;

  localparam int unsigned ENTRY_W = $bits(mcast_entry_t);

  mcast_entry_t                          slot_q             [DEPTH];
  logic         [  DEPTH-1:0]            write_ptr_q;
  logic         [  DEPTH-1:0]            base_ptr_q;
  logic         [COUNT_W-1:0]            count_q;
  logic                                  packet_active_q;
  logic         [  NODES-1:0]            pending_q;
  logic         [  NODES-1:0][DEPTH-1:0] read_ptr_q;

  logic         [  NODES-1:0][DEPTH-1:0] read_ptr_now;
  logic                                  buffer_empty;
  logic                                  buffer_full;
  // Only the tail and the mask of the base slot are read.
  /* verilator lint_off UNUSEDSIGNAL */
  mcast_entry_t                          base_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  mcast_entry_t [  NODES-1:0]            read_entry;
  logic         [  NODES-1:0]            pending_now;
  logic         [  NODES-1:0]            branch_present;
  logic         [  NODES-1:0]            branch_taken;
  logic         [  NODES-1:0]            base_need;
  logic                                  release_base;
  logic                                  release_tail;
  logic         [COUNT_W-1:0]            count_up;
  logic         [COUNT_W-1:0]            count_down;

  logic         [  DEPTH-1:0]            write_ptr_next;
  logic         [  DEPTH-1:0]            base_ptr_next;
  logic         [COUNT_W-1:0]            count_next;
  logic                                  packet_active_next;
  logic         [  NODES-1:0]            pending_next;
  logic         [  NODES-1:0][DEPTH-1:0] read_ptr_next;

  // Pointers are one-hot, so a step is a rotation and a slot read is an AND-OR.
  function automatic logic [DEPTH-1:0] ptr_inc(input logic [DEPTH-1:0] ptr);
    return {ptr[DEPTH-2:0], ptr[DEPTH-1]};
  endfunction

  // Decode buffer state
  assign buffer_empty = (count_q == '0);
  assign buffer_full  = (count_q == COUNT_W'(DEPTH));
  assign mcast_count  = count_q;

  // Point idle branches at the base slot
  // An idle branch reads from the base pointer instead of having its own pointer loaded with the
  // next base pointer, so the late base release never reaches the branch pointers.
  for (genvar node = 0; node < NODES; node++) begin : g_read_ptr
    assign read_ptr_now[node] = pending_q[node] ? read_ptr_q[node] : base_ptr_q;
  end

  // Read the base slot and each branch slot
  // Each bit is an AND-OR across one column of slots, written as a reduction so
  // that synthesis builds a tree. A loop of conditional ORs over the slots
  // became a chain of DEPTH multiplexers on the path into the credit.
  always_comb begin
    for (int bit_index = 0; bit_index < ENTRY_W; bit_index++) begin
      logic [DEPTH-1:0] column;
      for (int index = 0; index < DEPTH; index++) begin
        column[index] = slot_q[index][bit_index];
      end
      base_entry[bit_index] = |(column & base_ptr_q);
      for (int node = 0; node < NODES; node++) begin
        read_entry[node][bit_index] = pending_q[node] ? |(column & read_ptr_q[node])
                                                      : base_entry[bit_index];
      end
    end
  end

  // Offer each branch its next flit
  // A branch that is idle before a head takes its node mask straight from the
  // head at the base slot, so back-to-back packets leave without a bubble.
  for (genvar node = 0; node < NODES; node++) begin : g_branch
    assign pending_now[node] = packet_active_q ? pending_q[node]
                                               : (!buffer_empty && base_entry.mask[node]);
    assign branch_present[node] = (pending_q[node] ? ((read_ptr_q[node] & write_ptr_q) == '0)
                                                   : (base_ptr_q != write_ptr_q)) || buffer_full;
    assign mcast_port_valid[node] = pending_now[node] && branch_present[node];

    assign mcast_port_flit[node].valid = mcast_port_valid[node];
    assign mcast_port_flit[node].vc = VC_MCAST;
    assign mcast_port_flit[node].head = read_entry[node].head;
    assign mcast_port_flit[node].tail = read_entry[node].tail;
    assign mcast_port_flit[node].data = read_entry[node].data;

    assign branch_taken[node] = mcast_port_valid[node] && port_mcast_take[node];

    // Mark branches that still owe the base slot
    // Such a branch always has its flit present, so only its take is late.
    assign base_need[node] = pending_now[node]
                          && (!pending_q[node] || ((read_ptr_q[node] & base_ptr_q) != '0));

    // Advance the branch pointer
    assign pending_next[node] = pending_now[node] && !(branch_taken[node] && read_entry[node].tail);
    assign read_ptr_next[node] = branch_taken[node] ? ptr_inc(
        read_ptr_now[node]
    ) : read_ptr_now[node];
  end

  // Release the base slot once every branch has taken it
  assign release_base = !buffer_empty && (&(~base_need | port_mcast_take));
  assign release_tail = release_base && base_entry.tail;
  assign mcast_link_credit = release_base;

  // Update pointers and count
  // Both count neighbours come straight from the register, so the late release only selects.
  // They are written bit by bit, each bit flipping when every bit below it is set or clear,
  // because synthesis feeds the select of a sum and a difference into their carry chain.
  assign write_ptr_next = link_mcast_valid ? ptr_inc(write_ptr_q) : write_ptr_q;
  assign base_ptr_next = release_base ? ptr_inc(base_ptr_q) : base_ptr_q;

  always_comb begin
    for (int bit_index = 0; bit_index < COUNT_W; bit_index++) begin
      logic [COUNT_W-1:0] below;
      below = (COUNT_W'(1) << bit_index) - COUNT_W'(1);
      count_up[bit_index] = count_q[bit_index] ^ ((count_q & below) == below);
      count_down[bit_index] = count_q[bit_index] ^ ((count_q & below) == '0);
    end
  end
  assign count_next = (link_mcast_valid && !release_base) ? count_up
                    : (!link_mcast_valid && release_base) ? count_down
                    : count_q;
  assign packet_active_next = release_tail ? 1'b0 : !buffer_empty ? 1'b1 : packet_active_q;

  // Register control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= DEPTH'(1);
      base_ptr_q <= DEPTH'(1);
      count_q <= '0;
      packet_active_q <= 1'b0;
      pending_q <= '0;
      read_ptr_q <= {NODES{DEPTH'(1)}};
    end else begin
      write_ptr_q <= write_ptr_next;
      base_ptr_q <= base_ptr_next;
      count_q <= count_next;
      packet_active_q <= packet_active_next;
      pending_q <= pending_next;
      read_ptr_q <= read_ptr_next;
    end
  end

  // Store incoming flits
  always_ff @(posedge clk) begin
    if (link_mcast_valid) begin
      for (int index = 0; index < DEPTH; index++) begin
        if (write_ptr_q[index]) begin
          slot_q[index] <= '{
              head: link_mcast_head,
              tail: link_mcast_tail,
              data: link_mcast_data,
              mask: link_mcast_mask
          };
        end
      end
    end
  end

endmodule
