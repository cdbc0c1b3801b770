// Two-by-two mesh delivery harness

module fz_mesh2x2_formal
  import fz_pkg::*;
#(
  parameter int unsigned DELIVERY_BOUND = 9
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic                               quiet,
  input logic [3:0]                         inject_valid,
  input logic [3:0][VC_W-1:0]               inject_vc,
  input logic [3:0][FLIT_W-1:0]             inject_data,
  input logic [STREAM_W-1:0]                watch_tag,
  input logic [1:0]                         watch_exit,
  input logic [2:0]                         watch_index
);

  localparam int unsigned ROUTERS = 4;
  localparam int unsigned AGE_W = 8;

  fz_flit_t   [ROUTERS-1:0][NUM_PORTS-1:0] link_router_flit;
  fz_credit_t [ROUTERS-1:0][NUM_PORTS-1:0] router_link_credit;
  fz_flit_t   [ROUTERS-1:0][NUM_PORTS-1:0] router_link_flit;
  fz_credit_t [ROUTERS-1:0][NUM_PORTS-1:0] link_router_credit;

  fz_flit_t   [ROUTERS-1:0]                inject_flit;
  logic       [ROUTERS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] inject_count_q;
  fz_credit_t [ROUTERS-1:0]                inject_credit_q;
  logic       [ROUTERS-1:0][NUM_VCS-1:0][3:0] inject_left_q;

  logic                                    started_q;
  logic                                    reset_done_q;

  // Routers, index y * 2 + x
  for (genvar r = 0; r < ROUTERS; r++) begin : g_router
    fz_router #(
      .MESH_X(2),
      .MESH_Y(2),
      .SPAN  (1)
    ) u_router (
      .clk               (clk),
      .rst_n             (rst_n),
      .mesh_router_x     (ROUTER_COORD_W'(r % 2)),
      .mesh_router_y     (ROUTER_COORD_W'(r / 2)),
      .link_router_flit  (link_router_flit[r]),
      .router_link_credit(router_link_credit[r]),
      .router_link_flit  (router_link_flit[r]),
      .link_router_credit(link_router_credit[r])
    );
  end

  // Wire the links between neighbours and tie off the edges
  always_comb begin
    link_router_flit = '0;
    link_router_credit = '0;
    for (int r = 0; r < ROUTERS; r++) begin
      int x;
      int y;
      x = r % 2;
      y = r / 2;
      if (x == 0) begin
        link_router_flit[r][PORT_EAST] = router_link_flit[r + 1][PORT_WEST];
        link_router_credit[r][PORT_EAST] = router_link_credit[r + 1][PORT_WEST];
      end else begin
        link_router_flit[r][PORT_WEST] = router_link_flit[r - 1][PORT_EAST];
        link_router_credit[r][PORT_WEST] = router_link_credit[r - 1][PORT_EAST];
      end
      if (y == 0) begin
        link_router_flit[r][PORT_NORTH] = router_link_flit[r + 2][PORT_SOUTH];
        link_router_credit[r][PORT_NORTH] = router_link_credit[r + 2][PORT_SOUTH];
      end else begin
        link_router_flit[r][PORT_SOUTH] = router_link_flit[r - 2][PORT_NORTH];
        link_router_credit[r][PORT_SOUTH] = router_link_credit[r - 2][PORT_NORTH];
      end

      // Sinks that always accept return a credit with every flit
      link_router_flit[r][PORT_LOCAL] = inject_flit[r];
      for (int v = 0; v < NUM_VCS; v++) begin
        link_router_credit[r][PORT_LOCAL][v] = router_link_flit[r][PORT_LOCAL].valid
                                            && (router_link_flit[r][PORT_LOCAL].vc == VC_W'(v));
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      link_router_credit[0][PORT_WEST][v] = router_link_flit[0][PORT_WEST].valid
                                         && (router_link_flit[0][PORT_WEST].vc == VC_W'(v));
    end
  end

  // Injectors keep a credit counter per VC, as a link sender does
  // Quiet traffic drops every flit but the watched packet's at the injector.
  // Masking the valid rather than assuming it lets synthesis fold the idle
  // injectors away in the delivery proof.
  logic [ROUTERS-1:0] inject_allowed;
  logic [ROUTERS-1:0] inject_head;
  fz_header_t [ROUTERS-1:0] inject_header;
  fz_header_t               exit_header;

  for (genvar r = 0; r < ROUTERS; r++) begin : g_header
    assign inject_header[r] = fz_header_t'(inject_data[r]);
  end

  always_comb begin
    for (int r = 0; r < ROUTERS; r++) begin
      inject_flit[r] = '0;
      inject_flit[r].valid = inject_valid[r] && (!quiet || inject_allowed[r]);
      inject_flit[r].vc = inject_vc[r];
      inject_flit[r].data = inject_data[r];
      inject_flit[r].head = inject_head[r];
      inject_flit[r].tail = inject_flit[r].head ? (inject_header[r].length == '0)
                                                : (inject_left_q[r][inject_vc[r]] == 4'd1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < ROUTERS; r++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          inject_count_q[r][v] <= CREDIT_W'(vc_depth(v));
          inject_left_q[r][v] <= '0;
        end
        inject_credit_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < ROUTERS; r++) begin
        inject_credit_q[r] <= router_link_credit[r][PORT_LOCAL];
        for (int v = 0; v < NUM_VCS; v++) begin
          logic sent;
          sent = inject_flit[r].valid && (inject_vc[r] == VC_W'(v));
          inject_count_q[r][v] <= inject_count_q[r][v] + CREDIT_W'(inject_credit_q[r][v])
                               - CREDIT_W'(sent);
          if (sent) begin
            inject_left_q[r][v] <= inject_flit[r].head
                                 ? 4'(inject_header[r].length)
                                 : inject_left_q[r][v] - 1'b1;
          end
        end
      end
    end
  end

  // Watched packet: the one head that carries the watched tag
  logic                   watch_sent_q;
  logic [VC_W-1:0]        watch_vc_q;
  fz_header_t             watch_header_q;
  logic [1:0]             watch_source_q;
  logic                   watch_flit_sent_q;
  logic [FLIT_W-1:0]      watch_flit_data_q;
  logic [AGE_W-1:0]       watch_age_q;
  logic                   watch_flit_seen_q;
  logic                   watch_head_seen_q;
  logic                   watch_open_q;
  logic [VC_W-1:0]        watch_out_vc_q;
  logic [3:0]             watch_out_index_q;
  logic [3:0]             watch_in_index_q;
  logic                   watch_in_open_q;

  fz_flit_t               exit_flit;
  logic                   exit_expected;
  logic                   inject_watch_head [ROUTERS];
  logic                   wrong_exit;
  logic                   duplicate_head;
  logic                   framing_ok;
  logic                   data_ok;
  logic                   delivered_in_time;
  logic                   credits_ok;
  logic                   edges_quiet;

  // Pick the exit port under watch
  always_comb begin
    if (watch_header_q.pkt_class == CLASS_RESPONSE && watch_vc_q == VC_RESP) begin
      exit_flit = router_link_flit[0][PORT_WEST];
    end else begin
      exit_flit = router_link_flit[watch_exit][PORT_LOCAL];
    end
  end

  // Decide whether the watched packet must reach that exit
  always_comb begin
    fz_mcast_addr_t  rect;
    fz_ucast_addr_t  target;
    logic [1:0]      exit_x;
    logic [1:0]      exit_y;
    rect = fz_mcast_addr_t'(watch_header_q.addressing);
    target = fz_ucast_addr_t'(watch_header_q.addressing);
    exit_x = {1'b0, watch_exit[0]};
    exit_y = {1'b0, watch_exit[1]};
    case (watch_vc_q)
      VC_RESP: exit_expected = 1'b1;
      VC_MCAST: exit_expected = (4'(exit_x) >= rect.tx0) && (4'(exit_x) <= rect.tx1)
                             && (4'(exit_y) >= rect.ty0) && (4'(exit_y) <= rect.ty1);
      default: exit_expected = (4'(exit_x) == target.tx) && (4'(exit_y) == target.ty);
    endcase
  end

  for (genvar r = 0; r < ROUTERS; r++) begin : g_watch_head
    assign inject_head[r] = (inject_left_q[r][inject_vc[r]] == '0);
    assign inject_allowed[r] = (inject_head[r] && !watch_sent_q
                                && (inject_header[r].stream == watch_tag))
                            || (watch_in_open_q && (watch_source_q == 2'(r))
                                && (inject_vc[r] == watch_vc_q));
    assign inject_watch_head[r] = inject_flit[r].valid && inject_flit[r].head
                               && (inject_header[r].stream == watch_tag);
  end

  // Record the watched packet and its flit under watch at injection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_sent_q <= 1'b0;
      watch_vc_q <= '0;
      watch_header_q <= '0;
      watch_source_q <= '0;
      watch_in_open_q <= 1'b0;
      watch_in_index_q <= '0;
      watch_flit_sent_q <= 1'b0;
      watch_flit_data_q <= '0;
      watch_age_q <= '0;
    end else begin
      for (int r = 0; r < ROUTERS; r++) begin
        if (inject_watch_head[r]) begin
          watch_sent_q <= 1'b1;
          watch_vc_q <= inject_vc[r];
          watch_header_q <= fz_header_t'(inject_data[r]);
          watch_source_q <= 2'(r);
          watch_in_open_q <= !inject_flit[r].tail;
          watch_in_index_q <= 4'd1;
          if (watch_index == '0) begin
            watch_flit_sent_q <= 1'b1;
            watch_flit_data_q <= inject_data[r];
          end
        end
      end
      if (watch_in_open_q && inject_flit[watch_source_q].valid
          && (inject_vc[watch_source_q] == watch_vc_q)) begin
        watch_in_index_q <= watch_in_index_q + 1'b1;
        watch_in_open_q <= !inject_flit[watch_source_q].tail;
        if (watch_in_index_q == 4'(watch_index)) begin
          watch_flit_sent_q <= 1'b1;
          watch_flit_data_q <= inject_data[watch_source_q];
        end
      end
      if (watch_flit_sent_q && !watch_flit_seen_q && (watch_age_q != '1)) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
    end
  end

  // Follow the watched packet at the exit on the VC its head took
  logic exit_watch_head;
  logic exit_watch_flit;

  // Every head in quiet traffic is the watched one, which keeps the tag out of
  // the delivery proof
  assign exit_header = fz_header_t'(exit_flit.data);
  assign exit_watch_head = exit_flit.valid && exit_flit.head && watch_sent_q
                        && (quiet || (exit_header.stream == watch_tag));
  assign exit_watch_flit = exit_watch_head
                        || (watch_open_q && exit_flit.valid && (exit_flit.vc == watch_out_vc_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_head_seen_q <= 1'b0;
      watch_open_q <= 1'b0;
      watch_out_vc_q <= '0;
      watch_out_index_q <= '0;
      watch_flit_seen_q <= 1'b0;
    end else if (exit_watch_flit) begin
      if (exit_watch_head) begin
        watch_head_seen_q <= 1'b1;
        watch_out_vc_q <= exit_flit.vc;
      end
      watch_open_q <= !exit_flit.tail;
      watch_out_index_q <= watch_out_index_q + 1'b1;
      if (watch_out_index_q == 4'(watch_index)) begin
        watch_flit_seen_q <= 1'b1;
      end
    end
  end

  // Checks on the watched packet
  assign wrong_exit = exit_watch_head && !exit_expected;
  assign duplicate_head = exit_watch_head && watch_head_seen_q;
  assign framing_ok = !exit_watch_flit
                   || ((exit_flit.head == (watch_out_index_q == '0))
                       && (exit_flit.tail == (watch_out_index_q == 4'(watch_header_q.length))));
  assign data_ok = !(exit_watch_flit && (watch_out_index_q == 4'(watch_index)))
                || (watch_flit_sent_q && (exit_flit.data == watch_flit_data_q));
  assign delivered_in_time = !quiet || !(watch_flit_sent_q && exit_expected && !watch_flit_seen_q
                               && (watch_age_q >= AGE_W'(DELIVERY_BOUND)));

  // Credits of the injectors stay within the buffer depth
  always_comb begin
    credits_ok = 1'b1;
    for (int r = 0; r < ROUTERS; r++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (inject_count_q[r][v] > CREDIT_W'(vc_depth(v))) begin
          credits_ok = 1'b0;
        end
      end
    end
  end

  // Nothing leaves through an edge port without a neighbour, except (0,0) West
  assign edges_quiet = !router_link_flit[0][PORT_SOUTH].valid && !router_link_flit[1][PORT_SOUTH].valid
                    && !router_link_flit[1][PORT_EAST].valid && !router_link_flit[3][PORT_EAST].valid
                    && !router_link_flit[2][PORT_NORTH].valid && !router_link_flit[3][PORT_NORTH].valid
                    && !router_link_flit[2][PORT_WEST].valid;

  // Constrain the injected traffic to the link rules
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    reset_done_q <= started_q;
  end

`ifdef FORMAL
  initial started_q = 1'b0;
  initial reset_done_q = 1'b0;
`endif

`ifdef FORMAL
  always @* begin
    for (int r = 0; r < ROUTERS; r++) begin
      fz_header_t     header;
      fz_mcast_addr_t rect;
      fz_ucast_addr_t target;
      header = fz_header_t'(inject_data[r]);
      rect = fz_mcast_addr_t'(header.addressing);
      target = fz_ucast_addr_t'(header.addressing);

      if (!rst_n) begin
        assume (!inject_valid[r]);
      end
      if (inject_flit[r].valid) begin
        // Send only with a credit, and a multicast head only with room for the packet
        assume (inject_count_q[r][inject_vc[r]] + CREDIT_W'(inject_credit_q[r][inject_vc[r]]) != '0);
        if (inject_flit[r].head && (inject_vc[r] == VC_MCAST)) begin
          assume (inject_count_q[r][VC_MCAST] + CREDIT_W'(inject_credit_q[r][VC_MCAST])
                  > CREDIT_W'(header.length));
        end

        // Keep headers inside the build, as the ingress checks do
        if (inject_flit[r].head) begin
          if (inject_vc[r] == VC_MCAST) begin
            assume (rect.tx0 <= rect.tx1 && rect.tx1 < 4'd2 && rect.ty0 <= rect.ty1 && rect.ty1 < 4'd2);
          end else if (inject_vc[r] == VC_RESP) begin
            assume (header.pkt_class == CLASS_RESPONSE);
          end else begin
            assume (target.tx < 4'd2 && target.ty < 4'd2);
            assume (header.pkt_class != CLASS_RESPONSE);
          end
        end

        // Tag the watched packet once
        if (inject_watch_head[r]) begin
          assume (!watch_sent_q);
          for (int other = 0; other < r; other++) begin
            assume (!inject_watch_head[other]);
          end
        end
      end
    end
  end

  // Start quiet traffic in the first cycle after reset
  // The mesh keeps its reset state until a flit arrives, so a packet that
  // starts later takes the same steps, shifted in time.
  always @* begin
    if (quiet && rst_n && !reset_done_q) begin
      assume (inject_watch_head[0] || inject_watch_head[1] || inject_watch_head[2]
              || inject_watch_head[3]);
    end
  end
`endif

  // Checks
`ifdef FORMAL
  // Quiet traffic checks delivery alone, which leaves the payload out of the
  // proof. The other checks are proved under free traffic.
  always @(posedge clk) begin
    if (reset_done_q && rst_n) begin
      f_wrong_exit: assert (quiet || !wrong_exit);
      f_duplicate: assert (quiet || !duplicate_head);
      f_framing: assert (quiet || framing_ok);
      f_data: assert (quiet || data_ok);
      f_delivered: assert (!quiet || delivered_in_time);
      f_credits: assert (quiet || credits_ok);
      f_edges: assert (quiet || edges_quiet);
    end
  end
`else
  p_wrong_exit: assert property (@(posedge clk) disable iff (!rst_n) reset_done_q |-> !wrong_exit)
  else $error("watched head left at an exit it is not addressed to");
  p_duplicate: assert property (@(posedge clk) disable iff (!rst_n) reset_done_q |-> !duplicate_head)
  else $error("watched head left an exit twice");
  p_framing: assert property (@(posedge clk) disable iff (!rst_n) reset_done_q |-> framing_ok)
  else $error("watched packet framing broken at the exit");
  p_data: assert property (@(posedge clk) disable iff (!rst_n) reset_done_q |-> data_ok)
  else $error("watched flit left with other data than it was injected with");
  p_delivered: assert property (@(posedge clk) disable iff (!rst_n) reset_done_q |-> delivered_in_time)
  else $error("watched flit not delivered within %0d cycles", DELIVERY_BOUND);
  p_credits: assert property (@(posedge clk) disable iff (!rst_n) reset_done_q |-> credits_ok)
  else $error("injector credits above the VC depth");
  p_edges: assert property (@(posedge clk) disable iff (!rst_n) reset_done_q |-> edges_quiet)
  else $error("flit left through an edge port");
`endif

endmodule
