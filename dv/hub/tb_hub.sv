// Hub unit testbench

module tb_hub;
  import fz_pkg::*;

`ifdef FZ_SMALL
  localparam int unsigned ROUTER_X = 2;
  localparam int unsigned ROUTER_Y = 1;
`else
  localparam int unsigned ROUTER_X = 1;
  localparam int unsigned ROUTER_Y = 2;
`endif
  localparam int unsigned SPAN = ROUTER_SPAN;
  localparam int unsigned NODES = NODES_PER_ROUTER;
  localparam int unsigned REQUEST_VCS = 3;
  localparam int unsigned UNICAST = int'(VC_UNICAST);
  localparam int unsigned ESCAPE = int'(VC_ESCAPE);
  localparam int unsigned MCAST = int'(VC_MCAST);
  localparam int unsigned RESP = int'(VC_RESP);
  localparam int unsigned SCAN = int'(CLASS_SCAN);
  localparam int unsigned UC_WRITE = int'(CLASS_UC_WRITE);
  localparam int unsigned UC_READ = int'(CLASS_UC_READ);
  localparam int unsigned DATA_SLOTS = 2;
  localparam int unsigned CONTROL_SLOTS = 1;
  localparam int unsigned SLOT_DATA = 0;
  localparam int unsigned SLOT_CONTROL = 1;
  localparam int unsigned CREDIT_STAGES = 2;
  localparam int unsigned THROUGHPUT_PACKETS = 64;
  localparam longint unsigned WATCHDOG_CYCLES = 500000;
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned MAX_ERRORS = 20;

  class hub_packet;
    int unsigned      id;
    int unsigned      vc;
    int unsigned      node;
    logic [NODES-1:0] dest;
    logic [31:0]      words[$];
  endclass

  // DUT ports
  logic                    clk;
  logic                    rst_n;
  fz_flit_t                router_hub_flit;
  fz_credit_t              hub_router_credit;
  fz_flit_t                hub_router_flit;
  fz_credit_t              router_hub_credit;
  logic [NODES-1:0][3:0]   tile_hub_type;
  fz_flit_t [NODES-1:0]    hub_node_flit;
  logic [NODES-1:0]        node_hub_ready;
  fz_flit_t [NODES-1:0]    node_hub_flit;
  logic [NODES-1:0]        hub_node_ready;

  fz_hub #(
    .SPAN(SPAN)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .mesh_hub_router_x(ROUTER_COORD_W'(ROUTER_X)),
    .mesh_hub_router_y(ROUTER_COORD_W'(ROUTER_Y)),
    .router_hub_flit  (router_hub_flit),
    .hub_router_credit(hub_router_credit),
    .hub_router_flit  (hub_router_flit),
    .router_hub_credit(router_hub_credit),
    .tile_hub_type    (tile_hub_type),
    .hub_node_flit    (hub_node_flit),
    .node_hub_ready   (node_hub_ready),
    .node_hub_flit    (node_hub_flit),
    .hub_node_ready   (hub_node_ready)
  );

  // Test state
  int unsigned     checks;
  int unsigned     errors;
  longint unsigned cycle;
  int unsigned     next_id;

  int unsigned     idle_percent;
  int unsigned     ready_percent;
  int unsigned     hold_max;
  int unsigned     resp_percent;
  int unsigned     drain_percent;
  bit              block_data[NODES];

  hub_packet       send_q[REQUEST_VCS][$];
  hub_packet       expect_q[NODES][REQUEST_VCS][$];
  hub_packet       current[REQUEST_VCS];
  int unsigned     current_index[REQUEST_VCS];
  int              credits[REQUEST_VCS];
  fz_credit_t      credit_stage_q[CREDIT_STAGES];

  bit              rx_active[NODES];
  int unsigned     data_free[NODES];
  int unsigned     control_free[NODES];
  bit              accept_enable[NODES];
  logic [31:0]     rx_words[NODES][$];
  longint unsigned release_cycle[NODES][$];
  int unsigned     release_kind[NODES][$];
  int unsigned     delivered[NODES];

  hub_packet       resp_pending[NODES][$];
  hub_packet       resp_expect[NODES][$];
  hub_packet       resp_current[NODES];
  int unsigned     resp_index[NODES];
  int unsigned     resp_buffer_count;
  logic [31:0]     resp_rx_words[$];
  int              resp_rx_node;
  int unsigned     responses_checked;

  int unsigned     generate_left;
  int unsigned     generated;

  bit              measure_enable;
  longint unsigned measure_first;
  longint unsigned measure_last;
  int unsigned     measure_flits;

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
  end

  task automatic fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "too many errors");
    end
  endtask

  // Tile coordinates of a node
  function automatic int unsigned tile_x(input int unsigned node);
    return ROUTER_X * SPAN + node % SPAN;
  endfunction

  function automatic int unsigned tile_y(input int unsigned node);
    return ROUTER_Y * SPAN + node / SPAN;
  endfunction

  // Reference destination model
  function automatic logic [NODES-1:0] expected_dest(input int unsigned vc,
                                                     input logic [31:0] header);
    logic [NODES-1:0] dest;
    int unsigned tx0;
    int unsigned ty0;
    int unsigned tx1;
    int unsigned ty1;
    int unsigned kind;

    dest = '0;
    tx0 = int'(header[25:22]);
    ty0 = int'(header[21:18]);
    tx1 = int'(header[17:14]);
    ty1 = int'(header[13:10]);
    kind = int'(header[9:6]);
    for (int unsigned node = 0; node < NODES; node++) begin
      if (vc == MCAST) begin
        dest[node] = (tile_x(node) >= tx0) && (tile_x(node) <= tx1)
                  && (tile_y(node) >= ty0) && (tile_y(node) <= ty1)
                  && ((kind == 15) || (kind == int'(tile_hub_type[node])));
      end else begin
        dest[node] = (int'(header[25:22]) == tile_x(node)) && (int'(header[21:18]) == tile_y(node));
      end
    end
    return dest;
  endfunction

  // Packet generators
  function automatic logic [31:0] random_word();
    return $urandom();
  endfunction

  function automatic hub_packet make_ucast(input int unsigned vc, input int unsigned pkt_class,
                                           input int unsigned tx, input int unsigned ty,
                                           input int unsigned length);
    hub_packet packet;
    logic [31:0] header;

    packet = new();
    packet.id = next_id++;
    packet.vc = vc;
    header = {3'(pkt_class), 3'(length), 4'(tx), 4'(ty), 12'(packet.id), 6'(packet.id >> 12)};
    packet.words.push_back(header);
    for (int unsigned word = 0; word < length; word++) begin
      packet.words.push_back((word == 0) ? packet.id : random_word());
    end
    packet.dest = expected_dest(vc, header);
    return packet;
  endfunction

  function automatic hub_packet make_mcast(input int unsigned pkt_class, input int unsigned tx0,
                                           input int unsigned ty0, input int unsigned tx1,
                                           input int unsigned ty1, input int unsigned kind,
                                           input int unsigned length);
    hub_packet packet;
    logic [31:0] header;

    packet = new();
    packet.id = next_id++;
    packet.vc = MCAST;
    header = {3'(pkt_class), 3'(length), 4'(tx0), 4'(ty0), 4'(tx1), 4'(ty1), 4'(kind),
              6'(packet.id)};
    packet.words.push_back(header);
    for (int unsigned word = 0; word < length; word++) begin
      packet.words.push_back((word == 0) ? packet.id : random_word());
    end
    packet.dest = expected_dest(MCAST, header);
    return packet;
  endfunction

  function automatic hub_packet random_request();
    int unsigned pick;
    int unsigned pkt_class;
    int unsigned length;
    int unsigned node;
    int unsigned tx;
    int unsigned ty;
    int unsigned tx0;
    int unsigned ty0;
    int unsigned tx1;
    int unsigned ty1;
    int unsigned kind;
    int unsigned low_x;
    int unsigned low_y;

    pick = $urandom_range(0, 99);
    if (pick < 55) begin
      pkt_class = 3 + $urandom_range(0, 2);
      length = (pkt_class == 4) ? 0 : (pkt_class == 5) ? 6 + $urandom_range(0, 1)
             : $urandom_range(0, 7);
      if ($urandom_range(0, 99) < 85) begin
        node = $urandom_range(0, NODES - 1);
        tx = tile_x(node);
        ty = tile_y(node);
      end else begin
        tx = $urandom_range(0, TILE_GRID_DIM - 1);
        ty = $urandom_range(0, TILE_GRID_DIM - 1);
      end
      return make_ucast(($urandom_range(0, 3) == 0) ? 1 : 0, pkt_class, tx, ty, length);
    end

    pkt_class = $urandom_range(0, 2);
    length = (pkt_class == 1) ? (($urandom_range(0, 1) == 0) ? 7 : $urandom_range(1, 7))
           : (pkt_class == 2) ? $urandom_range(2, 7) : $urandom_range(0, 2);
    if ($urandom_range(0, 99) < 75) begin
      low_x = (ROUTER_X * SPAN >= 2) ? ROUTER_X * SPAN - 2 : 0;
      low_y = (ROUTER_Y * SPAN >= 2) ? ROUTER_Y * SPAN - 2 : 0;
      tx0 = $urandom_range(low_x, ROUTER_X * SPAN + SPAN - 1);
      ty0 = $urandom_range(low_y, ROUTER_Y * SPAN + SPAN - 1);
      tx1 = $urandom_range(tx0, (tx0 + 3 < TILE_GRID_DIM) ? tx0 + 3 : TILE_GRID_DIM - 1);
      ty1 = $urandom_range(ty0, (ty0 + 3 < TILE_GRID_DIM) ? ty0 + 3 : TILE_GRID_DIM - 1);
    end else begin
      tx0 = $urandom_range(0, TILE_GRID_DIM - 1);
      ty0 = $urandom_range(0, TILE_GRID_DIM - 1);
      tx1 = $urandom_range(tx0, TILE_GRID_DIM - 1);
      ty1 = $urandom_range(ty0, TILE_GRID_DIM - 1);
    end
    kind = ($urandom_range(0, 99) < 40) ? 15 : $urandom_range(0, 3);
    return make_mcast(pkt_class, tx0, ty0, tx1, ty1, kind, length);
  endfunction

  function automatic hub_packet make_response(input int unsigned node);
    hub_packet packet;
    int unsigned length;

    packet = new();
    packet.id = next_id++;
    packet.vc = RESP;
    packet.node = node;
    length = $urandom_range(0, 7);
    packet.words.push_back({3'(CLASS_RESPONSE), 3'(length), 4'(tile_x(node)), 4'(tile_y(node)),
                            4'($urandom_range(0, 5)), 8'($urandom()), 6'(packet.id)});
    for (int unsigned word = 0; word < length; word++) begin
      packet.words.push_back((word == 0) ? packet.id : random_word());
    end
    return packet;
  endfunction

  function automatic bit same_words(input logic [31:0] expected[$], input logic [31:0] actual[$]);
    if (expected.size() != actual.size()) begin
      return 1'b0;
    end
    for (int index = 0; index < expected.size(); index++) begin
      if (expected[index] !== actual[index]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Queue a request and its expected deliveries
  task automatic submit(input hub_packet packet);
    send_q[packet.vc].push_back(packet);
    for (int unsigned node = 0; node < NODES; node++) begin
      if (packet.dest[node]) begin
        expect_q[node][packet.vc].push_back(packet);
      end
    end
  endtask

  function automatic int unsigned queued_requests();
    int unsigned total;
    total = 0;
    for (int unsigned vc = 0; vc < REQUEST_VCS; vc++) begin
      total += send_q[vc].size();
    end
    return total;
  endfunction

  // Router model driving the Local output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      router_hub_flit <= '0;
      for (int unsigned stage = 0; stage < CREDIT_STAGES; stage++) begin
        credit_stage_q[stage] <= '0;
      end
      for (int unsigned vc = 0; vc < REQUEST_VCS; vc++) begin
        credits[vc] = vc_depth(vc);
        current[vc] = null;
        current_index[vc] = 0;
        send_q[vc].delete();
      end
    end else begin
      int unsigned candidates[$];
      int unsigned vc;
      int unsigned need;
      fz_flit_t flit;

      // Take returned credits through the credit registers
      credit_stage_q[0] <= hub_router_credit;
      for (int unsigned stage = 1; stage < CREDIT_STAGES; stage++) begin
        credit_stage_q[stage] <= credit_stage_q[stage - 1];
      end
      for (int unsigned channel = 0; channel < REQUEST_VCS; channel++) begin
        if (credit_stage_q[CREDIT_STAGES - 1][channel]) begin
          credits[channel]++;
        end
        if (credits[channel] > int'(vc_depth(channel))) begin
          fail($sformatf("hub returned more credits than VC %0d holds", channel));
        end
      end

      // Pick a VC that may send
      candidates.delete();
      for (int unsigned channel = 0; channel < REQUEST_VCS; channel++) begin
        if ((current[channel] == null) && (send_q[channel].size() != 0)) begin
          current[channel] = send_q[channel].pop_front();
          current_index[channel] = 0;
        end
        if (current[channel] != null) begin
          need = ((channel == MCAST) && (current_index[channel] == 0))
               ? current[channel].words.size() : 1;
          if (credits[channel] >= int'(need)) begin
            candidates.push_back(channel);
          end
        end
      end

      flit = '0;
      if ((candidates.size() != 0) && ($urandom_range(0, 99) >= idle_percent)) begin
        vc = candidates[$urandom_range(0, candidates.size() - 1)];
        flit.valid = 1'b1;
        flit.vc = VC_W'(vc);
        flit.head = (current_index[vc] == 0);
        flit.tail = (current_index[vc] == current[vc].words.size() - 1);
        flit.data = current[vc].words[current_index[vc]];
        credits[vc]--;
        current_index[vc]++;
        if (flit.tail) begin
          current[vc] = null;
        end
      end
      router_hub_flit <= flit;
    end
  end

  // Throughput probe on the link
  always @(posedge clk) begin
    if (rst_n && measure_enable && router_hub_flit.valid && (router_hub_flit.vc == VC_MCAST)) begin
      if (measure_flits == 0) begin
        measure_first = cycle;
      end
      measure_last = cycle;
      measure_flits++;
    end
  end

  // Node slot model and delivery checks
  always_comb begin
    for (int unsigned node = 0; node < NODES; node++) begin
      logic data_ok;
      logic control_ok;
      logic slot_ok;
      logic [2:0] pkt_class;

      pkt_class = hub_node_flit[node].data[31:29];
      data_ok = (data_free[node] != 0) && !block_data[node];
      control_ok = (control_free[node] != 0);
      slot_ok = (pkt_class == CLASS_SCAN) ? data_ok
              : (pkt_class == CLASS_REPAIR) ? (data_ok || control_ok)
              : control_ok;
      node_hub_ready[node] = rx_active[node]
                          || (accept_enable[node] && hub_node_flit[node].valid
                              && hub_node_flit[node].head && slot_ok);
    end
  end

  task automatic check_delivery(input int unsigned node);
    int unsigned pkt_class;
    bit matched;

    pkt_class = int'(rx_words[node][0][31:29]);
    matched = 1'b0;
    for (int unsigned vc = 0; vc < REQUEST_VCS; vc++) begin
      if (matched || ((vc == MCAST) != (pkt_class <= 2))) begin
        continue;
      end
      if ((expect_q[node][vc].size() != 0) && same_words(expect_q[node][vc][0].words, rx_words[node])) begin
        void'(expect_q[node][vc].pop_front());
        matched = 1'b1;
      end
    end
    checks++;
    if (!matched) begin
      fail($sformatf("node %0d got an unexpected packet, header %08h, %0d flits", node,
                     rx_words[node][0], rx_words[node].size()));
    end
    delivered[node]++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned node = 0; node < NODES; node++) begin
        rx_active[node] <= 1'b0;
        data_free[node] <= DATA_SLOTS;
        control_free[node] <= CONTROL_SLOTS;
        accept_enable[node] <= 1'b0;
        rx_words[node].delete();
        release_cycle[node].delete();
        release_kind[node].delete();
        for (int unsigned vc = 0; vc < REQUEST_VCS; vc++) begin
          expect_q[node][vc].delete();
        end
      end
    end else begin
      for (int unsigned node = 0; node < NODES; node++) begin
        int unsigned data_next;
        int unsigned control_next;
        int unsigned kind;

        data_next = data_free[node];
        control_next = control_free[node];

        // Free slots whose packets were consumed
        for (int index = release_cycle[node].size() - 1; index >= 0; index--) begin
          if (release_cycle[node][index] <= cycle) begin
            if (release_kind[node][index] == SLOT_DATA) begin
              data_next++;
            end else begin
              control_next++;
            end
            release_cycle[node].delete(index);
            release_kind[node].delete(index);
          end
        end

        // Collect delivered flits
        if (hub_node_flit[node].valid && node_hub_ready[node]) begin
          if (hub_node_flit[node].head) begin
            if (rx_active[node]) begin
              fail($sformatf("node %0d got a head inside a packet", node));
            end
            rx_words[node].delete();
            if ((hub_node_flit[node].data[31:29] == CLASS_SCAN)
                || ((hub_node_flit[node].data[31:29] == CLASS_REPAIR) && (data_free[node] != 0)
                    && !block_data[node])) begin
              kind = SLOT_DATA;
              data_next--;
            end else begin
              kind = SLOT_CONTROL;
              control_next--;
            end
            release_kind[node].push_back(kind);
            release_cycle[node].push_back(64'hffff_ffff_ffff_ffff);
          end else if (!rx_active[node]) begin
            fail($sformatf("node %0d got a body flit outside a packet", node));
          end
          rx_words[node].push_back(hub_node_flit[node].data);
          if (hub_node_flit[node].tail) begin
            check_delivery(node);
            release_cycle[node][release_cycle[node].size() - 1] =
                cycle + 1 + longint'($urandom_range(0, hold_max));
          end
          rx_active[node] <= !hub_node_flit[node].tail;
        end

        data_free[node] <= data_next;
        control_free[node] <= control_next;
        accept_enable[node] <= ($urandom_range(0, 99) < ready_percent);
      end
    end
  end

  // Node response senders
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_hub_flit <= '0;
      for (int unsigned node = 0; node < NODES; node++) begin
        resp_pending[node].delete();
        resp_expect[node].delete();
        resp_current[node] = null;
        resp_index[node] = 0;
      end
    end else begin
      for (int unsigned node = 0; node < NODES; node++) begin
        fz_flit_t flit;
        hub_packet packet;

        // Advance on a taken flit
        if (resp_current[node] != null) begin
          if (node_hub_flit[node].valid && hub_node_ready[node]) begin
            resp_index[node]++;
          end else if (resp_index[node] != 0) begin
            fail($sformatf("hub refused node %0d inside a response", node));
          end
          if (resp_index[node] == resp_current[node].words.size()) begin
            resp_current[node] = null;
          end
        end

        // Make new responses
        if ((resp_percent != 0) && ($urandom_range(0, 99) < resp_percent)
            && (resp_pending[node].size() < 4)) begin
          packet = make_response(node);
          resp_pending[node].push_back(packet);
          resp_expect[node].push_back(packet);
        end

        if ((resp_current[node] == null) && (resp_pending[node].size() != 0)) begin
          resp_current[node] = resp_pending[node].pop_front();
          resp_index[node] = 0;
        end

        // Drive the next flit
        flit = '0;
        if (resp_current[node] != null) begin
          flit.valid = 1'b1;
          flit.vc = VC_RESP;
          flit.head = (resp_index[node] == 0);
          flit.tail = (resp_index[node] == resp_current[node].words.size() - 1);
          flit.data = resp_current[node].words[resp_index[node]];
        end
        node_hub_flit[node] <= flit;
      end
    end
  end

  // Router model at the Local input
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      router_hub_credit <= '0;
      resp_buffer_count = 0;
      resp_rx_words.delete();
      resp_rx_node = -1;
    end else begin
      bit drain;
      fz_credit_t credit;
      int unsigned tx;
      int unsigned ty;

      drain = (resp_buffer_count != 0) && ($urandom_range(0, 99) < drain_percent);
      if (drain) begin
        resp_buffer_count--;
      end
      credit = '0;
      credit[VC_RESP] = drain;
      router_hub_credit <= credit;

      if (hub_router_flit.valid) begin
        if (resp_buffer_count >= RESP_DEPTH) begin
          fail("hub sent a response flit without a credit");
        end
        resp_buffer_count++;
        if (hub_router_flit.vc != VC_RESP) begin
          fail("response flit on the wrong VC");
        end
        if (hub_router_flit.head) begin
          if (resp_rx_words.size() != 0) begin
            fail("response head inside a response packet");
          end
          resp_rx_words.delete();
          tx = int'(hub_router_flit.data[25:22]);
          ty = int'(hub_router_flit.data[21:18]);
          resp_rx_node = -1;
          for (int unsigned node = 0; node < NODES; node++) begin
            if ((tile_x(node) == tx) && (tile_y(node) == ty)) begin
              resp_rx_node = node;
            end
          end
          if (resp_rx_node < 0) begin
            fail($sformatf("response from a tile outside the cluster, header %08h",
                           hub_router_flit.data));
          end
        end else if (resp_rx_words.size() == 0) begin
          fail("response body flit outside a packet");
        end
        resp_rx_words.push_back(hub_router_flit.data);
        if (hub_router_flit.tail) begin
          checks++;
          if ((resp_rx_node < 0) || (resp_expect[resp_rx_node].size() == 0)
              || !same_words(resp_expect[resp_rx_node][0].words, resp_rx_words)) begin
            fail($sformatf("response mismatch or interleaved, header %08h, %0d flits",
                           resp_rx_words[0], resp_rx_words.size()));
          end else begin
            void'(resp_expect[resp_rx_node].pop_front());
            responses_checked++;
          end
          resp_rx_words.delete();
        end
      end
    end
  end

  // Ports stay quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      checks++;
      if ((hub_router_credit != '0) || hub_router_flit.valid || (hub_node_ready != '0)) begin
        fail("hub drives a transfer while in reset");
      end
      for (int unsigned node = 0; node < NODES; node++) begin
        if (hub_node_flit[node].valid) begin
          fail($sformatf("hub offers node %0d a flit while in reset", node));
        end
      end
    end
  end

  // Test phases
  function automatic bit all_idle();
    bit idle;
    idle = (queued_requests() == 0) && (resp_buffer_count == 0);
    for (int unsigned vc = 0; vc < REQUEST_VCS; vc++) begin
      idle &= (current[vc] == null) && (credits[vc] == int'(vc_depth(vc)));
    end
    for (int unsigned node = 0; node < NODES; node++) begin
      idle &= (resp_pending[node].size() == 0) && (resp_expect[node].size() == 0)
           && (resp_current[node] == null) && !rx_active[node];
      for (int unsigned vc = 0; vc < REQUEST_VCS; vc++) begin
        idle &= (expect_q[node][vc].size() == 0);
      end
    end
    return idle;
  endfunction

  task automatic wait_drain(input string phase);
    int unsigned waited;

    resp_percent = 0;
    waited = 0;
    while (!all_idle() && (waited < DRAIN_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (!all_idle()) begin
      for (int unsigned node = 0; node < NODES; node++) begin
        for (int unsigned vc = 0; vc < REQUEST_VCS; vc++) begin
          if (expect_q[node][vc].size() != 0) begin
            $display("  node %0d VC %0d still expects %0d packets", node, vc,
                     expect_q[node][vc].size());
          end
        end
        if (resp_expect[node].size() != 0) begin
          $display("  node %0d has %0d responses outstanding", node, resp_expect[node].size());
        end
      end
      for (int unsigned vc = 0; vc < REQUEST_VCS; vc++) begin
        $display("  VC %0d credits %0d of %0d", vc, credits[vc], vc_depth(vc));
      end
      fail($sformatf("%s did not drain", phase));
    end else begin
      $display("[%0d] %s drained", cycle, phase);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && (generate_left != 0) && (queued_requests() < 12)) begin
      submit(random_request());
      generate_left--;
      generated++;
      if (generated % 500 == 0) begin
        $display("[%0d] %0d random packets queued", cycle, generated);
      end
    end
  end

  task automatic run_random(input int unsigned packets);
    generate_left = packets;
    while (generate_left != 0) begin
      @(negedge clk);
    end
  endtask

  task automatic random_settings();
    idle_percent = $urandom_range(0, 40);
    ready_percent = $urandom_range(30, 100);
    hold_max = $urandom_range(0, 30);
    resp_percent = $urandom_range(1, 10);
    drain_percent = $urandom_range(30, 100);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic phase_reset_mid_traffic();
    int unsigned wait_cycles;
    hub_packet first;

    $display("[%0d] reset in mid-traffic", cycle);
    random_settings();
    generate_left = 400;
    wait_cycles = $urandom_range(50, 400);
    repeat (wait_cycles) @(posedge clk);
    generate_left = 0;
    apply_reset(3);

    // Send a flit and a response head in the first cycle after reset
    idle_percent = 0;
    first = make_ucast(UNICAST, UC_READ, tile_x(0), tile_y(0), 0);
    submit(first);
    resp_pending[0].push_back(make_response(0));
    resp_expect[0].push_back(resp_pending[0][0]);
    @(posedge clk);
    #1;
    checks++;
    if (!(router_hub_flit.valid && node_hub_flit[0].valid)) begin
      fail("no access in the first cycle after reset");
    end
    random_settings();
    run_random(400);
    wait_drain("traffic after reset");
  endtask

  task automatic phase_head_of_line();
    hub_packet blocked;
    hub_packet control;
    hub_packet escape;
    int unsigned waited;

    $display("[%0d] head-of-line: data slot of node 0 held busy", cycle);
    idle_percent = 0;
    ready_percent = 100;
    hold_max = 0;
    resp_percent = 0;
    block_data[0] = 1'b1;
    blocked = make_mcast(SCAN, ROUTER_X * SPAN, ROUTER_Y * SPAN, ROUTER_X * SPAN + SPAN - 1,
                         ROUTER_Y * SPAN + SPAN - 1, 15, 7);
    submit(blocked);
    repeat (40) @(posedge clk);

    checks++;
    if (expect_q[0][VC_MCAST].size() != 1) begin
      fail("scan packet reached node 0 while its data slots were busy");
    end
    if (NODES > 1) begin
      for (int unsigned node = 1; node < NODES; node++) begin
        checks++;
        if (expect_q[node][VC_MCAST].size() != 0) begin
          fail($sformatf("node %0d waited for the blocked branch of node 0", node));
        end
      end
    end else begin
      $display("  branch independence not checked: one node in this build");
    end

    control = make_ucast(UNICAST, UC_READ, tile_x(0), tile_y(0), 0);
    escape = make_ucast(ESCAPE, UC_WRITE, tile_x(0), tile_y(0), 3);
    submit(control);
    submit(escape);
    waited = 0;
    while (((expect_q[0][VC_UNICAST].size() != 0) || (expect_q[0][VC_ESCAPE].size() != 0))
           && (waited < 60)) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if ((expect_q[0][VC_UNICAST].size() != 0) || (expect_q[0][VC_ESCAPE].size() != 0)) begin
      fail("unicast packets were blocked behind a waiting multicast packet");
    end else begin
      $display("  unicast packets passed the waiting scan packet in %0d cycles", waited);
    end

    block_data[0] = 1'b0;
    wait_drain("head-of-line test");
  endtask

  task automatic phase_throughput();
    int unsigned span_cycles;
    int unsigned low_x;
    int unsigned low_y;

    $display("[%0d] back-to-back 8-flit multicast packets", cycle);
    idle_percent = 0;
    ready_percent = 100;
    hold_max = 0;
    resp_percent = 0;
    measure_flits = 0;
    measure_enable = 1'b1;
    low_x = ROUTER_X * SPAN;
    low_y = ROUTER_Y * SPAN;
    for (int unsigned packet = 0; packet < THROUGHPUT_PACKETS; packet++) begin
      submit(make_mcast(SCAN, low_x, low_y, low_x + SPAN - 1, low_y + SPAN - 1, 15,
                        MAX_PAYLOAD_FLITS));
    end
    wait_drain("throughput test");
    measure_enable = 1'b0;

    span_cycles = int'(measure_last - measure_first) + 1;
    $display("  throughput: %0d flits in %0d cycles (%0d.%02d flits per cycle)", measure_flits,
             span_cycles, measure_flits / span_cycles, (measure_flits * 100 / span_cycles) % 100);
    checks++;
    if ((measure_flits != THROUGHPUT_PACKETS * MAX_PKT_FLITS) || (span_cycles != measure_flits)) begin
      fail("multicast input did not sustain one flit per cycle");
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned packets;

    checks = 0;
    errors = 0;
    cycle = 0;
    next_id = 1;
    generate_left = 0;
    generated = 0;
    measure_enable = 1'b0;
    responses_checked = 0;
    for (int unsigned node = 0; node < NODES; node++) begin
      block_data[node] = 1'b0;
      delivered[node] = 0;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("packets=%d", packets)) begin
      packets = 2000;
    end

    for (int unsigned node = 0; node < NODES; node++) begin
      tile_hub_type[node] = 4'($urandom_range(0, 3));
      $display("node %0d: tile (%0d, %0d) type %0d", node, tile_x(node), tile_y(node),
               tile_hub_type[node]);
    end

    // Assert reset with an edge so that flops on gated clocks see it
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    random_settings();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    $display("[%0d] random traffic, %0d packets", cycle, packets);
    random_settings();
    run_random(packets);
    wait_drain("random traffic");

    phase_reset_mid_traffic();
    phase_head_of_line();
    phase_throughput();

    for (int unsigned node = 0; node < NODES; node++) begin
      $display("node %0d: %0d packets delivered", node, delivered[node]);
    end
    $display("%0d responses merged", responses_checked);
    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "hub test failed");
    end
  end

endmodule
