// Router flit order properties in simulation

module tb_router_order;
  import fz_pkg::*;

  localparam int unsigned EPISODES = 300;
  localparam int unsigned TRAFFIC_CYCLES = 150;
  localparam int unsigned DRAIN_CYCLES = 80;

  logic                              clk;
  logic                              rst_n;
  logic [NUM_PORTS-1:0]              source_send;
  logic [NUM_PORTS-1:0][   VC_W-1:0] source_vc;
  logic [NUM_PORTS-1:0][        2:0] source_length;
  logic [NUM_PORTS-1:0][       19:0] source_addressing;
  logic                              source_watch;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] sink_credit;
  logic [         2:0]               watch_port_pick;
  logic [    VC_W-1:0]               watch_vc_pick;
  logic [         2:0]               watch_index_pick;

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] route_ports;
  bit                                  traffic;
  int unsigned                         seed;
  int unsigned                         flits_sent;
  int unsigned                         watched_sent;
  int unsigned                         watched_out;
  int unsigned                         watched_whole;

  fz_router_formal #(
      .WATCH_PACKET(1'b1)
  ) u_harness (
      .clk              (clk),
      .rst_n            (rst_n),
      .source_send      (source_send),
      .source_vc        (source_vc),
      .source_length    (source_length),
      .source_addressing(source_addressing),
      .source_watch     (source_watch),
      .sink_credit      (sink_credit),
      .watch_port_pick  (watch_port_pick),
      .watch_vc_pick    (watch_vc_pick),
      .watch_index_pick (watch_index_pick)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_route
    assign route_ports[p] = u_harness.u_router.g_input[p].u_input.route_ports;
  end

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  int unsigned watchdog;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL (watchdog at cycle %0d)", watchdog);
      $fatal(1, "watchdog expired");
    end
  end

  // Drive the sources and sinks between clock edges
  always @(negedge clk) begin
    source_watch = ($urandom_range(1) == 0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [VC_W-1:0] vc;
      bit              head;
      vc = VC_W'($urandom_range(NUM_VCS - 1));
      head = !u_harness.source_open_q[p][vc];
      source_vc[p] = vc;
      source_length[p] = 3'($urandom_range(7));
      source_addressing[p] = 20'($urandom);
      // While draining, only finish the packets already started
      source_send[p] = rst_n && (traffic || !head) && (p != PORT_SOUTH)
                    && ($urandom_range(99) < 60)
                    && (u_harness.source_credits_q[p][vc] != '0);
      if (head && (vc == VC_MCAST)
          && (int'(u_harness.source_credits_q[p][vc]) < int'(source_length[p]) + 1)) begin
        source_send[p] = 1'b0;
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        sink_credit[p][v] = !traffic || ($urandom_range(99) < 50);
      end
    end

    // Hold back a multicast head that would have no branch here
    #1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (source_send[p] && !u_harness.source_open_q[p][source_vc[p]]
          && (source_vc[p] == VC_MCAST) && (route_ports[p] == '0)) begin
        source_send[p] = 1'b0;
      end
    end
    if (rst_n) begin
      flits_sent += $countones(source_send);
    end
  end

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_router_order: seed %0d", seed);
    end
    traffic = 1'b0;
    rst_n = 1'b0;
    for (int episode = 0; episode < EPISODES; episode++) begin
      // Reset and pick the watched port, VC and flit
      rst_n = 1'b0;
      traffic = 1'b0;
      case ($urandom_range(3))
        0: watch_port_pick = 3'(PORT_NORTH);
        1: watch_port_pick = 3'(PORT_EAST);
        2: watch_port_pick = 3'(PORT_WEST);
        default: watch_port_pick = 3'(PORT_LOCAL);
      endcase
      watch_vc_pick = VC_W'($urandom_range(NUM_VCS - 1));
      watch_index_pick = 3'($urandom_range(7));
      repeat (2) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;

      // Run traffic under back-pressure, then drain with every credit returned
      traffic = 1'b1;
      repeat (TRAFFIC_CYCLES) @(posedge clk);
      traffic = 1'b0;
      repeat (DRAIN_CYCLES) @(posedge clk);

      // Tally what the episode watched
      if (u_harness.g_watch.watch_sent_q) begin
        watched_sent++;
      end
      if (u_harness.g_watch.out_seen_q != '0) begin
        watched_out++;
      end
      if ((u_harness.g_watch.out_seen_q != '0) && !u_harness.g_watch.watch_open_q
          && u_harness.g_watch.idle) begin
        watched_whole++;
      end
      if (episode % 100 == 99) begin
        $display("tb_router_order: %0d episodes, watched packet sent in %0d, out in %0d",
                 episode + 1, watched_sent, watched_out);
      end
    end

    $display("tb_router_order: %0d flits sent, watched packet sent %0d, left %0d, whole and drained %0d",
             flits_sent, watched_sent, watched_out, watched_whole);
    if (watched_whole > EPISODES / 4) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (only %0d watched packets delivered whole)", watched_whole);
    end
    $finish;
  end

endmodule
