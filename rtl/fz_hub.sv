// Cluster hub

module fz_hub
  import fz_pkg::*;
#(
  parameter int unsigned SPAN = ROUTER_SPAN
) (
  input  logic                          clk,
  input  logic                          rst_n,

  // Router position in the mesh
  input  logic [ROUTER_COORD_W-1:0]     mesh_hub_router_x,
  input  logic [ROUTER_COORD_W-1:0]     mesh_hub_router_y,

  // Router Local output
  input  fz_flit_t                      router_hub_flit,
  output fz_credit_t                    hub_router_credit,

  // Router Local input
  output fz_flit_t                      hub_router_flit,
  input  fz_credit_t                    router_hub_credit,

  // Static tile types
  input  logic [SPAN*SPAN-1:0][3:0]     tile_hub_type,

  // Nodes
  output fz_flit_t [SPAN*SPAN-1:0]      hub_node_flit,
  input  logic [SPAN*SPAN-1:0]          node_hub_ready,
  input  fz_flit_t [SPAN*SPAN-1:0]      node_hub_flit,
  output logic [SPAN*SPAN-1:0]          hub_node_ready
);

  localparam int unsigned NODES = SPAN * SPAN;
  localparam int unsigned SPAN_SHIFT = $clog2(SPAN);
  localparam int unsigned UCAST_VCS = 2;
  localparam int unsigned SOURCES = UCAST_VCS + 1;
  localparam int unsigned SOURCE_MCAST = UCAST_VCS;
  localparam int unsigned UCAST_ENTRY_W = FLIT_W + 2 + NODES;
  localparam int unsigned UCAST_COUNT_W = $clog2(UNICAST_DEPTH + 1);
  localparam int unsigned MCAST_COUNT_W = $clog2(MCAST_DEPTH + 1);
  localparam int unsigned MERGE_DEPTH = MAX_PKT_FLITS + RESP_DEPTH;
  localparam int unsigned MERGE_COUNT_W = $clog2(MERGE_DEPTH + 1);

  typedef struct packed {
    logic              head;
    logic              tail;
    logic [FLIT_W-1:0] data;
    logic [NODES-1:0]  mask;
  } ucast_entry_t;

  // Only the addressing field steers a flit inside the hub.
  /* verilator lint_off UNUSEDSIGNAL */
  fz_header_t                          link_header;
  fz_ucast_addr_t                      link_ucast_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  fz_mcast_addr_t                      link_mcast_addr;
  logic [NODES-1:0]                    link_ucast_match;
  logic [NODES-1:0]                    link_mcast_match;
  logic [UCAST_VCS-1:0]                link_ucast_write;
  logic                                link_mcast_write;

  logic [UCAST_VCS-1:0]                ucast_clk;
  logic [UCAST_VCS-1:0]                ucast_out_valid;
  ucast_entry_t [UCAST_VCS-1:0]        ucast_out_entry;
  logic [UCAST_VCS-1:0]                ucast_pop;
  logic [UCAST_VCS-1:0]                ucast_discard;
  logic [UCAST_VCS-1:0][NODES-1:0]     ucast_target;
  logic [UCAST_VCS-1:0]                ucast_active_q;
  logic [UCAST_VCS-1:0][NODES-1:0]     ucast_target_q;

  logic [UCAST_VCS-1:0]                ucast_in_ready;

  // Buffer levels are read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [UCAST_VCS-1:0][UCAST_COUNT_W-1:0] ucast_count;
  logic [MERGE_COUNT_W-1:0]            merge_count;
  logic [CREDIT_W-1:0]                 merge_credits;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                mcast_clk;
  logic [NODES-1:0]                    mcast_port_valid;
  fz_flit_t [NODES-1:0]                mcast_port_flit;
  logic                                mcast_credit;
  logic [MCAST_COUNT_W-1:0]            mcast_count;

  logic [NODES-1:0][SOURCES-1:0]       source_port_valid;
  fz_flit_t [NODES-1:0][SOURCES-1:0]   source_port_flit;
  logic [NODES-1:0][SOURCES-1:0]       port_source_take;
  logic [SOURCES-1:0][NODES-1:0]       source_take;

  function automatic logic coord_within(input logic [COORD_W-1:0] coord,
                                        input logic [COORD_W-1:0] low,
                                        input logic [COORD_W-1:0] high);
    return (low <= coord) && (coord <= high);
  endfunction

  // Decode the link header
  assign link_header = fz_header_t'(router_hub_flit.data);
  assign link_ucast_addr = fz_ucast_addr_t'(link_header.addressing);
  assign link_mcast_addr = fz_mcast_addr_t'(link_header.addressing);

  for (genvar node_y = 0; node_y < SPAN; node_y++) begin : g_row
    for (genvar node_x = 0; node_x < SPAN; node_x++) begin : g_col
      localparam int unsigned NODE = node_y * SPAN + node_x;

      logic [COORD_W-1:0] tile_x;
      logic [COORD_W-1:0] tile_y;
      logic               in_rect;
      logic               type_match;

      // Place the node within its router's tiles
      assign tile_x = (COORD_W'(mesh_hub_router_x) << SPAN_SHIFT) | COORD_W'(node_x);
      assign tile_y = (COORD_W'(mesh_hub_router_y) << SPAN_SHIFT) | COORD_W'(node_y);

      assign link_ucast_match[NODE] = (link_ucast_addr.tx == tile_x)
                                   && (link_ucast_addr.ty == tile_y);

      assign in_rect = coord_within(tile_x, link_mcast_addr.tx0, link_mcast_addr.tx1)
                    && coord_within(tile_y, link_mcast_addr.ty0, link_mcast_addr.ty1);
      assign type_match = (link_mcast_addr.tile_type == TILE_TYPE_ANY)
                       || (link_mcast_addr.tile_type == tile_hub_type[NODE]);
      assign link_mcast_match[NODE] = in_rect && type_match;
    end
  end

  // Steer link flits by VC
  assign link_ucast_write[0] = router_hub_flit.valid && (router_hub_flit.vc == VC_UNICAST);
  assign link_ucast_write[1] = router_hub_flit.valid && (router_hub_flit.vc == VC_ESCAPE);
  assign link_mcast_write = router_hub_flit.valid && (router_hub_flit.vc == VC_MCAST);

  // Unicast and escape buffers
  for (genvar vc = 0; vc < UCAST_VCS; vc++) begin : g_ucast
    ucast_entry_t in_entry;
    logic         clock_enable;

    assign in_entry = '{
      head: router_hub_flit.head,
      tail: router_hub_flit.tail,
      data: router_hub_flit.data,
      mask: router_hub_flit.head ? link_ucast_match : '0
    };

    // Gate the buffer clock while it is empty and nothing arrives, never in reset
    // The buffer also needs edges while its push side is closed, because it
    // opens on the first edge after reset.
    assign clock_enable = link_ucast_write[vc] || ucast_out_valid[vc] || !ucast_in_ready[vc];

    fz_clk_gate u_clk_gate (
      .clk        (clk),
      .enable     (clock_enable),
      .test_enable(!rst_n),
      .gated_clk  (ucast_clk[vc])
    );

    fz_fifo #(
      .WIDTH(UCAST_ENTRY_W),
      .DEPTH(vc_depth(vc))
    ) u_fifo (
      .clk      (ucast_clk[vc]),
      .rst_n    (rst_n),
      .in_valid (link_ucast_write[vc]),
      .in_ready (ucast_in_ready[vc]),
      .in_data  (in_entry),
      .out_valid(ucast_out_valid[vc]),
      .out_ready(ucast_pop[vc]),
      .out_data (ucast_out_entry[vc]),
      .count    (ucast_count[vc])
    );

    // Follow the packet at the buffer head
    assign ucast_target[vc] = ucast_active_q[vc] ? ucast_target_q[vc] : ucast_out_entry[vc].mask;
    assign ucast_discard[vc] = ucast_out_valid[vc] && (ucast_target[vc] == '0);
    assign ucast_pop[vc] = ucast_discard[vc] || (|source_take[vc]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ucast_active_q[vc] <= 1'b0;
        ucast_target_q[vc] <= '0;
      end else if (ucast_pop[vc]) begin
        ucast_active_q[vc] <= !ucast_out_entry[vc].tail;
        ucast_target_q[vc] <= ucast_target[vc];
      end
    end

    // Offer the head-of-line packet to its node
    for (genvar node = 0; node < NODES; node++) begin : g_offer
      assign source_port_valid[node][vc] = ucast_out_valid[vc] && ucast_target[vc][node];
      assign source_port_flit[node][vc] = '{
        valid: source_port_valid[node][vc],
        vc: VC_W'(vc),
        head: ucast_out_entry[vc].head,
        tail: ucast_out_entry[vc].tail,
        data: ucast_out_entry[vc].data
      };
    end
  end

  // Multicast buffer, clocked through reset
  fz_clk_gate u_mcast_clk_gate (
    .clk        (clk),
    .enable     (link_mcast_write || (mcast_count != '0)),
    .test_enable(!rst_n),
    .gated_clk  (mcast_clk)
  );

  fz_hub_mcast #(
    .NODES(NODES),
    .DEPTH(MCAST_DEPTH)
  ) u_mcast (
    .clk              (mcast_clk),
    .rst_n            (rst_n),
    .link_mcast_valid (link_mcast_write),
    .link_mcast_head  (router_hub_flit.head),
    .link_mcast_tail  (router_hub_flit.tail),
    .link_mcast_data  (router_hub_flit.data),
    .link_mcast_mask  (link_mcast_match),
    .mcast_link_credit(mcast_credit),
    .mcast_port_valid (mcast_port_valid),
    .mcast_port_flit  (mcast_port_flit),
    .port_mcast_take  (source_take[SOURCE_MCAST]),
    .mcast_count      (mcast_count)
  );

  // Node ports
  for (genvar node = 0; node < NODES; node++) begin : g_port
    assign source_port_valid[node][SOURCE_MCAST] = mcast_port_valid[node];
    assign source_port_flit[node][SOURCE_MCAST] = mcast_port_flit[node];

    fz_hub_port #(
      .SOURCES(SOURCES)
    ) u_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .source_port_valid(source_port_valid[node]),
      .source_port_flit (source_port_flit[node]),
      .port_source_take (port_source_take[node]),
      .port_node_flit   (hub_node_flit[node]),
      .node_port_ready  (node_hub_ready[node])
    );

    for (genvar source = 0; source < SOURCES; source++) begin : g_take
      assign source_take[source][node] = port_source_take[node][source];
    end
  end

  // Return request credits as buffer slots free
  // The credits leave from a flop, so the hub's multicast release and node
  // handshakes stay off the router's room flags. The loop this adds is
  // covered by the buffer depths in the package.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hub_router_credit <= '0;
    end else begin
      hub_router_credit[VC_UNICAST] <= ucast_pop[0];
      hub_router_credit[VC_ESCAPE] <= ucast_pop[1];
      hub_router_credit[VC_MCAST] <= mcast_credit;
      hub_router_credit[VC_RESP] <= 1'b0;
    end
  end

  // Response merge
  fz_hub_merge #(
    .NODES(NODES),
    .DEPTH(MERGE_DEPTH)
  ) u_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .node_hub_flit    (node_hub_flit),
    .hub_node_ready   (hub_node_ready),
    .hub_router_flit  (hub_router_flit),
    .router_hub_credit(router_hub_credit[VC_RESP]),
    .merge_count      (merge_count),
    .merge_credits    (merge_credits)
  );

endmodule
