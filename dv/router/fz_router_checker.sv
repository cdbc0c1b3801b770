// Router checker

module fz_router_checker
  import fz_pkg::*;
#(
    localparam int unsigned SLOTS  = UNICAST_DEPTH + ESCAPE_DEPTH + MCAST_DEPTH + RESP_DEPTH,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned PORT_W = $clog2(NUM_PORTS),
    localparam int unsigned ROOM_W = MCAST_DEPTH
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input fz_flit_t   [NUM_PORTS-1:0]                          link_router_flit,
    input fz_credit_t [NUM_PORTS-1:0]                          router_link_credit,
    input fz_flit_t   [NUM_PORTS-1:0]                          router_link_flit,
    input fz_credit_t [NUM_PORTS-1:0]                          link_router_credit,
    input logic       [NUM_PORTS-1:0][NUM_VCS-1:0]             output_input_owned_next,
    input logic       [NUM_PORTS-1:0][NUM_VCS-1:0][ROOM_W-1:0] output_input_room_next,
    input logic       [NUM_PORTS-1:0]                          alloc_output_valid,
    input logic       [NUM_PORTS-1:0][ PORT_W-1:0]             alloc_output_input,
    input logic       [NUM_PORTS-1:0][ SLOT_W-1:0]             alloc_output_slot,
    input logic       [NUM_PORTS-1:0][   VC_W-1:0]             alloc_output_vc,
    input logic       [NUM_PORTS-1:0]                          alloc_output_head,
    input logic       [NUM_PORTS-1:0]                          alloc_output_tail,
    input fz_flit_t   [NUM_PORTS-1:0][  SLOTS-1:0]             input_output_slots
);

  localparam int unsigned COUNT_W = CREDIT_W + 1;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] held_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]              in_packet_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]              out_packet_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]              granted_packet_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][ PORT_W-1:0] owner_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] credits_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] credits_next;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]              owned_next;

  // Count each output VC's credits from the grants and the returned credits
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        credits_next[p][v] = credits_q[p][v]
                           - COUNT_W'(alloc_output_valid[p] && (alloc_output_vc[p] == VC_W'(v)))
                           + COUNT_W'(link_router_credit[p][v]);
        owned_next[p][v] = (alloc_output_valid[p] && (alloc_output_vc[p] == VC_W'(v)))
                         ? !alloc_output_tail[p] : granted_packet_q[p][v];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          credits_q[p][v] <= COUNT_W'(vc_depth(v));
        end
      end
    end else begin
      credits_q <= credits_next;
    end
  end

  // Track flits held in each input VC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          held_q[p][v] <= held_q[p][v]
                        + COUNT_W'(link_router_flit[p].valid && (link_router_flit[p].vc == VC_W'(v)))
                        - COUNT_W'(router_link_credit[p][v]);
        end
      end
    end
  end

  // Track framing on the links and the owner of each output VC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= '0;
      out_packet_q <= '0;
      granted_packet_q <= '0;
      owner_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (link_router_flit[p].valid) begin
          in_packet_q[p][link_router_flit[p].vc] <= !link_router_flit[p].tail;
        end
        if (router_link_flit[p].valid) begin
          out_packet_q[p][router_link_flit[p].vc] <= !router_link_flit[p].tail;
        end
        if (alloc_output_valid[p]) begin
          granted_packet_q[p][alloc_output_vc[p]] <= !alloc_output_tail[p];
          if (alloc_output_head[p]) begin
            owner_q[p][alloc_output_vc[p]] <= alloc_output_input[p];
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    fz_flit_t   granted_flit;
    fz_header_t granted_header;

    assign granted_flit   = input_output_slots[alloc_output_input[p]][alloc_output_slot[p]];
    assign granted_header = fz_header_t'(granted_flit.data);

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      // Credits stay within the depth of the downstream buffer
      assert property (@(posedge clk) disable iff (!rst_n) 32'(credits_next[p][v]) <= vc_depth(v))
      else $error("router output %0d VC %0d: credit returned to a full VC", p, v);

      // The precomputed flags of the next cycle match the counted credits and owner
      assert property (@(posedge clk) disable iff (!rst_n)
        output_input_room_next[p][v] == ROOM_W'((1 << credits_next[p][v]) - 1))
      else
        $error(
            "router output %0d VC %0d: room flags %b for %0d credits",
            p,
            v,
            output_input_room_next[p][v],
            credits_next[p][v]
        );

      assert property (@(posedge clk) disable iff (!rst_n)
        output_input_owned_next[p][v] == owned_next[p][v])
      else $error("router output %0d VC %0d: owner flag differs from the granted packet", p, v);

      // Input buffers never hold more than their depth, nor return unearned credits
      assert property (@(posedge clk) disable iff (!rst_n) 32'(held_q[p][v]) <= vc_depth(v))
      else $error("router input %0d VC %0d: %0d flits held", p, v, held_q[p][v]);

      assert property (@(posedge clk) disable iff (!rst_n)
        router_link_credit[p][v] |-> (held_q[p][v] != '0))
      else $error("router input %0d VC %0d: credit for an empty buffer", p, v);

      // Every flit arrives and leaves inside a head-to-tail frame
      assert property (@(posedge clk) disable iff (!rst_n)
        (link_router_flit[p].valid && (link_router_flit[p].vc == VC_W'(v)))
        |-> (link_router_flit[p].head == !in_packet_q[p][v]))
      else $error("router input %0d VC %0d: broken packet framing", p, v);

      assert property (@(posedge clk) disable iff (!rst_n)
        (router_link_flit[p].valid && (router_link_flit[p].vc == VC_W'(v)))
        |-> (router_link_flit[p].head == !out_packet_q[p][v]))
      else $error("router output %0d VC %0d: broken packet framing", p, v);

      // A packet keeps its output VC from head to tail
      assert property (@(posedge clk) disable iff (!rst_n)
        (alloc_output_valid[p] && (alloc_output_vc[p] == VC_W'(v)))
        |-> (alloc_output_head[p] == !granted_packet_q[p][v]))
      else $error("router output %0d VC %0d: packets interleaved", p, v);

      assert property (@(posedge clk) disable iff (!rst_n)
        (alloc_output_valid[p] && (alloc_output_vc[p] == VC_W'(v)) && !alloc_output_head[p])
        |-> (alloc_output_input[p] == owner_q[p][v]))
      else $error("router output %0d VC %0d: flit from an input that does not own it", p, v);

      assert property (@(posedge clk) disable iff (!rst_n)
        (alloc_output_valid[p] && (alloc_output_vc[p] == VC_W'(v)) && alloc_output_head[p])
        |-> !granted_packet_q[p][v])
      else $error("router output %0d VC %0d: head granted an owned VC", p, v);
    end

    // No flit goes to a VC without a credit
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_output_valid[p] |-> (credits_q[p][alloc_output_vc[p]] != '0))
    else $error("router output %0d: flit sent without a credit", p);

    // A multicast head goes only where the whole packet fits
    assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_output_valid[p] && (alloc_output_vc[p] == VC_MCAST) && alloc_output_head[p])
      |-> (32'(credits_q[p][VC_MCAST]) >= 32'(granted_header.length) + 1))
    else $error("router output %0d: multicast head without room for its packet", p);

    // Granted flits carry the framing the allocator saw
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_output_valid[p] |-> ((granted_flit.head == alloc_output_head[p]) &&
                                 (granted_flit.tail == alloc_output_tail[p])))
    else $error("router output %0d: grant framing differs from the buffered flit", p);
  end

endmodule
