// Mesh testbench with node stand-ins

module tb_mesh;
  import fz_pkg::*;
  import tb_mesh_pkg::*;

  localparam int unsigned REQUEST_VCS = 3;
  localparam longint unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned DRAIN_LIMIT = 50000;
  localparam int unsigned GRID = TILE_GRID_DIM;
  localparam int unsigned MCAST = int'(VC_MCAST);
  localparam int unsigned SCAN = int'(CLASS_SCAN);
  localparam int unsigned UC_WRITE = int'(CLASS_UC_WRITE);
  localparam int unsigned UC_READ = int'(CLASS_UC_READ);

  logic                          clk;
  logic                          rst_n;
  fz_flit_t                      ctrl_mesh_flit;
  fz_credit_t                    mesh_ctrl_credit;
  fz_flit_t                      mesh_ctrl_flit;
  fz_credit_t                    ctrl_mesh_credit;
  fz_tile_ctl_t [NUM_TILES-1:0]  tile_ctl;
  fz_tile_sts_t [NUM_TILES-1:0]  tile_sts;

  fz_mesh u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_mesh_flit  (ctrl_mesh_flit),
    .mesh_ctrl_credit(mesh_ctrl_credit),
    .mesh_ctrl_flit  (mesh_ctrl_flit),
    .ctrl_mesh_credit(ctrl_mesh_credit),
    .tile_ctl        (tile_ctl),
    .tile_sts        (tile_sts)
  );

  longint unsigned cycle;
  int unsigned     next_id;
  int unsigned     idle_percent;
  int unsigned     sent_packets;
  int unsigned     responses;
  int unsigned     mcast_packets;
  int unsigned     ucast_packets;
  logic [3:0]      tile_type[NUM_TILES];

  mesh_packet      send_q[REQUEST_VCS][$];
  mesh_packet      current[REQUEST_VCS];
  int unsigned     current_index[REQUEST_VCS];
  int              credits[REQUEST_VCS];
  fz_credit_t      credit_q;
  logic [31:0]     resp_words[$];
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

  // Static tile types
  always_comb begin
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      tile_sts[tile] = '0;
      tile_sts[tile].tile_type = tile_type[tile];
    end
  end

  // Reference delivery model
  task automatic submit_mcast(input int unsigned pkt_class, input int unsigned tx0,
                              input int unsigned ty0, input int unsigned tx1,
                              input int unsigned ty1, input int unsigned kind,
                              input int unsigned length);
    mesh_packet packet;

    packet = new();
    packet.id = next_id++;
    packet.words.push_back({3'(pkt_class), 3'(length), 4'(tx0), 4'(ty0), 4'(tx1), 4'(ty1),
                            4'(kind), 6'(packet.id)});
    for (int unsigned word = 0; word < length; word++) begin
      packet.words.push_back((word == 0) ? packet.id : $urandom());
    end
    send_q[VC_MCAST].push_back(packet);
    mcast_packets++;
    for (int unsigned ty = ty0; ty <= ty1; ty++) begin
      for (int unsigned tx = tx0; tx <= tx1; tx++) begin
        if ((kind == 15) || (kind == int'(tile_type[ty * GRID + tx]))) begin
          expect_mcast[ty * GRID + tx].push_back(packet);
        end
      end
    end
  endtask

  task automatic submit_ucast(input int unsigned pkt_class, input int unsigned tx,
                              input int unsigned ty, input bit ack, input int unsigned count,
                              input int unsigned addr, input int unsigned length);
    mesh_packet packet;
    mesh_packet response;
    int unsigned tile;
    logic [5:0] tag;

    tile = ty * GRID + tx;
    packet = new();
    packet.id = next_id++;
    tag = 6'($urandom());
    packet.words.push_back({3'(pkt_class), 3'(length), 4'(tx), 4'(ty), ack, 3'(count - 1),
                            8'(addr), tag});
    for (int unsigned word = 0; word < length; word++) begin
      packet.words.push_back((word == 0) ? packet.id : $urandom());
    end
    send_q[VC_UNICAST].push_back(packet);
    ucast_packets++;
    expect_ucast[tile].push_back(packet);

    if (pkt_class == UC_READ) begin
      response = new();
      response.words.push_back({3'(CLASS_RESPONSE), 3'(count), 4'(tx), 4'(ty),
                                4'(RESP_READ_DATA), 8'(addr), tag});
      for (int unsigned word = 0; word < count; word++) begin
        response.words.push_back(standin_read_word(tile, 8'(addr + word)));
      end
      expect_resp[tile].push_back(response);
    end else if ((pkt_class == UC_WRITE) && ack) begin
      response = new();
      response.words.push_back({3'(CLASS_RESPONSE), 3'd0, 4'(tx), 4'(ty), 4'(RESP_WRITE_ACK),
                                8'(addr), tag});
      expect_resp[tile].push_back(response);
    end
  endtask

  task automatic submit_random();
    int unsigned tx0;
    int unsigned ty0;
    int unsigned tx1;
    int unsigned ty1;
    int unsigned pkt_class;
    int unsigned length;
    int unsigned kind;

    if ($urandom_range(0, 99) < 45) begin
      pkt_class = $urandom_range(0, 2);
      length = (pkt_class == 1) ? $urandom_range(1, 7)
             : (pkt_class == 2) ? $urandom_range(2, 7) : $urandom_range(0, 2);
      tx0 = $urandom_range(0, GRID - 1);
      ty0 = $urandom_range(0, GRID - 1);
      if ($urandom_range(0, 1) == 0) begin
        tx1 = $urandom_range(tx0, (tx0 + 3 < GRID) ? tx0 + 3 : GRID - 1);
        ty1 = $urandom_range(ty0, (ty0 + 3 < GRID) ? ty0 + 3 : GRID - 1);
      end else begin
        tx1 = $urandom_range(tx0, GRID - 1);
        ty1 = $urandom_range(ty0, GRID - 1);
      end
      kind = ($urandom_range(0, 99) < 40) ? 15 : $urandom_range(0, 3);
      submit_mcast(pkt_class, tx0, ty0, tx1, ty1, kind, length);
    end else begin
      pkt_class = 3 + $urandom_range(0, 2);
      tx0 = $urandom_range(0, GRID - 1);
      ty0 = $urandom_range(0, GRID - 1);
      case (pkt_class)
        3: submit_ucast(pkt_class, tx0, ty0, 1'($urandom_range(0, 1)), 1, $urandom_range(0, 255),
                        $urandom_range(1, 7));
        4: submit_ucast(pkt_class, tx0, ty0, 1'b0, $urandom_range(1, 7), $urandom_range(0, 255),
                        0);
        default: submit_ucast(pkt_class, tx0, ty0, 1'b0, 1, 0, $urandom_range(6, 7));
      endcase
    end
    sent_packets++;
  endtask

  // Controller model: inject with credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_mesh_flit <= '0;
      credit_q <= '0;
      for (int unsigned vc = 0; vc < REQUEST_VCS; vc++) begin
        credits[vc] = vc_depth(vc);
        current[vc] = null;
        current_index[vc] = 0;
      end
    end else begin
      int unsigned candidates[$];
      int unsigned vc;
      int unsigned need;
      fz_flit_t flit;

      credit_q <= mesh_ctrl_credit;
      candidates.delete();
      for (int unsigned channel = 0; channel < REQUEST_VCS; channel++) begin
        if (credit_q[channel]) begin
          credits[channel]++;
        end
        if (credits[channel] > int'(vc_depth(channel))) begin
          report_error($sformatf("router (0,0) returned too many credits on VC %0d", channel));
        end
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
      if (mesh_ctrl_credit[VC_RESP]) begin
        report_error("router (0,0) returned a response credit");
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
      ctrl_mesh_flit <= flit;
    end
  end

  // Injection rate probe
  always @(posedge clk) begin
    if (rst_n && measure_enable && ctrl_mesh_flit.valid) begin
      if (measure_flits == 0) begin
        measure_first = cycle;
      end
      measure_last = cycle;
      measure_flits++;
    end
  end

  // Response sink: every flit is taken and credited at once
  always_comb begin
    ctrl_mesh_credit = '0;
    ctrl_mesh_credit[VC_RESP] = mesh_ctrl_flit.valid && (mesh_ctrl_flit.vc == VC_RESP);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_words.delete();
    end else if (mesh_ctrl_flit.valid) begin
      int unsigned tile;
      bit found;

      if (mesh_ctrl_flit.vc != VC_RESP) begin
        report_error("controller got a flit on a request VC");
      end
      if (mesh_ctrl_flit.head != (resp_words.size() == 0)) begin
        report_error("response framing error at the controller");
      end
      resp_words.push_back(mesh_ctrl_flit.data);
      if (mesh_ctrl_flit.tail) begin
        tile = int'(resp_words[0][21:18]) * GRID + int'(resp_words[0][25:22]);
        found = 1'b0;
        checks++;
        if (tile < NUM_TILES) begin
          for (int index = 0; index < expect_resp[tile].size(); index++) begin
            if (same_words(expect_resp[tile][index].words, resp_words)) begin
              expect_resp[tile].delete(index);
              found = 1'b1;
              break;
            end
          end
        end
        if (!found) begin
          report_error($sformatf("unexpected response at the controller, header %08h, %0d flits",
                                 resp_words[0], resp_words.size()));
        end
        responses++;
        resp_words.delete();
      end
    end
  end

  // Test sequence
  function automatic bit all_done();
    bit done;
    done = 1'b1;
    for (int unsigned vc = 0; vc < REQUEST_VCS; vc++) begin
      done &= (send_q[vc].size() == 0) && (current[vc] == null)
           && (credits[vc] == int'(vc_depth(vc)));
    end
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      done &= (expect_mcast[tile].size() == 0) && (expect_ucast[tile].size() == 0)
           && (expect_resp[tile].size() == 0);
    end
    return done;
  endfunction

  task automatic wait_drain();
    int unsigned waited;

    waited = 0;
    while (!all_done() && (waited < DRAIN_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (!all_done()) begin
      for (int tile = 0; tile < NUM_TILES; tile++) begin
        if ((expect_mcast[tile].size() + expect_ucast[tile].size()
             + expect_resp[tile].size()) != 0) begin
          $display("  tile %0d waits for %0d multicast, %0d unicast, %0d responses", tile,
                   expect_mcast[tile].size(), expect_ucast[tile].size(),
                   expect_resp[tile].size());
        end
      end
      report_error("mesh did not drain");
    end
  endtask

  initial begin
    int unsigned packets;

    cycle = 0;
    measure_enable = 1'b0;
    next_id = 1;
    sent_packets = 0;
    responses = 0;
    mcast_packets = 0;
    ucast_packets = 0;
    checks = 0;
    errors = 0;
    if (!$value$plusargs("packets=%d", packets)) begin
      packets = 600;
    end
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      tile_type[tile] = 4'($urandom_range(0, 3));
    end
    $display("mesh %0dx%0d, %0d tiles, %0d packets", MESH_DIM, MESH_DIM, NUM_TILES, packets);

    // Assert reset with an edge so that flops on gated clocks see it
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    idle_percent = $urandom_range(0, 30);
    ready_percent = $urandom_range(40, 100);
    $display("[%0d] random traffic, idle %0d%%, node ready %0d%%", cycle, idle_percent,
             ready_percent);
    while (sent_packets < packets) begin
      @(negedge clk);
      if ((send_q[VC_UNICAST].size() < 8) && (send_q[VC_MCAST].size() < 8)) begin
        submit_random();
        if (sent_packets % 200 == 0) begin
          $display("[%0d] %0d packets queued", cycle, sent_packets);
        end
      end
    end
    wait_drain();
    $display("[%0d] drained", cycle);

    // Broadcast to every tile at full rate
    idle_percent = 0;
    ready_percent = 100;
    $display("[%0d] broadcast of 16 scan packets to every tile", cycle);
    measure_flits = 0;
    measure_enable = 1'b1;
    for (int packet = 0; packet < 16; packet++) begin
      submit_mcast(SCAN, 0, 0, GRID - 1, GRID - 1, 15, MAX_PAYLOAD_FLITS);
    end
    wait_drain();
    measure_enable = 1'b0;
    $display("  broadcast injection: %0d flits in %0d cycles", measure_flits,
             measure_last - measure_first + 1);

    $display("%0d multicast and %0d unicast packets sent, %0d deliveries, %0d responses",
             mcast_packets, ucast_packets, delivered, responses);
    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "mesh test failed");
    end
  end

endmodule
