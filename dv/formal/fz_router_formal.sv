// Router formal harness

module fz_router_formal
  import fz_pkg::*;
#(
    parameter bit WATCH_PACKET = 1'b0
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_PORTS-1:0]              source_send,
    input logic [NUM_PORTS-1:0][   VC_W-1:0] source_vc,
    input logic [NUM_PORTS-1:0][        2:0] source_length,
    input logic [NUM_PORTS-1:0][       19:0] source_addressing,
    input logic                              source_watch,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] sink_credit,
    input logic [         2:0]               watch_port_pick,
    input logic [    VC_W-1:0]               watch_vc_pick,
    input logic [         2:0]               watch_index_pick
);

  localparam int unsigned MESH = 2;
  localparam int unsigned COUNT_W = CREDIT_W + 1;
  localparam int unsigned SEQ_W = 3;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned TAG_W = 3;

  // Watched port, sending ports and VC
  // A reduced order proof fixes the watched port, holds every other input idle
  // and sends on one VC only. The solver then has far fewer choices per cycle,
  // and the proof reaches a depth that the full traffic cannot.
`ifdef FZ_ORDER_WATCH_PORT
  localparam bit FIXED_WATCH = 1'b1;
  localparam logic [2:0] WATCH_PORT = 3'(`FZ_ORDER_WATCH_PORT);
  localparam logic [NUM_PORTS-1:0] SENDING = NUM_PORTS'(1 << `FZ_ORDER_WATCH_PORT);
`else
  localparam bit FIXED_WATCH = 1'b0;
  localparam logic [2:0] WATCH_PORT = 3'(PORT_LOCAL);
  localparam logic [NUM_PORTS-1:0] SENDING = ~NUM_PORTS'(1 << PORT_SOUTH);
`endif

`ifdef FZ_ORDER_VC
  localparam bit ONE_VC = 1'b1;
  localparam logic [VC_W-1:0] ORDER_VC = VC_W'(`FZ_ORDER_VC);
