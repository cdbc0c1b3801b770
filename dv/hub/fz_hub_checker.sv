// Hub protocol checker

module fz_hub_checker
  import fz_pkg::*;
#(
  parameter int unsigned SPAN = ROUTER_SPAN,
  parameter int unsigned MERGE_DEPTH = MAX_PKT_FLITS + RESP_DEPTH,
  localparam int unsigned NODES = SPAN * SPAN,
  localparam int unsigned SOURCES = 3,
  localparam int unsigned MERGE_COUNT_W = $clog2(MERGE_DEPTH + 1)
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  fz_flit_t                          router_hub_flit,
  input  fz_credit_t                        hub_router_credit,
  input  fz_flit_t                          hub_router_flit,
  input  fz_credit_t                        router_hub_credit,
  input  fz_flit_t [NODES-1:0]              hub_node_flit,
  input  logic [NODES-1:0]                  node_hub_ready,
  input  fz_flit_t [NODES-1:0]              node_hub_flit,
  input  logic [NODES-1:0]                  hub_node_ready,
  input  logic [NODES-1:0][SOURCES-1:0]     port_source_take,
  input  logic [1:0]                        ucast_in_ready,
  input  logic [$clog2(MCAST_DEPTH+1)-1:0]  mcast_count,
  input  logic [MERGE_COUNT_W-1:0]          merge_count,
  input  logic [CREDIT_W-1:0]               merge_credits,
  input  logic                              merge_push_valid,
  input  logic                              merge_push_ready
);

  localparam int unsigned OCC_W = 5;
  localparam int unsigned REQUEST_VCS = 3;

  logic [REQUEST_VCS-1:0]            link_in_packet_q;
  logic [REQUEST_VCS-1:0][OCC_W-1:0] link_occupancy_q;
  logic [NODES-1:0]                  node_in_packet_q;
  logic [NODES-1:0][VC_W-1:0]        node_packet_vc_q;
  logic [NODES-1:0]                  resp_in_packet_q;
  logic                              merge_busy_q;
  logic [NODES-1:0]                  merge_owner_q;
  logic                              out_in_packet_q;
  logic [OCC_W-1:0]                  resp_outstanding_q;

  logic [NODES-1:0]                  node_transfer;
  logic [NODES-1:0]                  resp_transfer;

  function automatic int unsigned request_depth(input int unsigned vc);
    return (vc == int'(VC_MCAST)) ? MCAST_DEPTH : UNICAST_DEPTH;
  endfunction

  for (genvar node = 0; node < NODES; node++) begin : g_transfer
    assign node_transfer[node] = hub_node_flit[node].valid && node_hub_ready[node];
    assign resp_transfer[node] = node_hub_flit[node].valid && hub_node_ready[node];
  end

  // Track link framing and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_in_packet_q <= '0;
      link_occupancy_q <= '0;
    end else begin
      for (int vc = 0; vc < REQUEST_VCS; vc++) begin
        if (router_hub_flit.valid && (router_hub_flit.vc == VC_W'(vc))) begin
          link_in_packet_q[vc] <= !router_hub_flit.tail;
        end
        link_occupancy_q[vc] <= link_occupancy_q[vc]
                              + OCC_W'(router_hub_flit.valid && (router_hub_flit.vc == VC_W'(vc)))
                              - OCC_W'(hub_router_credit[vc]);
      end
    end
  end

  // Track node deliveries and responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_in_packet_q <= '0;
      node_packet_vc_q <= '0;
      resp_in_packet_q <= '0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        if (node_transfer[node]) begin
          node_in_packet_q[node] <= !hub_node_flit[node].tail;
          node_packet_vc_q[node] <= hub_node_flit[node].vc;
        end
        if (resp_transfer[node]) begin
          resp_in_packet_q[node] <= !node_hub_flit[node].tail;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_busy_q <= 1'b0;
      merge_owner_q <= '0;
      out_in_packet_q <= 1'b0;
      resp_outstanding_q <= '0;
    end else begin
      if (|resp_transfer) begin
        merge_busy_q <= !(|(resp_transfer & node_tail_bits()));
        merge_owner_q <= resp_transfer;
      end
      if (hub_router_flit.valid) begin
        out_in_packet_q <= !hub_router_flit.tail;
      end
      resp_outstanding_q <= resp_outstanding_q + OCC_W'(hub_router_flit.valid)
                          - OCC_W'(router_hub_credit[VC_RESP]);
    end
  end

  function automatic logic [NODES-1:0] node_tail_bits();
    logic [NODES-1:0] bits;
    for (int node = 0; node < NODES; node++) begin
      bits[node] = node_hub_flit[node].tail;
    end
    return bits;
  endfunction

  // Link side
  a_no_response_input: assert property (@(posedge clk) disable iff (!rst_n)
    router_hub_flit.valid |-> (router_hub_flit.vc != VC_RESP))
    else $error("hub checker: request flit on the response VC");

  a_no_response_credit: assert property (@(posedge clk) disable iff (!rst_n)
    !hub_router_credit[VC_RESP])
    else $error("hub checker: credit returned on the response VC");

  for (genvar vc = 0; vc < REQUEST_VCS; vc++) begin : g_link
    a_link_framing: assert property (@(posedge clk) disable iff (!rst_n)
      (router_hub_flit.valid && (router_hub_flit.vc == VC_W'(vc)))
        |-> (router_hub_flit.head == !link_in_packet_q[vc]))
      else $error("hub checker: link framing error on VC %0d", vc);

    a_credit_within_depth: assert property (@(posedge clk) disable iff (!rst_n)
      link_occupancy_q[vc] <= OCC_W'(request_depth(vc)))
      else $error("hub checker: VC %0d holds more flits than its depth", vc);

    a_credit_for_flit: assert property (@(posedge clk) disable iff (!rst_n)
      hub_router_credit[vc] |-> (link_occupancy_q[vc] != '0))
      else $error("hub checker: VC %0d credit without a buffered flit", vc);
  end

  for (genvar vc = 0; vc < 2; vc++) begin : g_ucast_push
    a_ucast_push_accepted: assert property (@(posedge clk) disable iff (!rst_n)
      (router_hub_flit.valid && (router_hub_flit.vc == VC_W'(vc))) |-> ucast_in_ready[vc])
      else $error("hub checker: unicast buffer %0d overrun", vc);
  end

  a_mcast_count: assert property (@(posedge clk) disable iff (!rst_n)
    mcast_count <= ($bits(mcast_count))'(MCAST_DEPTH))
    else $error("hub checker: multicast buffer count out of range");

  // Node side
  for (genvar node = 0; node < NODES; node++) begin : g_node
    a_take_needs_ready: assert property (@(posedge clk) disable iff (!rst_n)
      (|port_source_take[node]) |-> (hub_node_flit[node].valid && node_hub_ready[node]))
      else $error("hub checker: node %0d flit taken without ready", node);

    a_transfer_taken: assert property (@(posedge clk) disable iff (!rst_n)
      node_transfer[node] |-> $onehot(port_source_take[node]))
      else $error("hub checker: node %0d transfer not taken from one source", node);

    a_node_framing: assert property (@(posedge clk) disable iff (!rst_n)
      node_transfer[node] |-> (hub_node_flit[node].head == !node_in_packet_q[node]))
      else $error("hub checker: node %0d delivery framing error", node);

    a_node_same_source: assert property (@(posedge clk) disable iff (!rst_n)
      (node_transfer[node] && node_in_packet_q[node])
        |-> (hub_node_flit[node].vc == node_packet_vc_q[node]))
      else $error("hub checker: node %0d packet mixes VCs", node);

    a_node_keeps_ready: assert property (@(posedge clk) disable iff (!rst_n)
      (node_in_packet_q[node] && hub_node_flit[node].valid) |-> node_hub_ready[node])
      else $error("hub checker: node %0d dropped ready inside a packet", node);

    a_resp_framing: assert property (@(posedge clk) disable iff (!rst_n)
      resp_transfer[node] |-> (node_hub_flit[node].head == !resp_in_packet_q[node]))
      else $error("hub checker: node %0d response framing error", node);

    a_merge_atomic: assert property (@(posedge clk) disable iff (!rst_n)
      resp_transfer[node] |-> (!merge_busy_q || merge_owner_q[node]))
      else $error("hub checker: response from node %0d interleaved", node);

    a_merge_keeps_ready: assert property (@(posedge clk) disable iff (!rst_n)
      (merge_busy_q && merge_owner_q[node]) |-> hub_node_ready[node])
      else $error("hub checker: ready to node %0d fell inside a response", node);

    a_merge_room: assert property (@(posedge clk) disable iff (!rst_n)
      (resp_transfer[node] && node_hub_flit[node].head)
        |-> ((32)'(merge_count) + (32)'(node_hub_flit[node].data[28:26]) + 1 <= MERGE_DEPTH))
      else $error("hub checker: response head from node %0d taken without room", node);
  end

  a_merge_push_fits: assert property (@(posedge clk) disable iff (!rst_n)
    merge_push_valid |-> merge_push_ready)
    else $error("hub checker: staged response flit refused by the merge buffer");

  a_merge_count: assert property (@(posedge clk) disable iff (!rst_n)
    (32)'(merge_count) <= MERGE_DEPTH)
    else $error("hub checker: response merge holds more flits than its depth");

  a_one_response: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(resp_transfer))
    else $error("hub checker: two responses taken in one cycle");

  // Router Local input
  a_out_vc: assert property (@(posedge clk) disable iff (!rst_n)
    hub_router_flit.valid |-> (hub_router_flit.vc == VC_RESP))
    else $error("hub checker: response sent on the wrong VC");

  a_out_framing: assert property (@(posedge clk) disable iff (!rst_n)
    hub_router_flit.valid |-> (hub_router_flit.head == !out_in_packet_q))
    else $error("hub checker: response link framing error");

  a_resp_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
    resp_outstanding_q <= OCC_W'(RESP_DEPTH))
    else $error("hub checker: more responses outstanding than router credits");

  a_resp_credit_for_flit: assert property (@(posedge clk) disable iff (!rst_n)
    router_hub_credit[VC_RESP] |-> (resp_outstanding_q != '0))
    else $error("hub checker: router credit without an outstanding response");

  a_merge_credits: assert property (@(posedge clk) disable iff (!rst_n)
    merge_credits <= CREDIT_W'(RESP_DEPTH))
    else $error("hub checker: response credit counter above depth");

  // Cover interesting cases
  c_mcast_full: cover property (@(posedge clk) disable iff (!rst_n)
    mcast_count == ($bits(mcast_count))'(MCAST_DEPTH));

  c_back_to_back_mcast: cover property (@(posedge clk) disable iff (!rst_n)
    (router_hub_flit.valid && router_hub_flit.vc == VC_MCAST && router_hub_flit.tail)
      ##1 (router_hub_flit.valid && router_hub_flit.vc == VC_MCAST && router_hub_flit.head));

  for (genvar node = 0; node < NODES; node++) begin : g_cover
    c_response_waits: cover property (@(posedge clk) disable iff (!rst_n)
      merge_busy_q && !merge_owner_q[node] && node_hub_flit[node].valid && node_hub_flit[node].head);

    c_head_refused: cover property (@(posedge clk) disable iff (!rst_n)
      hub_node_flit[node].valid && hub_node_flit[node].head && !node_hub_ready[node]);
  end

endmodule
