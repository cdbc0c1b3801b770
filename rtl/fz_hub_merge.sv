// Hub response merge

module fz_hub_merge
  import fz_pkg::*;
#(
  parameter int unsigned NODES = NODES_PER_ROUTER,
  parameter int unsigned DEPTH = MAX_PKT_FLITS + RESP_DEPTH,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // Nodes
  input  fz_flit_t [NODES-1:0]   node_hub_flit,
  output logic [NODES-1:0]       hub_node_ready,

  // Router Local input, response VC
  output fz_flit_t               hub_router_flit,
  input  logic                   router_hub_credit,

  output logic [COUNT_W-1:0]     merge_count,
  output logic [CREDIT_W-1:0]    merge_credits
);

  localparam int unsigned ENTRY_W = FLIT_W + 2;
  localparam int unsigned LENGTHS = 8;

  typedef struct packed {
    logic              head;
    logic              tail;
    logic [FLIT_W-1:0] data;
  } merge_entry_t;

  logic                 locked_q;
  logic [NODES-1:0]     lock_node_q;
  logic [NODES-1:0]     ready_q;
  logic                 credit_in_q;
  logic [CREDIT_W-1:0]  credits_q;
  logic                 out_valid_q;
  merge_entry_t         out_entry_q;
  logic                 stage_valid_q;
  merge_entry_t         stage_entry_q;

  logic [NODES-1:0]     head_request;
  logic [NODES-1:0]     grant;
  logic                 arb_advance;
  logic [NODES-1:0]     node_take;
  logic                 any_take;
  merge_entry_t         taken_entry;
  logic                 locked_next;
  logic [NODES-1:0]     lock_node_next;
  logic [COUNT_W:0]     free_slots;
  logic [LENGTHS:0]     head_room;
  logic [COUNT_W-1:0]   fifo_count;

  // The reserved room keeps the push side ready, and the bound checker
  // asserts that.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 fifo_out_valid;
  merge_entry_t         fifo_out_entry;
  logic                 send;

  // Take the flit of the node that holds ready
  // Ready comes from a register, so a node's packetizer never waits on the
  // arbiter. A node granted ready offers its head from the cycle before and
  // holds it, so it is taken in the first cycle of ready.
  assign hub_node_ready = ready_q;

  for (genvar node = 0; node < NODES; node++) begin : g_take
    assign node_take[node] = node_hub_flit[node].valid && ready_q[node];
  end

  assign any_take = |node_take;

  always_comb begin
    taken_entry = '0;
    for (int node = 0; node < NODES; node++) begin
      if (ready_q[node]) begin
        taken_entry.head = node_hub_flit[node].head;
        taken_entry.tail = node_hub_flit[node].tail;
        taken_entry.data = node_hub_flit[node].data;
      end
    end
  end

  // Offer heads that fit whole in the buffer in the next cycle
  // Room for the full packet is reserved at the head because the node sends
  // the rest of it on consecutive cycles and ready may not fall mid-packet.
  // The flit taken in this cycle is counted as held. A take needs room for one
  // flit more, so it only moves the compare along by one length, and the late
  // take selects between the two rooms of each node.
  assign merge_count = fifo_count + COUNT_W'(stage_valid_q);
  assign free_slots  = (COUNT_W + 1)'(DEPTH) - (COUNT_W + 1)'(merge_count);

  for (genvar length = 0; length <= LENGTHS; length++) begin : g_room
    assign head_room[length] = (free_slots > (COUNT_W + 1)'(length));
  end

  for (genvar node = 0; node < NODES; node++) begin : g_request
    logic [2:0] length;
    logic       fits;

    assign length = node_hub_flit[node].data[28:26];
    assign fits = any_take ? head_room[4'(length) + 4'd1] : head_room[4'(length)];
    assign head_request[node] = node_hub_flit[node].valid
                             && node_hub_flit[node].head
                             && !ready_q[node]
                             && fits;
  end

  // Hold the node until its tail
  assign locked_next = any_take ? !taken_entry.tail : locked_q;
  assign lock_node_next = any_take ? ready_q : lock_node_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      lock_node_q <= '0;
    end else if (any_take) begin
      locked_q <= locked_next;
      lock_node_q <= lock_node_next;
    end
  end

  // Pick one node per packet for the next cycle
  assign arb_advance = !locked_next && (|head_request);

  fz_rr_arb #(
    .N(NODES)
  ) u_arb (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(head_request),
    .advance(arb_advance),
    .grant  (grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= locked_next ? lock_node_next : grant;
    end
  end

  // Stage the taken flit
  // The buffer write is registered to keep the node's flit off the write
  // enables and data of every buffer slot. The staged flit counts as held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= any_take;
    end
  end

  always_ff @(posedge clk) begin
    if (any_take) begin
      stage_entry_q <= taken_entry;
    end
  end

  // Buffer merged flits
  fz_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (stage_valid_q),
    .in_ready (fifo_in_ready),
    .in_data  (stage_entry_q),
    .out_valid(fifo_out_valid),
    .out_ready(send),
    .out_data (fifo_out_entry),
    .count    (fifo_count)
  );

  // Send with a router credit
  assign send = fifo_out_valid && (credits_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_in_q <= 1'b0;
      credits_q <= CREDIT_W'(RESP_DEPTH);
    end else begin
      credit_in_q <= router_hub_credit;
      credits_q <= credits_q - CREDIT_W'(send) + CREDIT_W'(credit_in_q);
    end
  end

  assign merge_credits = credits_q;

  // Register the link output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      out_entry_q <= fifo_out_entry;
    end
  end

  assign hub_router_flit = '{
    valid: out_valid_q,
    vc: VC_RESP,
    head: out_entry_q.head,
    tail: out_entry_q.tail,
    data: out_entry_q.data
  };

endmodule