`else
  localparam bit ONE_VC = 1'b0;
  localparam logic [VC_W-1:0] ORDER_VC = VC_W'(VC_UNICAST);
`endif

  fz_flit_t   [NUM_PORTS-1:0] link_router_flit;
  fz_credit_t [NUM_PORTS-1:0] router_link_credit;
  fz_flit_t   [NUM_PORTS-1:0] router_link_flit;
  fz_credit_t [NUM_PORTS-1:0] link_router_credit;

  // Router (0,0) of a 2 x 2 mesh: North, East, West and Local carry traffic
  fz_router #(
      .MESH_X(MESH),
      .MESH_Y(MESH),
      .SPAN  (1)
  ) u_router (
      .clk               (clk),
      .rst_n             (rst_n),
      .mesh_router_x     ('0),
      .mesh_router_y     ('0),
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
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0] sink_held_q;

  logic [NUM_PORTS-1:0][   VC_W-1:0]              send_vc;
  logic [NUM_PORTS-1:0][  SEQ_W-1:0]              send_seq;
  fz_header_t [NUM_PORTS-1:0]                     source_header;
  logic [NUM_PORTS-1:0][ FLIT_W-1:0]              source_body;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

`ifdef FORMAL
  initial started_q = 1'b0;

  always_comb begin
    assume (rst_n == started_q);
  end
`endif

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_send_vc
    assign send_vc[p]  = ONE_VC ? ORDER_VC : source_vc[p];
    assign send_seq[p] = source_seq_q[p][send_vc[p]];
  end

  // Sources send one flit per cycle, only with a credit
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [SEQ_W-1:0] last;
      last = source_open_q[p][send_vc[p]] ? source_last_q[p][send_vc[p]] : source_length[p];
      link_router_flit[p].valid = source_send[p] && started_q && SENDING[p];
      link_router_flit[p].vc = send_vc[p];
      link_router_flit[p].head = !source_open_q[p][send_vc[p]];
      link_router_flit[p].tail = (send_seq[p] == last);
      link_router_flit[p].data = link_router_flit[p].head ? source_header[p] : source_body[p];
    end
  end

  // Keep the sources to the link rules
`ifdef FORMAL
  always_comb begin
    assume (!source_send[PORT_SOUTH]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (source_send[p]) begin
        assume (source_credits_q[p][send_vc[p]] != '0);
        if (!source_open_q[p][send_vc[p]] && (send_vc[p] == VC_MCAST)) begin
          assume (32'(source_credits_q[p][VC_MCAST]) >= 32'(source_length[p]) + 1);
        end
      end
    end
  end
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          source_credits_q[p][v] <= COUNT_W'(vc_depth(v));
          source_open_q[p][v] <= 1'b0;
          source_seq_q[p][v] <= '0;
          source_last_q[p][v] <= '0;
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
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          logic arrived;
          arrived = router_link_flit[p].valid && (router_link_flit[p].vc == VC_W'(v));
          sink_held_q[p][v] <= sink_held_q[p][v] + COUNT_W'(arrived)
                             - COUNT_W'(link_router_credit[p][v]);
        end
      end
    end
  end

  if (!WATCH_PACKET) begin : g_tagged
    logic [NUM_PORTS-1:0][NUM_VCS-1:0][  TAG_W-1:0] source_tag_q;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0]              sink_open_q;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0][  SEQ_W-1:0] sink_seq_q;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0][  SEQ_W-1:0] sink_last_q;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0][ PORT_W-1:0] sink_source_q;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0][  TAG_W-1:0] sink_tag_q;

    // Tag every flit with its source
    // A head carries its port and packet tag in the stream field and every body
    // flit carries its port, tag and place in the packet, so the sinks can tell
    // a lost, repeated or reordered flit.
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        source_header[p].pkt_class = CLASS_SCAN;
        source_header[p].length = source_length[p];
        source_header[p].addressing = source_addressing[p];
        source_header[p].stream = {PORT_W'(p), source_tag_q[p][send_vc[p]]};
        source_body[p] = {send_seq[p], PORT_W'(p), source_tag_q[p][send_vc[p]], 23'd0};
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        source_tag_q <= '0;
      end else begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int v = 0; v < NUM_VCS; v++) begin
            if (link_router_flit[p].valid && (link_router_flit[p].vc == VC_W'(v))
                && link_router_flit[p].tail) begin
              source_tag_q[p][v] <= source_tag_q[p][v] + 1'b1;
            end
          end
        end
      end
    end

    // Follow the open packet of every output VC
    always_ff @(posedge clk) begin
      if (!rst_n) begin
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
        assign owed[p][v] = 32'($countones(room)) + 32'(staged) + 32'(sent)
                          + 32'(sink_held_q[p][v]);
        assign room_shape[p][v] = ((room & (room + 1'b1)) == '0)
                               && ((room & ~MCAST_DEPTH'((1 << vc_depth(v)) - 1)) == '0);
      end
    end

`ifdef FORMAL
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
`endif
  end else begin : g_watch
    logic [         2:0]                    watch_port;
    logic [         2:0]                    watch_port_q;
    logic [    VC_W-1:0]                    watch_vc;
    logic [    VC_W-1:0]                    watch_vc_q;
    logic [         2:0]                    watch_index;
    logic                                   watch_sent_q;
    logic                                   watch_open_q;
    logic [     SEQ_W-1:0]                  watch_length_q;
    logic [       SEQ_W:0]                  watch_count_q;
    logic [ NUM_PORTS-1:0]                  out_seen_q;
    logic [ NUM_PORTS-1:0]                  out_open_q;
    logic [ NUM_PORTS-1:0][   VC_W-1:0]     out_vc_q;
    logic [ NUM_PORTS-1:0][    SEQ_W:0]     out_count_q;

    logic [ NUM_PORTS-1:0]                  source_on_watch;
    logic [ NUM_PORTS-1:0]                  source_watch_head;

    // Choose the watched port, VC and flit in reset, once per trace
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        watch_port_q <= watch_port_pick;
        watch_vc_q   <= watch_vc_pick;
        watch_index  <= watch_index_pick;
      end
    end

    assign watch_port = FIXED_WATCH ? WATCH_PORT : watch_port_q;
    assign watch_vc = ONE_VC ? ORDER_VC : watch_vc_q;

    // Mark the watched packet
    // Coordinates are 0 or 1. Router (0,0) only compares them with 0, so larger
    // values route as 1 does. Bit 0 of the data marks the watched packet's head
    // and its flit at the watched index, and no other flit.
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        source_on_watch[p] = (watch_port == 3'(p)) && (send_vc[p] == watch_vc);
        source_watch_head[p] = source_on_watch[p] && !watch_sent_q && source_watch
                            && !source_open_q[p][send_vc[p]];
        source_header[p] = '0;
        source_header[p].pkt_class = CLASS_SCAN;
        source_header[p].length = source_length[p];
        source_header[p].addressing = {4'(source_addressing[p][3]), 4'(source_addressing[p][2]),
                                       4'(source_addressing[p][1]), 4'(source_addressing[p][0]),
                                       4'd0};
        source_header[p].stream = STREAM_W'(source_watch_head[p]);
        if (source_on_watch[p] && watch_open_q) begin
          source_body[p] = FLIT_W'(send_seq[p] == watch_index);
        end else begin
          source_body[p] = '0;
        end
      end
    end

`ifdef FORMAL
    // Send a multicast head only where it has a branch, as the XY tree does
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_branch
      always_comb begin
        if (link_router_flit[p].valid && link_router_flit[p].head
            && (send_vc[p] == VC_MCAST)) begin
          assume (u_router.g_input[p].u_input.route_ports != '0);
        end
      end
    end
`endif

    // Count the watched packet's flits into the router
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        watch_sent_q <= 1'b0;
        watch_open_q <= 1'b0;
        watch_length_q <= '0;
        watch_count_q <= '0;
      end else begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (link_router_flit[p].valid && source_on_watch[p]) begin
            if (source_watch_head[p]) begin
              watch_sent_q <= 1'b1;
              watch_open_q <= !link_router_flit[p].tail;
              watch_length_q <= source_length[p];
              watch_count_q <= (SEQ_W + 1)'(1);
            end else if (watch_open_q) begin
              watch_open_q <= !link_router_flit[p].tail;
              watch_count_q <= watch_count_q + 1'b1;
            end
          end
        end
      end
    end

    // Follow the watched packet on every output it leaves by
    logic [NUM_PORTS-1:0] out_head;
    logic [NUM_PORTS-1:0] out_body;

    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        out_head[p] = router_link_flit[p].valid && router_link_flit[p].head
                   && router_link_flit[p].data[0];
        out_body[p] = router_link_flit[p].valid && out_open_q[p]
                   && (router_link_flit[p].vc == out_vc_q[p]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_seen_q <= '0;
        out_open_q <= '0;
        out_vc_q <= '0;
        out_count_q <= '0;
      end else begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (out_head[p]) begin
            out_seen_q[p] <= 1'b1;
            out_open_q[p] <= !router_link_flit[p].tail;
            out_vc_q[p] <= router_link_flit[p].vc;
            out_count_q[p] <= (SEQ_W + 1)'(1);
          end else if (out_body[p]) begin
            out_open_q[p] <= !router_link_flit[p].tail;
            out_count_q[p] <= out_count_q[p] + 1'b1;
          end
        end
      end
    end

    // Router empty: no flit in a buffer, in stage 2 or on a link
    logic [NUM_PORTS-1:0] port_busy;
    logic                 idle;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_busy
      assign port_busy[p] = router_link_flit[p].valid || u_router.g_output[p].u_output.valid_s2_q
                         || (u_router.g_input[p].u_input.vc_busy != '0);
    end

    assign idle = (port_busy == '0);

    // Checks on the watched packet
    logic [NUM_PORTS-1:0] head_once;
    logic [NUM_PORTS-1:0] head_framed;
    logic [NUM_PORTS-1:0] body_in_order;
    logic [NUM_PORTS-1:0] all_delivered;
    logic                 head_delivered;

    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        head_once[p] = !out_head[p] || (watch_sent_q && !out_seen_q[p]);
        head_framed[p] = !out_head[p] || (router_link_flit[p].tail == (watch_length_q == '0));
        body_in_order[p] = !out_body[p]
                        || (!router_link_flit[p].head
                            && (router_link_flit[p].data[0]
                                == (out_count_q[p] == (SEQ_W + 1)'(watch_index)))
                            && (router_link_flit[p].tail
                                == (out_count_q[p] == (SEQ_W + 1)'(watch_length_q))));
        all_delivered[p] = !idle || !out_seen_q[p] || (out_count_q[p] == watch_count_q);
      end
      head_delivered = !idle || !watch_sent_q || (out_seen_q != '0);
    end

`ifdef FORMAL
    always_comb begin
      if (rst_n) begin
        f_head_once: assert (&head_once);
        f_head_framed: assert (&head_framed);
        f_body_in_order: assert (&body_in_order);
        f_all_delivered: assert (&all_delivered);
        f_head_delivered: assert (head_delivered);
      end
    end
`else
    p_head_once: assert property (@(posedge clk) disable iff (!rst_n) &head_once)
    else $error("watched head left an output twice, or without being sent");
    p_head_framed: assert property (@(posedge clk) disable iff (!rst_n) &head_framed)
    else $error("watched head left with the wrong tail flag");
    p_body_in_order: assert property (@(posedge clk) disable iff (!rst_n) &body_in_order)
    else $error("watched packet lost, repeated or reordered a flit on an output");
    p_all_delivered: assert property (@(posedge clk) disable iff (!rst_n) &all_delivered)
    else $error("router empty with watched flits missing on an output");
    p_head_delivered: assert property (@(posedge clk) disable iff (!rst_n) head_delivered)
    else $error("router empty and the watched head left by no output");
`endif
  end

endmodule
