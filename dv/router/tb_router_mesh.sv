// Router mesh testbench

module tb_router_mesh
  import fz_pkg::*;
#(
    parameter int unsigned MX   = 2,
    parameter int unsigned MY   = 2,
    parameter int unsigned SPAN = 2
);

  localparam int unsigned ROUTERS = MX * MY;
  localparam int unsigned ENDS = ROUTERS + 1;
  localparam int unsigned CTRL = ROUTERS;
  localparam int unsigned GRID_X = MX * SPAN;
  localparam int unsigned GRID_Y = MY * SPAN;
  localparam longint unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned DRAIN_LIMIT = 100000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned KEY_UCAST = 32'h0100_0000;
  localparam int unsigned KEY_MCAST = 32'h0200_0000;
  localparam int unsigned UCAST_IDS = 1 << 18;
  localparam int unsigned MCAST_IDS = 1 << 10;
  localparam int unsigned UNICAST = 32'(VC_UNICAST);
  localparam int unsigned ESCAPE = 32'(VC_ESCAPE);
  localparam int unsigned MCAST = 32'(VC_MCAST);
  localparam int unsigned RESP = 32'(VC_RESP);

  class router_packet;
    int unsigned        id;
    int unsigned        key;
    int unsigned        vc;
    int unsigned        source;
    logic        [31:0] words     [   $];
    bit                 expect_at [ENDS];
    bit                 done_at   [ENDS];
    int unsigned        remaining;
    int unsigned        order;
    int unsigned        hop_router[   $];
    int unsigned        hop_port  [   $];
    int unsigned        hop_vc    [   $];
  endclass

  // Mesh
  logic                       clk;
  logic                       rst_n;
  fz_flit_t   [NUM_PORTS-1:0] router_in_flit   [ROUTERS];
  fz_credit_t [NUM_PORTS-1:0] router_out_credit[ROUTERS];
  fz_flit_t   [NUM_PORTS-1:0] router_out_flit  [ROUTERS];
  fz_credit_t [NUM_PORTS-1:0] router_in_credit [ROUTERS];
  fz_flit_t                   source_flit_q    [   ENDS];
  fz_credit_t                 sink_credit      [   ENDS];
  fz_credit_t                 sink_credit_q    [   ENDS];
  fz_flit_t                   sink_flit        [   ENDS];
  fz_credit_t                 source_credit    [   ENDS];

  for (genvar y = 0; y < MY; y++) begin : g_row
    for (genvar x = 0; x < MX; x++) begin : g_col
      localparam int unsigned R = y * MX + x;

      fz_router #(
          .MESH_X(MX),
          .MESH_Y(MY),
          .SPAN  (SPAN)
      ) u_router (
          .clk               (clk),
          .rst_n             (rst_n),
          .mesh_router_x     (ROUTER_COORD_W'(x)),
          .mesh_router_y     (ROUTER_COORD_W'(y)),
          .link_router_flit  (router_in_flit[R]),
          .router_link_credit(router_out_credit[R]),
          .router_link_flit  (router_out_flit[R]),
          .link_router_credit(router_in_credit[R])
      );

      // Wire the neighbours and tie off the edges
      if (y + 1 < MY) begin : g_north
        assign router_in_flit[R][PORT_NORTH]   = router_out_flit[R+MX][PORT_SOUTH];
        assign router_in_credit[R][PORT_NORTH] = router_out_credit[R+MX][PORT_SOUTH];
      end else begin : g_north_edge
        assign router_in_flit[R][PORT_NORTH]   = '0;
        assign router_in_credit[R][PORT_NORTH] = '0;
      end
      if (x + 1 < MX) begin : g_east
        assign router_in_flit[R][PORT_EAST]   = router_out_flit[R+1][PORT_WEST];
        assign router_in_credit[R][PORT_EAST] = router_out_credit[R+1][PORT_WEST];
      end else begin : g_east_edge
        assign router_in_flit[R][PORT_EAST]   = '0;
        assign router_in_credit[R][PORT_EAST] = '0;
      end
      if (y > 0) begin : g_south
        assign router_in_flit[R][PORT_SOUTH]   = router_out_flit[R-MX][PORT_NORTH];
        assign router_in_credit[R][PORT_SOUTH] = router_out_credit[R-MX][PORT_NORTH];
      end else begin : g_south_edge
        assign router_in_flit[R][PORT_SOUTH]   = '0;
        assign router_in_credit[R][PORT_SOUTH] = '0;
      end
      if (x > 0) begin : g_west
        assign router_in_flit[R][PORT_WEST]   = router_out_flit[R-1][PORT_EAST];
        assign router_in_credit[R][PORT_WEST] = router_out_credit[R-1][PORT_EAST];
      end else if (y == 0) begin : g_controller
        assign router_in_flit[R][PORT_WEST]   = source_flit_q[CTRL];
        assign router_in_credit[R][PORT_WEST] = sink_credit[CTRL];
      end else begin : g_west_edge
        assign router_in_flit[R][PORT_WEST]   = '0;
        assign router_in_credit[R][PORT_WEST] = '0;
      end
      assign router_in_flit[R][PORT_LOCAL] = source_flit_q[R];
      assign router_in_credit[R][PORT_LOCAL] = sink_credit[R];
      assign sink_flit[R] = router_out_flit[R][PORT_LOCAL];
      assign source_credit[R] = router_out_credit[R][PORT_LOCAL];
    end
  end

  assign sink_flit[CTRL] = router_out_flit[0][PORT_WEST];
  assign source_credit[CTRL] = router_out_credit[0][PORT_WEST];

  // Test state
  string           test_name;
  int unsigned     checks;
  int unsigned     errors;
  longint unsigned cycle;
  int unsigned     next_ucast_id;
  int unsigned     next_mcast_id;
  int unsigned     next_word;
  int unsigned     next_order;
  int              sink_last_order     [ENDS];
  router_packet    table_by_key        [int unsigned];

  router_packet    source_queue        [ENDS]         [NUM_VCS] [$];
  router_packet    source_current      [ENDS]         [NUM_VCS];
  int unsigned     source_index        [ENDS]         [NUM_VCS];
  int unsigned     source_count        [ENDS]         [NUM_VCS];
  bit              source_credit_seen  [ENDS]         [NUM_VCS];
  int unsigned     source_idle_percent;

  fz_flit_t        sink_queue          [ENDS]         [NUM_VCS] [$];
  router_packet    sink_current        [ENDS]         [NUM_VCS];
  int unsigned     sink_index          [ENDS]         [NUM_VCS];
  bit              sink_ideal          [ENDS];
  bit              sink_hold           [ENDS];
  bit              sink_stall          [ENDS];
  int unsigned     sink_accept_percent;
  bit              sink_random_hold;

  longint unsigned sink_first          [ENDS];
  longint unsigned sink_last           [ENDS];
  int unsigned     sink_flits          [ENDS];
  int unsigned     delivered_packets;

  // Return credits at once from an ideal sink, else from its pops
  always_comb begin
    for (int s = 0; s < ENDS; s++) begin
      sink_credit[s] = sink_credit_q[s];
      if (sink_ideal[s] && sink_flit[s].valid) begin
        sink_credit[s][sink_flit[s].vc] = 1'b1;
      end
    end
  end

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL (watchdog at cycle %0d)", cycle);
      $fatal(1, "watchdog expired");
    end
    if (cycle % 2000 == 0 && cycle != 0) begin
      $display("[%0d] %0d packets delivered, %0d in flight", cycle, delivered_packets,
               table_by_key.size());
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "too many errors");
    end
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  // Reference routing, from the specification
  // A tile outside the mesh belongs to the nearest edge router
  function automatic int unsigned router_of_tile(input int unsigned tx, input int unsigned ty);
    int unsigned rx;
    int unsigned ry;
    rx = (tx / SPAN < MX) ? tx / SPAN : MX - 1;
    ry = (ty / SPAN < MY) ? ty / SPAN : MY - 1;
    return ry * MX + rx;
  endfunction

  function automatic int unsigned tile_x(input int unsigned router);
    return (router % MX) * SPAN;
  endfunction

  function automatic int unsigned tile_y(input int unsigned router);
    return (router / MX) * SPAN;
  endfunction

  function automatic int unsigned header_key(input int unsigned vc, input logic [31:0] header);
    if (vc == MCAST) begin
      return KEY_MCAST | 32'({header[9:6], header[5:0]});
    end
    return KEY_UCAST | 32'({header[17:6], header[5:0]});
  endfunction

  function automatic void add_payload(router_packet packet, input int unsigned length);
    for (int unsigned k = 0; k < length; k++) begin
      packet.words.push_back({8'(k), 24'(next_word)});
      next_word++;
    end
    packet.remaining = 0;
    for (int unsigned s = 0; s < ENDS; s++) begin
      packet.remaining += packet.expect_at[s];
    end
  endfunction

  function automatic router_packet make_unicast(input int unsigned source, input int unsigned tx,
                                                input int unsigned ty, input int unsigned length);
    router_packet packet;
    packet = new();
    packet.id = next_ucast_id;
    next_ucast_id = (next_ucast_id + 1) % UCAST_IDS;
    packet.vc = UNICAST;
    packet.source = source;
    packet.words.push_back(
        {CLASS_UC_WRITE, 3'(length), 4'(tx), 4'(ty), 12'(packet.id >> 6), 6'(packet.id)});
    packet.key = header_key(packet.vc, packet.words[0]);
    packet.expect_at[router_of_tile(tx, ty)] = 1'b1;
    add_payload(packet, length);
    return packet;
  endfunction

  function automatic router_packet make_response(input int unsigned source,
                                                 input int unsigned length);
    router_packet packet;
    packet = new();
    packet.id = next_ucast_id;
    next_ucast_id = (next_ucast_id + 1) % UCAST_IDS;
    packet.vc = RESP;
    packet.source = source;
    packet.words.push_back({
                           CLASS_RESPONSE,
                           3'(length),
                           4'(tile_x(source)),
                           4'(tile_y(source)),
                           12'(packet.id >> 6),
                           6'(packet.id)
                           });
    packet.key = header_key(packet.vc, packet.words[0]);
    packet.expect_at[CTRL] = 1'b1;
    add_payload(packet, length);
    return packet;
  endfunction

  function automatic router_packet make_mcast(input int unsigned tx0, input int unsigned ty0,
                                              input int unsigned tx1, input int unsigned ty1,
                                              input int unsigned length);
    router_packet packet;
    packet = new();
    packet.id = next_mcast_id;
    next_mcast_id = (next_mcast_id + 1) % MCAST_IDS;
    packet.vc = MCAST;
    packet.source = CTRL;
    packet.words.push_back({
                           CLASS_SCAN,
                           3'(length),
                           4'(tx0),
                           4'(ty0),
                           4'(tx1),
                           4'(ty1),
                           4'(packet.id >> 6),
                           6'(packet.id)
                           });
    packet.key = header_key(packet.vc, packet.words[0]);
    for (int unsigned r = 0; r < ROUTERS; r++) begin
      packet.expect_at[r] = (tile_x(r) + SPAN - 1 >= tx0) && (tile_x(r) <= tx1) &&
          (tile_y(r) + SPAN - 1 >= ty0) && (tile_y(r) <= ty1);
    end
    add_payload(packet, length);
    return packet;
  endfunction

  task automatic enqueue(router_packet packet);
    if (table_by_key.exists(packet.key)) begin
      fail($sformatf("packet key %0h reused while in flight", packet.key));
    end
    table_by_key[packet.key] = packet;
    packet.order = next_order++;
    source_queue[packet.source][packet.vc].push_back(packet);
  endtask

  // Check one flit at a sink against the packet it belongs to
  task automatic deliver(input int unsigned s, input fz_flit_t flit);
    router_packet packet;
    int unsigned  v;
    int unsigned  key;
    v = 32'(flit.vc);
    if (sink_flits[s] == 0) begin
      sink_first[s] = cycle;
    end
    sink_last[s] = cycle;
    sink_flits[s]++;
    if (flit.head) begin
      check(sink_current[s][v] == null, $sformatf("end %0d VC %0d: head inside a packet", s, v));
      key = header_key(v, flit.data);
      if (!table_by_key.exists(key)) begin
        fail($sformatf("end %0d VC %0d: unknown packet %h", s, v, flit.data));
        return;
      end
      packet = table_by_key[key];
      check(packet.words[0] == flit.data, $sformatf(
            "end %0d: header %h, expected %h", s, flit.data, packet.words[0]));
      check(packet.expect_at[s], $sformatf("end %0d: packet %0h not addressed here", s, key));
      check(!packet.done_at[s], $sformatf("end %0d: packet %0h delivered twice", s, key));
      if (packet.vc == UNICAST) begin
        check(v == UNICAST || v == ESCAPE, $sformatf("end %0d: unicast packet on VC %0d", s, v));
      end else begin
        check(v == packet.vc, $sformatf("end %0d: packet of VC %0d on VC %0d", s, packet.vc, v));
      end
      // Multicast packets from the controller keep their order at every end
      if (v == MCAST) begin
        check(int'(packet.order) > sink_last_order[s], $sformatf(
              "end %0d: multicast packet %0h overtook an older one", s, key));
        sink_last_order[s] = packet.order;
      end
      sink_current[s][v] = packet;
      sink_index[s][v]   = 0;
    end else begin
      packet = sink_current[s][v];
      if (packet == null) begin
        fail($sformatf("end %0d VC %0d: body flit without a head", s, v));
        return;
      end
      check(flit.data == packet.words[sink_index[s][v]], $sformatf(
            "end %0d VC %0d: flit %0d is %h, expected %h",
            s,
            v,
            sink_index[s][v],
            flit.data,
            packet.words[sink_index[s][v]]
            ));
    end
    check(flit.tail == (sink_index[s][v] + 1 == packet.words.size()), $sformatf(
          "end %0d VC %0d: tail flag wrong at flit %0d", s, v, sink_index[s][v]));
    sink_index[s][v]++;
    if (flit.tail) begin
      packet.done_at[s] = 1'b1;
      packet.remaining--;
      sink_current[s][v] = null;
      if (packet.remaining == 0) begin
        table_by_key.delete(packet.key);
        delivered_packets++;
      end
    end
  endtask

  // Sinks take flits into their buffers and pop them at random
  task automatic sink_step();
    for (int s = 0; s < ENDS; s++) begin
      fz_flit_t flit;
      flit = sink_flit[s];
      if (flit.valid) begin
        if (sink_ideal[s]) begin
          deliver(s, flit);
        end else begin
          check(sink_queue[s][flit.vc].size() < vc_depth(32'(flit.vc)), $sformatf(
                "end %0d VC %0d: flit beyond the credits", s, flit.vc));
          sink_queue[s][flit.vc].push_back(flit);
        end
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        sink_credit_q[s][v] <= 1'b0;
        if (!sink_ideal[s] && !sink_hold[s] && !sink_stall[s] && sink_queue[s][v].size() != 0 &&
            ($urandom_range(
                99
            ) < sink_accept_percent)) begin
          deliver(s, sink_queue[s][v].pop_front());
          sink_credit_q[s][v] <= 1'b1;
        end
      end
    end
  endtask

  // Sources send one flit per cycle on a VC that has a credit
  task automatic source_step();
    for (int s = 0; s < ENDS; s++) begin
      int unsigned available[NUM_VCS];
      int unsigned ready[$];
      for (int v = 0; v < NUM_VCS; v++) begin
        available[v] = source_count[s][v] + source_credit_seen[s][v];
        source_credit_seen[s][v] = source_credit[s][v];
        if (source_current[s][v] != null) begin
          if (available[v] != 0) begin
            ready.push_back(v);
          end
        end else if (source_queue[s][v].size() != 0) begin
          if (available[v] >= ((v == MCAST) ? source_queue[s][v][0].words.size() : 1)) begin
            ready.push_back(v);
          end
        end
      end
      source_flit_q[s] <= '0;
      if (ready.size() != 0 && ($urandom_range(99) >= source_idle_percent)) begin
        int unsigned v;
        router_packet packet;
        fz_flit_t flit;
        v = ready[$urandom_range(ready.size()-1)];
        if (source_current[s][v] == null) begin
          source_current[s][v] = source_queue[s][v].pop_front();
          source_index[s][v]   = 0;
        end
        packet = source_current[s][v];
        flit.valid = 1'b1;
        flit.vc = VC_W'(v);
        flit.head = (source_index[s][v] == 0);
        flit.tail = (source_index[s][v] + 1 == packet.words.size());
        flit.data = packet.words[source_index[s][v]];
        source_flit_q[s] <= flit;
        source_index[s][v]++;
        available[v]--;
        if (flit.tail) begin
          source_current[s][v] = null;
        end
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        source_count[s][v] = available[v];
      end
    end
  endtask

  // Log every head on the links between routers
  task automatic monitor_step();
    for (int r = 0; r < ROUTERS; r++) begin
      for (int p = 0; p < NUM_MESH_PORTS; p++) begin
        fz_flit_t flit;
        int unsigned key;
        flit = router_out_flit[r][p];
        if (flit.valid && flit.head) begin
          key = header_key(32'(flit.vc), flit.data);
          if (table_by_key.exists(key)) begin
            table_by_key[key].hop_router.push_back(r);
            table_by_key[key].hop_port.push_back(p);
            table_by_key[key].hop_vc.push_back(32'(flit.vc));
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < ENDS; s++) begin
        source_flit_q[s] <= '0;
        sink_credit_q[s] <= '0;
      end
    end else begin
      monitor_step();
      sink_step();
      source_step();
    end
  end

  // Random sink stalls
  always @(posedge clk) begin
    if (!sink_random_hold) begin
      for (int s = 0; s < ENDS; s++) begin
        sink_stall[s] <= 1'b0;
      end
    end else if (rst_n && ($urandom_range(63) == 0)) begin
      int unsigned s;
      s = $urandom_range(ROUTERS - 1);
      sink_stall[s] <= !sink_stall[s];
    end
  end

  // Reset the mesh and forget what was in flight
  task automatic reset_mesh(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    for (int s = 0; s < ENDS; s++) begin
      sink_hold[s] = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        source_queue[s][v].delete();
        source_current[s][v] = null;
        source_index[s][v] = 0;
        source_count[s][v] = vc_depth(v);
        source_credit_seen[s][v] = 1'b0;
        sink_queue[s][v].delete();
        sink_current[s][v] = null;
        sink_index[s][v]   = 0;
      end
    end
    table_by_key.delete();
    for (int s = 0; s < ENDS; s++) begin
      sink_last_order[s] = -1;
    end
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic drain(input string phase);
    int unsigned waited;
    bit busy;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = (table_by_key.size() != 0);
      for (int s = 0; s < ENDS; s++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          busy |= (source_queue[s][v].size() != 0) || (source_current[s][v] != null);
        end
      end
    end while (busy && waited < DRAIN_LIMIT);
    if (busy) begin
      foreach (table_by_key[key]) begin
        fail($sformatf(
             "%s: packet %0h from end %0d never completed", phase, key, table_by_key[key].source));
      end
      $display("RESULT: FAIL (%s did not drain)", phase);
      $fatal(1, "mesh did not drain");
    end
    $display("[%0d] %s drained, %0d packets delivered", cycle, phase, delivered_packets);
  endtask

  // Traffic generators
  function automatic int unsigned random_length();
    return $urandom_range(MAX_PAYLOAD_FLITS);
  endfunction

  task automatic random_traffic(input int unsigned packets, input bit local_unicast);
    for (int unsigned n = 0; n < packets; n++) begin
      int unsigned kind;
      int unsigned tx0;
      int unsigned tx1;
      int unsigned ty0;
      int unsigned ty1;
      kind = $urandom_range(3);
      case (kind)
        0: begin
          tx0 = $urandom_range(GRID_X - 1);
          tx1 = $urandom_range(GRID_X - 1, tx0);
          ty0 = $urandom_range(GRID_Y - 1);
          ty1 = $urandom_range(GRID_Y - 1, ty0);
          enqueue(make_mcast(tx0, ty0, tx1, ty1, random_length()));
        end
        1: begin
          enqueue(make_unicast(
                  CTRL, $urandom_range(GRID_X - 1), $urandom_range(GRID_Y - 1), random_length()));
        end
        2: begin
          enqueue(make_response($urandom_range(ROUTERS - 1), random_length()));
        end
        default: begin
          enqueue(make_unicast(
                  local_unicast ? $urandom_range(
                      ROUTERS - 1
                  ) : CTRL,
                  $urandom_range(
                      GRID_X - 1
                  ),
                  $urandom_range(
                      GRID_Y - 1
                  ),
                  random_length()
                  ));
        end
      endcase
    end
  endtask

  task automatic set_sinks(input bit ideal, input int unsigned accept_percent);
    for (int s = 0; s < ROUTERS; s++) begin
      sink_ideal[s] = ideal;
    end
    sink_ideal[CTRL] = 1'b1;
    sink_accept_percent = accept_percent;
  endtask

  task automatic clear_rate();
    for (int s = 0; s < ENDS; s++) begin
      sink_flits[s] = 0;
    end
  endtask

  // Check that an end saw one flit every cycle
  task automatic check_rate(input int unsigned s, input int unsigned flits, input string what);
    longint unsigned span;
    span = sink_last[s] - sink_first[s] + 1;
    $display("[%0d] %s at end %0d: %0d flits in %0d cycles (%0.3f flits per cycle)", cycle, what,
             s, sink_flits[s], span, real'(sink_flits[s]) / real'(span));
    check(sink_flits[s] == flits, $sformatf(
          "%s: %0d flits, expected %0d", what, sink_flits[s], flits));
    check(span == longint'(flits), $sformatf("%s: %0d cycles for %0d flits", what, span, flits));
  endtask

  // Tests
  task automatic test_random(input int unsigned packets);
    set_sinks(1'b0, 30 + $urandom_range(60));
    sink_random_hold = 1'b1;
    source_idle_percent = $urandom_range(40);
    $display("[%0d] random traffic: %0d packets, sinks accept %0d%%, sources idle %0d%%", cycle,
             packets, sink_accept_percent, source_idle_percent);
    random_traffic(packets, 1'b1);
    drain("random traffic");
  endtask

  task automatic test_reset(input int unsigned packets);
    set_sinks(1'b0, 50);
    sink_random_hold = 1'b0;
    source_idle_percent = 10;
    random_traffic(packets, 1'b1);
    repeat ($urandom_range(400, 100)) @(posedge clk);
    $display("[%0d] reset in mid-traffic, %0d packets in flight", cycle, table_by_key.size());
    reset_mesh($urandom_range(8, 1));
    // Offer new packets in the first cycle after the reset
    random_traffic(packets, 1'b1);
    drain("traffic after reset");
  endtask

  task automatic test_mcast_rect();
    int unsigned shapes;
    set_sinks(1'b1, 100);
    sink_random_hold = 1'b0;
    source_idle_percent = 0;
    shapes = 0;
    for (int unsigned tx0 = 0; tx0 < GRID_X; tx0++) begin
      for (int unsigned tx1 = tx0; tx1 < GRID_X; tx1++) begin
        for (int unsigned ty0 = 0; ty0 < GRID_Y; ty0++) begin
          for (int unsigned ty1 = ty0; ty1 < GRID_Y; ty1++) begin
            enqueue(make_mcast(tx0, ty0, tx1, ty1, random_length()));
            shapes++;
          end
        end
      end
    end
    $display("[%0d] multicast over %0d rectangles", cycle, shapes);
    drain("multicast rectangles");
    test_mcast_exact_credit();
  endtask

  // A multicast head leaves when its output VC has credits for exactly its packet.
  // The end at router 0 holds its flits, so only the credits of its buffer remain.
  task automatic test_mcast_exact_credit();
    int unsigned first_flits;
    int unsigned depth;
    depth = vc_depth(MCAST);
    first_flits = depth - MAX_PKT_FLITS;
    set_sinks(1'b0, 100);
    sink_hold[0] = 1'b1;
    $display("[%0d] multicast head with %0d credits left for a %0d-flit packet", cycle,
             depth - first_flits, MAX_PKT_FLITS);

    // Fill the held buffer, then offer a packet that fits exactly
    enqueue(make_mcast(0, 0, 0, 0, first_flits - 1));
    enqueue(make_mcast(0, 0, 0, 0, MAX_PKT_FLITS - 1));
    repeat (100) @(posedge clk);
    check(sink_queue[0][MCAST].size() == depth, $sformatf(
          "multicast exact credit: %0d flits in the held buffer, expected %0d",
          sink_queue[0][MCAST].size(), depth));
    sink_hold[0] = 1'b0;
    drain("multicast exact credit");
    set_sinks(1'b1, 100);
  endtask

  task automatic test_mcast_rate(input int unsigned packets);
    set_sinks(1'b1, 100);
    sink_random_hold = 1'b0;
    source_idle_percent = 0;
    clear_rate();
    for (int unsigned n = 0; n < packets; n++) begin
      enqueue(make_mcast(0, 0, GRID_X - 1, GRID_Y - 1, MAX_PAYLOAD_FLITS));
    end
    drain("back-to-back multicast");
    for (int unsigned r = 0; r < ROUTERS; r++) begin
      check_rate(r, packets * MAX_PKT_FLITS, "multicast rate");
    end
  endtask

  task automatic test_unicast_rate(input int unsigned packets);
    set_sinks(1'b1, 100);
    sink_random_hold = 1'b0;
    source_idle_percent = 0;
    clear_rate();
    for (int unsigned n = 0; n < packets; n++) begin
      enqueue(make_unicast(CTRL, GRID_X - 1, GRID_Y - 1, MAX_PAYLOAD_FLITS));
    end
    drain("back-to-back unicast");
    check_rate(ROUTERS - 1, packets * MAX_PKT_FLITS, "unicast rate");
    clear_rate();
    for (int unsigned n = 0; n < packets; n++) begin
      enqueue(make_response(ROUTERS - 1, MAX_PAYLOAD_FLITS));
    end
    drain("back-to-back responses");
    check_rate(CTRL, packets * MAX_PKT_FLITS, "response rate");
  endtask

  // A head finds both adaptive VCs out of credit, takes the escape VC and
  // returns to the adaptive VC at the next router.
  task automatic test_escape();
    router_packet east;
    router_packet north;
    router_packet corner;
    int unsigned fill_flits;
    int unsigned east_router;
    int unsigned north_router;
    int unsigned corner_router;
    bit seen_escape;
    bit seen_return;
    set_sinks(1'b0, 100);
    sink_random_hold = 1'b0;
    source_idle_percent = 0;
    east_router = 1;
    north_router = MX;
    corner_router = MX + 1;
    sink_hold[east_router] = 1'b1;
    sink_hold[north_router] = 1'b1;
    // Fill the held router's input VC and its sink, one full packet and the rest
    fill_flits = 2 * UNICAST_DEPTH;
    east = make_unicast(CTRL, SPAN, 0, MAX_PAYLOAD_FLITS);
    enqueue(east);
    if (fill_flits > MAX_PKT_FLITS) begin
      enqueue(make_unicast(CTRL, SPAN, 0, fill_flits - MAX_PKT_FLITS - 1));
    end
    north = make_unicast(CTRL, 0, SPAN, MAX_PAYLOAD_FLITS);
    enqueue(north);
    if (fill_flits > MAX_PKT_FLITS) begin
      enqueue(make_unicast(CTRL, 0, SPAN, fill_flits - MAX_PKT_FLITS - 1));
    end
    corner = make_unicast(CTRL, SPAN, SPAN, 3);
    enqueue(corner);
    repeat (200) @(posedge clk);
    check(corner.done_at[corner_router], "escape: corner packet not delivered past the stall");
    seen_escape = 1'b0;
    seen_return = 1'b0;
    for (int h = 0; h < corner.hop_router.size(); h++) begin
      $display("[%0d] escape: corner packet left router %0d port %0d on VC %0d", cycle,
               corner.hop_router[h], corner.hop_port[h], corner.hop_vc[h]);
      if (corner.hop_router[h] == 0 && corner.hop_vc[h] == ESCAPE) begin
        seen_escape = 1'b1;
      end
      if (corner.hop_router[h] != 0 && corner.hop_vc[h] == UNICAST && seen_escape) begin
        seen_return = 1'b1;
      end
    end
    check(seen_escape, "escape: corner packet did not take the escape VC");
    check(seen_return, "escape: corner packet did not return to the adaptive VC");
    sink_hold[east_router]  = 1'b0;
    sink_hold[north_router] = 1'b0;
    drain("escape and return");
  endtask

  // One hub of the tree stops taking flits while multicast packets over the
  // whole grid and over the East column follow each other; every packet must
  // arrive, in order, once the hub takes flits again.
  task automatic test_mcast_stall(input int unsigned packets);
    int unsigned held;
    set_sinks(1'b0, 100);
    sink_random_hold = 1'b0;
    source_idle_percent = 0;
    held = 0;
    sink_hold[held] = 1'b1;
    for (int unsigned n = 0; n < packets; n++) begin
      if (n % 2 == 0) begin
        enqueue(make_mcast(0, 0, GRID_X - 1, GRID_Y - 1, random_length()));
      end else begin
        enqueue(make_mcast(GRID_X - SPAN, 0, GRID_X - 1, GRID_Y - 1, random_length()));
      end
    end
    repeat (500) @(posedge clk);
    check(table_by_key.size() != 0, "multicast stall: every packet passed a held hub");
    $display("[%0d] multicast stall: %0d packets wait behind the held hub", cycle,
             table_by_key.size());
    sink_hold[held] = 1'b0;
    drain("multicast stall");
  endtask

  // Unicast packets to tiles beyond the mesh edge end at the edge router
  task automatic test_outside(input int unsigned packets);
    set_sinks(1'b0, 80);
    sink_random_hold = 1'b0;
    source_idle_percent = 20;
    for (int unsigned n = 0; n < packets; n++) begin
      int unsigned tx;
      int unsigned ty;
      tx = $urandom_range(15);
      ty = $urandom_range(15, (n % 2 == 0) ? GRID_Y : 0);
      enqueue(make_unicast(
              (n % 3 == 0) ? CTRL : $urandom_range(ROUTERS - 1), tx, ty, random_length()));
    end
    drain("unicast beyond the edge");
  endtask

  initial begin
    int unsigned seed;
    int unsigned packets;
    rst_n = 1'b0;
    cycle = 0;
    checks = 0;
    errors = 0;
    next_ucast_id = 0;
    next_mcast_id = 0;
    next_word = 0;
    next_order = 0;
    delivered_packets = 0;
    sink_random_hold = 1'b0;
    source_idle_percent = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("packets=%d", packets)) begin
      packets = 400;
    end
    set_sinks(1'b1, 100);
    for (int s = 0; s < ENDS; s++) begin
      sink_hold[s]  = 1'b0;
      sink_flits[s] = 0;
    end
    $display("[0] router mesh %0dx%0d, span %0d, test %s", MX, MY, SPAN, test_name);
    reset_mesh(4);
    case (test_name)
      "random": test_random(packets);
      "reset": test_reset(packets);
      "mcast_rect": test_mcast_rect();
      "mcast_rate": test_mcast_rate(packets);
      "unicast_rate": test_unicast_rate(packets);
      "escape": test_escape();
      "mcast_stall": test_mcast_stall(packets);
      "outside": test_outside(packets);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (20) @(posedge clk);
    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", errors, checks);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
