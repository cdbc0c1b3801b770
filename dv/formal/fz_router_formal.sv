// Router formal harness

module fz_router_formal
  import fz_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_PORTS-1:0]              source_send,
    input logic [NUM_PORTS-1:0][   VC_W-1:0] source_vc,
    input logic [NUM_PORTS-1:0][        2:0] source_length,
    input logic [NUM_PORTS-1:0][       19:0] source_addressing,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] sink_credit
);

  localparam int unsigned MESH = 2;
  localparam int unsigned COUNT_W = CREDIT_W + 1;
  localparam int unsigned SEQ_W = 3;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned TAG_W = 3;

  fz_flit_t   [NUM_PORTS-1:0] link_router_flit;
  fz_credit_t [NUM_PORTS-1:0] router_link_credit;
  fz_flit_t   [NUM_PORTS-1:0] router_link_flit;
  fz_credit_t [NUM_PORTS-1:0] link_router_credit;

  // Router (0,0) of a 2 x 2 mesh: North, East, West and Local carry traffic
  fz_router #(
      .ROUTER_X(0),
      .ROUTER_Y(0),
      .MESH_X  (MESH),
      .MESH_Y  (MESH),
      .SPAN    (1)
  ) u_router (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_router_flit  (link_router_flit),
      .router_link_credit(router_link_credit),
      .router_link_flit  (router_link_flit),
      .link_router_credit(link_router_credit)
  );

  logic                                           started_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] source_credits_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]              source_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][  SEQ_W-1:0] source_seq_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][  SEQ_W-1:0] source_last_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][  TAG_W-1:0] source_tag_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] sink_held_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]              sink_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][  SEQ_W-1:0] sink_seq_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][  SEQ_W-1:0] sink_last_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][ PORT_W-1:0] sink_source_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][  TAG_W-1:0] sink_tag_q;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  initial started_q = 1'b0;

  always_comb begin
    assume (rst_n == started_q);
  end

  // Sources send one flit per cycle, only with a credit
  // A head carries its port and packet tag in the stream field and every body
  // flit carries its port, tag and place in the packet, so the sinks can tell
  // a lost, repeated or reordered flit.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [SEQ_W-1:0] seq;
      logic [SEQ_W-1:0] last;
      fz_header_t header;
      seq = source_seq_q[p][source_vc[p]];
      last = source_open_q[p][source_vc[p]] ? source_last_q[p][source_vc[p]] : source_length[p];
      header.pkt_class = CLASS_SCAN;
      header.length = source_length[p];
      header.addressing = source_addressing[p];
      header.stream = {PORT_W'(p), source_tag_q[p][source_vc[p]]};
      link_router_flit[p].valid = source_send[p] && started_q;
      link_router_flit[p].vc = source_vc[p];
      link_router_flit[p].head = !source_open_q[p][source_vc[p]];
      link_router_flit[p].tail = (seq == last);
      link_router_flit[p].data = link_router_flit[p].head
                               ? header
                               : {seq, PORT_W'(p), source_tag_q[p][source_vc[p]], 23'd0};
    end
  end

  always_comb begin
    assume (!source_send[PORT_SOUTH]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (source_send[p]) begin
        assume (source_credits_q[p][source_vc[p]] != '0);
        if (!source_open_q[p][source_vc[p]] && (source_vc[p] == VC_MCAST)) begin
          assume (32'(source_credits_q[p][VC_MCAST]) >= 32'(source_length[p]) + 1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          source_credits_q[p][v] <= COUNT_W'(vc_depth(v));
          source_open_q[p][v] <= 1'b0;
          source_seq_q[p][v] <= '0;
          source_last_q[p][v] <= '0;
          source_tag_q[p][v] <= '0;
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          logic sent;
          sent = link_router_flit[p].valid && (link_router_flit[p].vc == VC_W'(v));
          source_credits_q[p][v] <= source_credits_q[p][v] - COUNT_W'(sent)
                                  + COUNT_W'(router_link_credit[p][v]);
          if (sent) begin
            if (link_router_flit[p].tail) begin
              source_open_q[p][v] <= 1'b0;
              source_seq_q[p][v]  <= '0;
              source_tag_q[p][v]  <= source_tag_q[p][v] + 1'b1;
            end else begin
              source_open_q[p][v] <= 1'b1;
              source_seq_q[p][v]  <= source_seq_q[p][v] + 1'b1;
              if (link_router_flit[p].head) begin
                source_last_q[p][v] <= source_length[p];
              end
            end
          end
        end
      end
    end
  end

  // Sinks return a credit only for a flit they hold
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        link_router_credit[p][v] = sink_credit[p][v] && (sink_held_q[p][v] != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sink_held_q <= '0;
      sink_open_q <= '0;
      sink_seq_q <= '0;
      sink_last_q <= '0;
      sink_source_q <= '0;
      sink_tag_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          logic arrived;
          fz_header_t header;
          arrived = router_link_flit[p].valid && (router_link_flit[p].vc == VC_W'(v));
          header  = fz_header_t'(router_link_flit[p].data);
          sink_held_q[p][v] <= sink_held_q[p][v] + COUNT_W'(arrived)
                             - COUNT_W'(link_router_credit[p][v]);
          if (arrived) begin
            sink_open_q[p][v] <= !router_link_flit[p].tail;
            sink_seq_q[p][v]  <= sink_seq_q[p][v] + 1'b1;
            if (router_link_flit[p].head) begin
              sink_seq_q[p][v] <= 3'd1;
              sink_last_q[p][v] <= header.length;
              sink_source_q[p][v] <= header.stream[TAG_W+PORT_W-1:TAG_W];
              sink_tag_q[p][v] <= header.stream[TAG_W-1:0];
            end
          end
        end
      end
    end
  end

  // Flits held by each input VC buffer
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][31:0] buffered;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][31:0] owed;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]       room_shape;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0]       request_held;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_count
    // A wormhole VC requests only with a flit in its buffer
    assign request_held[p][VC_UNICAST] = (u_router.g_input[p].u_input.u_unicast.request_q == '0)
                                      || (u_router.g_input[p].u_input.u_unicast.count_q != '0);
    assign request_held[p][VC_ESCAPE] = (u_router.g_input[p].u_input.u_escape.request_q == '0)
                                     || (u_router.g_input[p].u_input.u_escape.count_q != '0);
    assign request_held[p][VC_MCAST] = 1'b1;
    assign request_held[p][VC_RESP] = (u_router.g_input[p].u_input.u_resp.request_q == '0)
                                   || (u_router.g_input[p].u_input.u_resp.count_q != '0);

    assign buffered[p][VC_UNICAST] = 32'(u_router.g_input[p].u_input.u_unicast.count_q);
    assign buffered[p][VC_ESCAPE] = 32'(u_router.g_input[p].u_input.u_escape.count_q);
    assign buffered[p][VC_MCAST] = 32'(u_router.g_input[p].u_input.u_mcast.count_q);
    assign buffered[p][VC_RESP] = 32'(u_router.g_input[p].u_input.u_resp.count_q);

    // Credits the output owes downstream: flits in its two stages and in the sink
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic [MCAST_DEPTH-1:0] room;
      logic                   staged;
      logic                   sent;

      assign room = u_router.g_output[p].u_output.room_q[v];
      assign staged = u_router.g_output[p].u_output.valid_s2_q
                   && (u_router.g_output[p].u_output.vc_s2_q == VC_W'(v));
      assign sent = router_link_flit[p].valid && (router_link_flit[p].vc == VC_W'(v));
      assign owed[p][v] = 32'($countones(room)) + 32'(staged) + 32'(sent) + 32'(sink_held_q[p][v]);
      assign room_shape[p][v] = ((room & (room + 1'b1)) == '0)
                             && ((room & ~MCAST_DEPTH'((1 << vc_depth(v)) - 1)) == '0);
    end
  end

  // Credits plus flits in flight equal the depth, at both ends of the router
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          assert (32'(source_credits_q[p][v]) + buffered[p][v] + 32'(router_link_credit[p][v])
                  == vc_depth(v));
          assert (owed[p][v] == vc_depth(v));
          assert (room_shape[p][v]);
          assert (request_held[p][v]);
        end
      end
    end
  end

  // Check every output link
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          logic arrived;
          fz_header_t header;
          logic [31:0] body;
          arrived = router_link_flit[p].valid && (router_link_flit[p].vc == VC_W'(v));
          header = fz_header_t'(router_link_flit[p].data);
          body = router_link_flit[p].data;

          // Credits within depth at both ends of the router
          assert (32'(sink_held_q[p][v]) <= vc_depth(v));
          assert (32'(source_credits_q[p][v]) <= vc_depth(v));

`ifndef FZ_ROUTER_INDUCTION

          // Heads only between packets, body flits only inside one
          assert (!arrived || (router_link_flit[p].head == !sink_open_q[p][v]));

          // Body flits in order, from the packet's own source, tail last
          assert (!arrived || router_link_flit[p].head || (body[31:29] == sink_seq_q[p][v]));
          assert (!arrived || router_link_flit[p].head ||
                  (body[28:23] == {sink_source_q[p][v], sink_tag_q[p][v]}));
          assert (!arrived || router_link_flit[p].head ||
                  (router_link_flit[p].tail == (sink_seq_q[p][v] == sink_last_q[p][v])));
          assert (!arrived || !router_link_flit[p].head ||
                  (router_link_flit[p].tail == (header.length == '0)));
`endif
        end
      end
    end
  end

endmodule
