// Test node testbench

module tb_node;
  import fz_pkg::*;
  import fz_tile_pkg::*;

  localparam logic [COORD_W-1:0] TILE_X = 4'd1;
  localparam logic [COORD_W-1:0] TILE_Y = 4'd2;
  localparam logic [3:0] TILE_TYPE = 4'd5;
  localparam logic [COORD_W-1:0] PEER_X = 4'd2;
  localparam logic [COORD_W-1:0] PEER_Y = 4'd2;
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam longint unsigned RESPONSE_WAIT_CYCLES = 400_000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned PAYLOAD_WORDS = MAX_PAYLOAD_FLITS;
  localparam int unsigned LOAD_DIVISORS[4] = '{2, 3, 7, 16};

  // Cycles from the capture request to the synchronized acknowledge, on top of
  // the clock controller's own delay: its sample, the pulse, its acknowledge and
  // the two synchronizer flops.
  localparam int unsigned ACK_EXTRA_CYCLES = 5;

  // A request cannot rise in a cycle whose acknowledge, three cycles earlier at the
  // port, was still high: two synchronizer flops and the request flop.
  localparam int unsigned ACK_BLOCK_CYCLES = 3;

  // The synchronized acknowledge of a cycle is the port's acknowledge this many cycles before
  localparam int unsigned ACK_SYNC_CYCLES = 2;

  // CAPTURE_PERIOD from reset, 2 to the power of 1 cycles
  localparam int unsigned CAPTURE_PERIOD_RESET = 1;

  // Longest gap from the pause slot to the first strobe after a resume that follows
  // the pause marker directly: the resume and the next data packet pass the control
  // and data slots one after the other.
  localparam int unsigned RESUME_GAP_MAX = 40;

  // Capture handshake of one node, carried from window to window and across streams
  typedef struct {
    bit          open;
    int unsigned rise;
    int unsigned fall;
    bit          acked;
    int unsigned releases;
  } handshake_t;

  class tb_packet;
    logic [31:0] words[$];
    int unsigned gap_after;
  endclass

  typedef struct {
    int unsigned      stream;
    int unsigned      divisor;
    int unsigned      shift_count;
    int unsigned      window;
    fz_format_e       format;
    bit               compare_en;
    int unsigned      records;
    int unsigned      extra_bits;
    int unsigned      mask_percent;
    int unsigned      fail_limit;
    int unsigned      offset;
    int unsigned      period_log2;
    int unsigned      timeout;
    fz_capture_mode_e mode;
    int unsigned      delay;
    int unsigned      packet_gap_max;
    bit               random_sizes;
    int unsigned      packet_words;
    int unsigned      stall_percent;
    bit               check_timing;
    bit               read_during;
    bit               body_gap;
    bit               abort;
    int unsigned      pause_after;
    int unsigned      pause_hold;
    bit               keep_period;
    bit               expect_no_lost;
    bit               expect_hold;
  } stream_cfg_t;

  // Strobe seen at the tile port
  typedef struct {
    int unsigned              cycle;
    logic [SCAN_CHANNELS-1:0] scan_in;
    logic [SCAN_CHANNELS-1:0] scan_out;
  } strobe_t;

  // DUT and tile
  logic         clk;
  logic         rst_n;
  logic         tile_rst_n;
  fz_flit_t     hub_node_flit;
  logic         node_hub_ready;
  fz_flit_t     node_hub_flit;
  logic         hub_node_ready;
  fz_tile_ctl_t node_tile_ctl;
  fz_tile_sts_t tile_node_sts;

  fz_node u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .tile_x        (TILE_X),
    .tile_y        (TILE_Y),
    .boot_program  (BUILD_BOOT_TABLE.programs[tile_node_sts.tile_type]),
    .hub_node_flit (hub_node_flit),
    .node_hub_ready(node_hub_ready),
    .node_hub_flit (node_hub_flit),
    .hub_node_ready(hub_node_ready),
    .node_tile_ctl (node_tile_ctl),
    .tile_node_sts (tile_node_sts)
  );

  fz_tile_model #(
    .TILE_TYPE(TILE_TYPE)
  ) u_tile (
    .clk  (clk),
    .rst_n(tile_rst_n),
    .ctl  (node_tile_ctl),
    .sts  (tile_node_sts)
  );

  // Second node on the same clock and reset, for capture stagger between tiles
  fz_flit_t     peer_hub_flit;
  logic         peer_hub_ready;
  fz_flit_t     peer_resp_flit;
  fz_tile_ctl_t peer_tile_ctl;
  fz_tile_sts_t peer_tile_sts;

  fz_node u_peer (
    .clk           (clk),
    .rst_n         (rst_n),
    .tile_x        (PEER_X),
    .tile_y        (PEER_Y),
    .boot_program  (BUILD_BOOT_TABLE.programs[peer_tile_sts.tile_type]),
    .hub_node_flit (peer_hub_flit),
    .node_hub_ready(peer_hub_ready),
    .node_hub_flit (peer_resp_flit),
    .hub_node_ready(rst_n),
    .node_tile_ctl (peer_tile_ctl),
    .tile_node_sts (peer_tile_sts)
  );

  fz_tile_model #(
    .TILE_TYPE(TILE_TYPE)
  ) u_peer_tile (
    .clk  (clk),
    .rst_n(tile_rst_n),
    .ctl  (peer_tile_ctl),
    .sts  (peer_tile_sts)
  );

  longint unsigned cycle;
  int unsigned     global_cycle;
  int unsigned     checks;
  int unsigned     errors;

  // Driver, receiver and monitor state
  tb_packet        send_queue[$];
  tb_packet        drive_packet;
  int unsigned     drive_index;
  int unsigned     drive_gap;
  int unsigned     body_gap_percent;
  tb_packet        response_queue[$];
  tb_packet        receive_packet;
  int unsigned     stall_percent;
  bit              trace_on;
  strobe_t         trace_strobes[$];
  bit              trace_enable[$];
  bit              trace_req[$];
  bit              trace_ack[$];
  longint unsigned trace_start;
  int unsigned     trace_global[$];
  strobe_t         peer_strobes[$];
  bit              peer_enable[$];
  bit              peer_req[$];
  bit              peer_ack[$];
  tb_packet        peer_send_queue[$];
  tb_packet        peer_drive_packet;
  int unsigned     peer_drive_index;
  tb_packet        peer_response_queue[$];
  tb_packet        peer_receive_packet;
  int unsigned     repair_shifts;
  int unsigned     offered_in_reset;
  int unsigned     hold_cycles;
  int unsigned     hold_release;
  int unsigned     unused_index;
  int unsigned     unused_records;
  int unsigned     open_handshake_skips;
  handshake_t      main_handshake;
  handshake_t      peer_handshake;
  bit              ack_history[$];
  bit              peer_ack_history[$];

  // MBIST hooks seen at the engine's ports, and a scripted engine forced onto them
  int unsigned     mbist_starts;
  int unsigned     mbist_pauses;
  int unsigned     mbist_resumes;
  int unsigned     mbist_aborts;
  int unsigned     mbist_dones;
  logic [31:0]     mbist_done_counts[3];
  int unsigned     sram_accesses;
  int unsigned     tile_activity;
  logic            script_done;
  logic            script_paused;
  logic [31:0]     script_tested;
  logic [31:0]     script_failed;
  logic [31:0]     script_unrepairable;

  // Register model
  logic [31:0]     model_regs[256];
  logic [31:0]     model_counters[6];
  logic [4:0]      model_status;

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Cycles since the release of reset, counted apart from the design
  always @(posedge clk) begin
    global_cycle <= rst_n ? global_cycle + 1 : 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL (watchdog at cycle %0d)", cycle);
      $fatal(1, "watchdog expired");
    end
  end

  // Record a check
  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
      if (errors >= MAX_ERRORS) begin
        $display("RESULT: FAIL (%0d errors)", errors);
        $fatal(1, "too many errors");
      end
    end
  endtask

  // Headers
  function automatic logic [31:0] make_header(input fz_class_e packet_class, input int unsigned length,
                                              input logic [19:0] addressing,
                                              input logic [STREAM_W-1:0] stream);
    fz_header_t header;
    header.pkt_class = packet_class;
    header.length = 3'(length);
    header.addressing = addressing;
    header.stream = stream;
    return header;
  endfunction

  function automatic logic [19:0] unicast(input logic [11:0] field);
    return {TILE_X, TILE_Y, field};
  endfunction

  function automatic logic [19:0] multicast_all();
    fz_mcast_addr_t address;
    address.tx0 = '0;
    address.ty0 = '0;
    address.tx1 = 4'hf;
    address.ty1 = 4'hf;
    address.tile_type = TILE_TYPE_ANY;
    return address;
  endfunction

  function automatic logic [11:0] reg_field(input bit ack, input int unsigned count, input logic [7:0] addr);
    fz_reg_field_t field;
    field.ack = ack;
    field.count = 3'(count - 1);
    field.addr = addr;
    return field;
  endfunction

  // Queue a packet for the hub side
  task automatic send(input logic [31:0] words[$], input int unsigned gap_after = 0);
    tb_packet packet = new();
    packet.words = words;
    packet.gap_after = gap_after;
    send_queue.push_back(packet);
  endtask

  // Drive hub flits at the falling edge; a flit moves at the next rising edge when ready
  initial begin
    hub_node_flit = '0;
    drive_packet = null;
    forever begin
      @(negedge clk);
      hub_node_flit = '0;
      if (!rst_n) begin
        drive_packet = null;
        drive_gap = 0;
        send_queue.delete();
        if ($urandom_range(1) == 1) begin
          hub_node_flit.valid = 1'b1;
          hub_node_flit.head = 1'b1;
          hub_node_flit.tail = 1'b1;
          hub_node_flit.data = make_header(CLASS_UC_READ, 0, unicast(reg_field(0, 1, NODE_REG_ID)), 6'd1);
          #1;
          offered_in_reset++;
          check(!node_hub_ready, "node ready while in reset");
        end
        continue;
      end
      if (drive_gap != 0) begin
        drive_gap--;
        continue;
      end
      if ((drive_packet == null) && (send_queue.size() != 0)) begin
        drive_packet = send_queue.pop_front();
        drive_index = 0;
      end
      if (drive_packet == null) begin
        continue;
      end
      if ((drive_index != 0) && ($urandom_range(99) < body_gap_percent)) begin
        continue;
      end
      hub_node_flit.valid = 1'b1;
      hub_node_flit.vc = VC_MCAST;
      hub_node_flit.head = (drive_index == 0);
      hub_node_flit.tail = (drive_index == drive_packet.words.size() - 1);
      hub_node_flit.data = drive_packet.words[drive_index];
      #1;
      if (node_hub_ready) begin
        drive_index++;
        if (drive_index == drive_packet.words.size()) begin
          drive_gap = drive_packet.gap_after;
          drive_packet = null;
        end
      end
    end
  end

  // Receive responses; ready may fall only before a head
  initial begin
    hub_node_ready = 1'b0;
    receive_packet = null;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        hub_node_ready = 1'b0;
        receive_packet = null;
        continue;
      end
      hub_node_ready = (receive_packet != null) ||
                       ((hold_cycles >= hold_release) && ($urandom_range(99) >= stall_percent));
      #1;
      if (receive_packet != null) begin
        check(node_hub_flit.valid, "gap inside a response packet");
      end
      if (node_hub_flit.valid && hub_node_ready) begin
        check(node_hub_flit.vc == VC_RESP, "response not on the response VC");
        check(node_hub_flit.head == (receive_packet == null), "response head flag out of place");
        if (receive_packet == null) begin
          receive_packet = new();
        end
        receive_packet.words.push_back(node_hub_flit.data);
        if (node_hub_flit.tail) begin
          check(receive_packet.words.size() == int'(receive_packet.words[0][28:26]) + 1,
                "response length field disagrees with its tail");
          response_queue.push_back(receive_packet);
          receive_packet = null;
        end
      end
    end
  end

  // Drive the second node without gaps
  initial begin
    peer_hub_flit = '0;
    peer_drive_packet = null;
    forever begin
      @(negedge clk);
      peer_hub_flit = '0;
      if (!rst_n) begin
        peer_drive_packet = null;
        peer_send_queue.delete();
        continue;
      end
      if ((peer_drive_packet == null) && (peer_send_queue.size() != 0)) begin
        peer_drive_packet = peer_send_queue.pop_front();
        peer_drive_index = 0;
      end
      if (peer_drive_packet == null) begin
        continue;
      end
      peer_hub_flit.valid = 1'b1;
      peer_hub_flit.vc = VC_MCAST;
      peer_hub_flit.head = (peer_drive_index == 0);
      peer_hub_flit.tail = (peer_drive_index == peer_drive_packet.words.size() - 1);
      peer_hub_flit.data = peer_drive_packet.words[peer_drive_index];
      #1;
      if (peer_hub_ready) begin
        peer_drive_index++;
        if (peer_drive_index == peer_drive_packet.words.size()) begin
          peer_drive_packet = null;
        end
      end
    end
  end

  // Collect the second node's responses, always ready out of reset
  initial begin
    peer_receive_packet = null;
    forever begin
      @(negedge clk);
      #1;
      if (!rst_n) begin
        peer_receive_packet = null;
        continue;
      end
      if (peer_resp_flit.valid) begin
        if (peer_receive_packet == null) begin
          peer_receive_packet = new();
        end
        peer_receive_packet.words.push_back(peer_resp_flit.data);
        if (peer_resp_flit.tail) begin
          peer_response_queue.push_back(peer_receive_packet);
          peer_receive_packet = null;
        end
      end
    end
  end

  // Trace the tile port
  initial begin
    forever begin
      @(negedge clk);
      #1;
      if (!rst_n) begin
        ack_history.delete();
        peer_ack_history.delete();
      end else begin
        while (ack_history.size() < global_cycle) begin
          ack_history.push_back(1'b0);
          peer_ack_history.push_back(1'b0);
        end
        if (ack_history.size() == global_cycle) begin
          ack_history.push_back(tile_node_sts.capture_ack);
          peer_ack_history.push_back(peer_tile_sts.capture_ack);
        end
      end
      if (u_dut.u_shifter.slot_hold) begin
        hold_cycles++;
      end
      if (node_tile_ctl.repair_shift) begin
        repair_shifts++;
      end
      if (trace_on) begin
        trace_global.push_back(global_cycle);
        peer_enable.push_back(peer_tile_ctl.scan_enable);
        peer_req.push_back(peer_tile_ctl.capture_req);
        peer_ack.push_back(peer_tile_sts.capture_ack);
        if (peer_tile_ctl.shift_strobe) begin
          peer_strobes.push_back('{cycle: int'(cycle - trace_start), scan_in: peer_tile_ctl.scan_in,
                                   scan_out: peer_tile_sts.scan_out});
        end
        trace_enable.push_back(node_tile_ctl.scan_enable);
        trace_req.push_back(node_tile_ctl.capture_req);
        trace_ack.push_back(tile_node_sts.capture_ack);
        if (node_tile_ctl.shift_strobe) begin
          trace_strobes.push_back('{cycle: int'(cycle - trace_start), scan_in: node_tile_ctl.scan_in,
                                    scan_out: tile_node_sts.scan_out});
        end
      end
    end
  end

  // Count MBIST hook pulses, each one cycle long, and tile port activity
  initial begin
    logic [3:0] pulses_before;
    pulses_before = '0;
    mbist_starts = 0;
    mbist_pauses = 0;
    mbist_resumes = 0;
    mbist_aborts = 0;
    mbist_dones = 0;
    sram_accesses = 0;
    tile_activity = 0;
    forever begin
      logic [3:0] pulses;
      @(negedge clk);
      #1;
      if (!rst_n) begin
        pulses_before = '0;
        continue;
      end
      pulses = {u_dut.shifter_mbist_abort, u_dut.shifter_mbist_resume, u_dut.shifter_mbist_pause,
                u_dut.shifter_mbist_start};
      check((pulses & pulses_before) == '0, $sformatf("MBIST hook %b held longer than a cycle", pulses));
      check($countones(pulses) <= 1, $sformatf("MBIST hooks %b pulsed together", pulses));
      pulses_before = pulses;
      mbist_starts += pulses[0];
      mbist_pauses += pulses[1];
      mbist_resumes += pulses[2];
      mbist_aborts += pulses[3];
      if (u_dut.mbist_shifter_done) begin
        mbist_dones++;
        mbist_done_counts = '{u_dut.mbist_tested_count, u_dut.mbist_failed_count,
                              u_dut.mbist_unrepairable_count};
      end
      if (node_tile_ctl.mem_read || node_tile_ctl.mem_write || (node_tile_ctl.mem_select != '0)) begin
        sram_accesses++;
      end
      if (node_tile_ctl.scan_enable || node_tile_ctl.shift_strobe || node_tile_ctl.capture_req) begin
        tile_activity++;
      end
    end
  end

  // Wait for a response of one subtype, keeping the others in order
  task automatic wait_response(input fz_resp_e subtype, output tb_packet packet);
    longint unsigned start = cycle;
    packet = null;
    while (packet == null) begin
      foreach (response_queue[index]) begin
        fz_header_t header = fz_header_t'(response_queue[index].words[0]);
        fz_ucast_addr_t address = fz_ucast_addr_t'(header.addressing);
        fz_resp_field_t field = fz_resp_field_t'(address.field);
        if (field.subtype == subtype) begin
          packet = response_queue[index];
          response_queue.delete(index);
          break;
        end
      end
      if (packet == null) begin
        if (cycle - start > RESPONSE_WAIT_CYCLES) begin
          $display("RESULT: FAIL (no response of subtype %0d)", subtype);
          $fatal(1, "response wait expired");
        end
        @(posedge clk);
      end
    end
  endtask

  // Check the common response header
  task automatic check_response_header(input tb_packet packet, input fz_resp_e subtype,
                                       input int unsigned length, input logic [7:0] aux,
                                       input logic [STREAM_W-1:0] stream);
    fz_header_t header = fz_header_t'(packet.words[0]);
    fz_ucast_addr_t address = fz_ucast_addr_t'(header.addressing);
    fz_resp_field_t field = fz_resp_field_t'(address.field);
    check(header.pkt_class == CLASS_RESPONSE, "response class");
    check(header.length == 3'(length), $sformatf("response %0d length %0d, expected %0d", subtype,
                                                 header.length, length));
    check((address.tx == TILE_X) && (address.ty == TILE_Y), "response source tile");
    check(field.subtype == subtype, "response subtype");
    check(field.aux == aux, $sformatf("response %0d aux %0h, expected %0h", subtype, field.aux, aux));
    check(header.stream == stream, $sformatf("response %0d stream %0d, expected %0d", subtype,
                                             header.stream, stream));
  endtask

  // Register model
  task automatic model_reset();
    main_handshake = '{open: 1'b0, rise: 0, fall: 0, acked: 1'b0, releases: 0};
    peer_handshake = '{open: 1'b0, rise: 0, fall: 0, acked: 1'b0, releases: 0};
    foreach (model_regs[addr]) begin
      model_regs[addr] = '0;
    end
    model_regs[NODE_REG_FAIL_LIMIT] = 32'h0000_ffff;
    model_regs[NODE_REG_CAPTURE_PERIOD] = 32'(CAPTURE_PERIOD_RESET);
    // March elements reset to one r0, as the MBIST chapter gives them
    for (int element = 0; element < MARCH_ELEMENTS; element++) begin
      model_regs[NODE_REG_MARCH_BASE+8'(element)] = 32'h0000_0004;
    end
    foreach (model_counters[index]) begin
      model_counters[index] = '0;
    end
    model_status = '0;
  endtask

  function automatic void model_write(input logic [7:0] addr, input logic [31:0] data);
    case (addr)
      NODE_REG_CONTROL: model_regs[addr] = {31'd0, data[0]};
      NODE_REG_CAPTURE_OFFSET, NODE_REG_CAPTURE_TIMEOUT, NODE_REG_FAIL_LIMIT:
      model_regs[addr] = {16'd0, data[15:0]};
      NODE_REG_CAPTURE_PERIOD: model_regs[addr] = {28'd0, data[3:0]};
      NODE_REG_SCRATCH: model_regs[addr] = data;
      default: begin
        // March elements keep bits 16:0 with the operation count held to 1 to 6
        if ((addr >= NODE_REG_MARCH_BASE) && (addr < NODE_REG_MARCH_BASE + 8'(MARCH_ELEMENTS))) begin
          model_regs[addr] = {15'd0, data[16:0]};
          if (data[4:2] == 3'd0) model_regs[addr][4:2] = 3'd1;
          if (data[4:2] == 3'd7) model_regs[addr][4:2] = 3'd6;
        end
      end
    endcase
  endfunction

  function automatic logic [31:0] model_read(input logic [7:0] addr);
    if (addr == NODE_REG_ID) begin
      return {28'd0, TILE_TYPE};
    end else if (addr == NODE_REG_STATUS) begin
      return {27'd0, model_status};
    end else if ((addr >= NODE_REG_SHIFT_SLOTS) && (addr <= NODE_REG_PATTERNS)) begin
      return model_counters[3'(addr-NODE_REG_SHIFT_SLOTS)];
    end
    return model_regs[addr];
  endfunction

  // Register accesses through packets
  task automatic reg_read(input logic [7:0] addr, input int unsigned count, input logic [5:0] tag,
                          output logic [31:0] data[$]);
    logic [31:0] words[$];
    tb_packet response;
    words.push_back(make_header(CLASS_UC_READ, 0, unicast(reg_field(0, count, addr)), tag));
    send(words);
    wait_response(RESP_READ_DATA, response);
    check_response_header(response, RESP_READ_DATA, count, addr, tag);
    data = response.words[1:$];
  endtask

  task automatic reg_read_check(input logic [7:0] addr, input int unsigned count, input string what);
    logic [31:0] data[$];
    reg_read(addr, count, 6'($urandom_range(31)), data);
    for (int unsigned index = 0; index < count; index++) begin
      logic [7:0] word_addr = addr + 8'(index);
      logic [31:0] expected = model_read(word_addr);
      check(data[index] === expected, $sformatf("%s: register %02h reads %08h, expected %08h", what,
                                                word_addr, data[index], expected));
    end
  endtask

  task automatic reg_write(input logic [7:0] addr, input logic [31:0] data[$], input bit ack);
    logic [31:0] words[$];
    logic [5:0] tag = 6'($urandom_range(31));
    tb_packet response;
    words.push_back(make_header(CLASS_UC_WRITE, data.size(), unicast(reg_field(ack, 1, addr)), tag));
    foreach (data[index]) begin
      words.push_back(data[index]);
      model_write(addr + 8'(index), data[index]);
    end
    send(words);
    if (ack) begin
      wait_response(RESP_WRITE_ACK, response);
      check_response_header(response, RESP_WRITE_ACK, 0, addr, tag);
    end
  endtask

  task automatic reg_write_multicast(input logic [7:0] addr, input logic [31:0] data[$]);
    logic [31:0] words[$];
    words.push_back(make_header(CLASS_MC_WRITE, data.size() + 1, multicast_all(), 6'($urandom_range(31))));
    words.push_back({24'd0, addr});
    foreach (data[index]) begin
      words.push_back(data[index]);
      model_write(addr + 8'(index), data[index]);
    end
    send(words);
  endtask

  // Wait until the hub side has delivered everything queued
  task automatic drain_sends();
    while ((send_queue.size() != 0) || (drive_packet != null)) begin
      @(posedge clk);
    end
  endtask

  task automatic expect_no_responses(input string what);
    repeat (50) @(posedge clk);
    check(response_queue.size() == 0, $sformatf("%s: %0d unexpected responses", what, response_queue.size()));
    response_queue.delete();
  endtask

  // Register accesses
  task automatic test_registers();
    logic [31:0] data[$];
    logic [31:0] values[$];
    $display("[%0d] registers: reset values", cycle);
    reg_read_check(NODE_REG_ID, 7, "reset");
    reg_read_check(NODE_REG_CAPTURE_PERIOD, 1, "reset");
    reg_read_check(NODE_REG_SHIFT_SLOTS, 6, "reset counters");
    reg_read_check(8'h0e, 4, "unmapped");
    reg_read_check(NODE_REG_MBIST_BASE, 3, "reserved MBIST");
    reg_read_check(NODE_REG_SIGNATURE_BASE, 7, "reserved signature");
    reg_read_check(8'hfe, 4, "address wrap");

    $display("[%0d] registers: acknowledged writes", cycle);
    values = '{$urandom()};
    reg_write(NODE_REG_SCRATCH, values, 1);
    reg_read_check(NODE_REG_SCRATCH, 1, "scratch");
    values = '{$urandom(), $urandom(), $urandom(), 32'hffff_ffff, $urandom(), $urandom(), $urandom()};
    reg_write(NODE_REG_CONTROL, values, 1);
    reg_read_check(NODE_REG_CONTROL, 7, "burst write");

    $display("[%0d] registers: read-only and unmapped writes are ignored", cycle);
    values = '{$urandom(), $urandom(), $urandom()};
    reg_write(NODE_REG_ID, values, 0);
    values = '{$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    reg_write(NODE_REG_SHIFT_SLOTS, values, 1);
    reg_write(NODE_REG_MBIST_BASE, values, 0);
    reg_read_check(NODE_REG_ID, 7, "after ignored writes");
    reg_read_check(NODE_REG_SHIFT_SLOTS, 7, "counters after ignored writes");
    reg_read_check(NODE_REG_MBIST_BASE, 7, "reserved after write");

    $display("[%0d] registers: multicast writes", cycle);
    values = '{$urandom(), $urandom()};
    reg_write_multicast(NODE_REG_CAPTURE_TIMEOUT, values);
    values = '{32'h1, $urandom()};
    reg_write_multicast(NODE_REG_CONTROL, values);
    reg_read_check(NODE_REG_CONTROL, 6, "multicast write");

    $display("[%0d] registers: back-to-back reads with different tags", cycle);
    for (int unsigned index = 0; index < 8; index++) begin
      reg_read_check(8'($urandom_range(0, 15)), $urandom_range(1, 7), "random read");
    end

    // Restore quiet settings
    values = '{32'h0, 32'h0, 32'h0, 32'h0, 32'hffff, 32'h0, 32'h0};
    reg_write(NODE_REG_CONTROL, values, 1);
    expect_no_responses("registers");
  endtask

  // Repair chain loads in every packet order
  task automatic test_repair();
    int unsigned orders[6][3] = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
    int unsigned offsets[3] = '{0, 7, 14};
    int unsigned sizes[3] = '{7, 7, 6};
    foreach (orders[order]) begin
      logic [REPAIR_FIELD_BITS-1:0] field;
      logic [31:0] updates_before = u_tile.repair_update_count;
      tb_packet response;
      int unsigned shifts_before = repair_shifts;
      for (int unsigned word = 0; word < REPAIR_FIELD_WORDS; word++) begin
        field[word*32+:32] = $urandom();
      end
      $display("[%0d] repair: packet order %0d %0d %0d", cycle, offsets[orders[order][0]],
               offsets[orders[order][1]], offsets[orders[order][2]]);
      for (int unsigned position = 0; position < 3; position++) begin
        int unsigned part = orders[order][position];
        logic [31:0] words[$];
        words.push_back(make_header(CLASS_REPAIR, sizes[part], unicast(12'(offsets[part])),
                                    6'($urandom_range(63))));
        for (int unsigned word = 0; word < sizes[part]; word++) begin
          words.push_back(field[(offsets[part]+word)*32+:32]);
        end
        send(words, $urandom_range(0, 30));
        if ($urandom_range(1) == 1) begin
          reg_read_check(NODE_REG_SCRATCH, 1, "read between repair packets");
        end
      end
      wait_response(RESP_REPAIR_LOADED, response);
      check_response_header(response, RESP_REPAIR_LOADED, 0, {4'd0, TILE_TYPE}, '0);
      @(posedge clk);
      check(u_tile.repair_update_count == updates_before + 1, "repair update not pulsed once");
      check(u_tile.repair_applied == field, "repair chain contents differ from the field");
      check(repair_shifts - shifts_before == REPAIR_FIELD_BITS, $sformatf(
            "repair chain shifted %0d times", repair_shifts - shifts_before));
      model_status[3] = 1'b1;
    end
    reg_read_check(NODE_REG_STATUS, 1, "status after repair");
    expect_no_responses("repair");
  endtask

  // A pause marker and a resume marker behind the bits sent so far
  task automatic add_pause_markers(input stream_cfg_t cfg, input int unsigned bits_before,
                                   input int unsigned record_bits, inout tb_packet packets[$],
                                   output int unsigned pause_index, output int unsigned pause_records);
    fz_stream_word0_t word0 = '0;
    tb_packet packet;
    pause_index = packets.size();
    pause_records = fill_cut(cfg, bits_before, record_bits);
    word0.kind = MARKER_PAUSE;
    packet = new();
    packet.words = '{make_header(CLASS_STREAM, 1, multicast_all(), 6'(cfg.stream)), word0};
    packets.push_back(packet);
    word0.kind = MARKER_RESUME;
    packet = new();
    packet.words = '{make_header(CLASS_STREAM, 1, multicast_all(), 6'(cfg.stream)), word0};
    packets.push_back(packet);
  endtask

  // Records shifted from the first bits_sent bits of a stream. At a pattern boundary the
  // bits left in the last word are fill when no data packet follows and they are fewer
  // than the bits of one pattern.
  function automatic int unsigned fill_cut(input stream_cfg_t cfg, input int unsigned bits_sent,
                                           input int unsigned record_bits);
    int unsigned whole = bits_sent / record_bits;
    int unsigned pattern_bits = cfg.shift_count * record_bits;
    if (cfg.shift_count == 0) return whole;
    for (int unsigned boundary = cfg.shift_count; boundary < whole; boundary += cfg.shift_count) begin
      int unsigned bits_left = bits_sent - boundary * record_bits;
      if ((bits_left < 32) && (bits_left < pattern_bits)) return boundary;
    end
    return whole;
  endfunction

  // Build the stream's packets from its records
  // Padding to whole words can complete more records. They are shifted unless fill_cut drops them.
  task automatic build_stream(input stream_cfg_t cfg, inout logic [23:0] records[$],
                              output tb_packet packets[$], output int unsigned pause_index,
                              output int unsigned pause_records);
    bit stream_bits[$];
    logic [31:0] payload[$];
    int unsigned record_bits = (cfg.format == FORMAT_LOAD_ONLY) ? LOAD_RECORD_BITS : RECORD_BITS;
    int unsigned kept;
    fz_stream_word0_t word0;
    fz_stream_word1_t word1;
    tb_packet packet;

    foreach (records[index]) begin
      for (int unsigned bit_index = 0; bit_index < record_bits; bit_index++) begin
        stream_bits.push_back(records[index][bit_index]);
      end
    end
    for (int unsigned index = 0; index < cfg.extra_bits; index++) begin
      stream_bits.push_back(1'($urandom()));
    end
    while (stream_bits.size() % 32 != 0) begin
      stream_bits.push_back(1'($urandom()));
    end
    for (int unsigned index = records.size(); index < stream_bits.size() / record_bits; index++) begin
      logic [23:0] record = '0;
      for (int unsigned bit_index = 0; bit_index < record_bits; bit_index++) begin
        record[bit_index] = stream_bits[index*record_bits+bit_index];
      end
      records.push_back(record);
    end
    kept = fill_cut(cfg, stream_bits.size(), record_bits);
    while (records.size() > kept) void'(records.pop_back());
    for (int unsigned word = 0; word < stream_bits.size() / 32; word++) begin
      logic [31:0] value;
      for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
        value[bit_index] = stream_bits[word*32+bit_index];
      end
      payload.push_back(value);
    end

    // Setup marker
    word0 = '0;
    word0.kind = MARKER_SETUP;
    word0.mode = MODE_SCAN;
    word0.format = cfg.format;
    word0.compare_en = cfg.compare_en;
    word0.divisor = 5'(cfg.divisor);
    word0.weight = 8'd1;
    word1.capture_window = 16'(cfg.window);
    word1.shift_count = 16'(cfg.shift_count);
    packet = new();
    packet.words = '{make_header(CLASS_STREAM, SETUP_PAYLOAD, multicast_all(), 6'(cfg.stream)), word0, word1};
    packets.push_back(packet);

    // Data packets of seven words, or of random sizes, with pause and resume markers
    // after pause_after of them when asked, or after the last one when there are fewer
    pause_index = 0;
    pause_records = 0;
    while (payload.size() != 0) begin
      int unsigned size = (cfg.packet_words != 0) ? cfg.packet_words :
                          cfg.random_sizes ? $urandom_range(1, PAYLOAD_WORDS) : PAYLOAD_WORDS;
      if ((cfg.pause_after != 0) && (packets.size() == cfg.pause_after + 1)) begin
        add_pause_markers(cfg, stream_bits.size() - payload.size() * 32, record_bits, packets, pause_index,
                          pause_records);
      end
      if (size > payload.size()) begin
        size = payload.size();
      end
      packet = new();
      packet.words.push_back(make_header(CLASS_SCAN, size, multicast_all(), 6'(cfg.stream)));
      repeat (size) packet.words.push_back(payload.pop_front());
      packet.gap_after = (cfg.packet_gap_max != 0) ? $urandom_range(0, cfg.packet_gap_max) : 0;
      packets.push_back(packet);
    end
    if ((cfg.pause_after != 0) && (pause_index == 0)) begin
      add_pause_markers(cfg, stream_bits.size(), record_bits, packets, pause_index, pause_records);
    end

    // End or abort marker
    word0 = '0;
    word0.kind = cfg.abort ? MARKER_ABORT : MARKER_END;
    packet = new();
    packet.words = '{make_header(CLASS_STREAM, 1, multicast_all(), 6'(cfg.stream)), word0};
    packets.push_back(packet);
  endtask

  // Synchronized acknowledge of a global cycle, from the port history
  function automatic bit ack_sync_at(ref bit history[$], input int unsigned at);
    if ((at < ACK_SYNC_CYCLES) || (at - ACK_SYNC_CYCLES >= history.size())) begin
      return 1'b0;
    end
    return history[at-ACK_SYNC_CYCLES];
  endfunction

  // Close an open handshake by global cycle last: it completes in the first cycle
  // after its fall with the synchronized acknowledge low, once that was high since
  // the rise, and is released in the timeout-th cycle after the fall otherwise.
  // A release counts one capture error when it falls at or after count_from.
  function automatic bit handshake_closed(ref handshake_t handshake, input int unsigned last,
                                          input int unsigned timeout, ref bit history[$],
                                          input int unsigned count_from);
    bit seen = 1'b0;
    if (!handshake.open) begin
      return 1'b1;
    end
    for (int unsigned at = handshake.rise; at <= last; at++) begin
      bit ack = ack_sync_at(history, at);
      if (at > handshake.fall) begin
        if (seen && !ack) begin
          handshake.open = 1'b0;
          return 1'b1;
        end
        if ((timeout != 0) && (at - handshake.fall >= timeout)) begin
          handshake.open = 1'b0;
          if (at >= count_from) begin
            handshake.releases++;
          end
          return 1'b1;
        end
      end
      seen |= ack;
    end
    return 1'b0;
  endfunction

  // Request rise inside a window (trace indices), -1 when the window ends first. The
  // request waits for the global phase of its offset, for the synchronized
  // acknowledge to be low in the cycle before and for the previous handshake to
  // have closed by then. A rise opens the next handshake, whose request falls at
  // the acknowledge, the timeout or the window end.
  function automatic int rise_in_window(input int unsigned start, input int unsigned length,
                                        input int unsigned offset, input int unsigned period_log2,
                                        input int unsigned timeout, ref int unsigned cycles[$],
                                        ref bit history[$], ref handshake_t handshake);
    int unsigned period = 1 << period_log2;
    for (int unsigned at = start; at < start + length; at++) begin
      bit phase_match;
      bit closed;
      if (at >= cycles.size()) begin
        return -1;
      end
      phase_match = ((cycles[at] % period) == (offset % period));
      if (!phase_match) begin
        continue;
      end
      closed = handshake_closed(handshake, cycles[at] - 1, timeout, history, cycles[0]);
      if (!closed) begin
        open_handshake_skips++;
      end else if (!ack_sync_at(history, cycles[at] - 1)) begin
        int unsigned window_last = cycles[at] - at + start + length - 1;
        handshake.open = 1'b1;
        handshake.rise = cycles[at];
        handshake.fall = window_last;
        handshake.acked = 1'b0;
        for (int unsigned high = cycles[at]; high <= window_last; high++) begin
          if (ack_sync_at(history, high)) begin
            handshake.fall = high;
            handshake.acked = 1'b1;
            break;
          end
          if ((timeout != 0) && (high - cycles[at] == timeout - 1)) begin
            handshake.fall = high;
            break;
          end
        end
        return int'(at);
      end
    end
    return -1;
  endfunction

  // Capture error of one window from its request rise and the clock controller's behaviour
  function automatic bit window_failed(input stream_cfg_t cfg, input int rise_index);
    int unsigned latency = cfg.delay + ACK_EXTRA_CYCLES;
    if (rise_index < 0) begin
      return 1'b1;
    end
    if (cfg.mode != CAPTURE_NORMAL) begin
      return 1'b1;
    end
    if ((cfg.timeout != 0) && (latency > cfg.timeout - 1)) begin
      return 1'b1;
    end
    return (rise_index + latency > cfg.window - 1);
  endfunction

  // Capture errors known from the settings alone: 0 in no window, 1 in every window,
  // 2 when they depend on the phase of each window
  function automatic int unsigned window_error_static(input stream_cfg_t cfg);
    int unsigned latency = cfg.delay + ACK_EXTRA_CYCLES;
    int unsigned latest_rise = (1 << cfg.period_log2) - 1;
    if ((cfg.mode != CAPTURE_NORMAL) || ((cfg.timeout != 0) && (latency > cfg.timeout - 1))) begin
      return 1;
    end
    if (latest_rise + latency <= cfg.window - 1) begin
      return 0;
    end
    if ((cfg.period_log2 == 0) || (latency > cfg.window - 1)) begin
      return 1;
    end
    return 2;
  endfunction

  // Run one stream and check it against the model
  task automatic run_stream(input stream_cfg_t cfg, input string name);
    logic [23:0] records[$];
    tb_packet packets[$];
    tb_packet response;
    tb_packet fails[$];
    logic [31:0] values[$];
    int unsigned strobe_count;
    int unsigned lost;
    int unsigned windows;
    int unsigned fail_count;
    int unsigned logged;
    int unsigned patterns;
    int unsigned errors_expected;
    int unsigned window_errors;
    int unsigned captures_before;
    int unsigned expected_rises[$];
    int unsigned observed_rises[$];
    int unsigned expected_fails[$];
    logic [31:0] expected_words[$];
    logic [5:0] read_tag;
    int unsigned pause_index;
    int unsigned pause_records;
    int unsigned pause_slot;
    int unsigned pause_gap;
    int unsigned releases_before;
    bit paused_seen;
    tb_packet paused_response;

    // Settings
    values = '{32'(cfg.offset), 32'(cfg.timeout), 32'(cfg.fail_limit)};
    reg_write(NODE_REG_CAPTURE_OFFSET, values, 1);
    if (!cfg.keep_period) begin
      values = '{32'(cfg.period_log2)};
      reg_write(NODE_REG_CAPTURE_PERIOD, values, 1);
    end
    check(model_read(NODE_REG_CAPTURE_PERIOD) == 32'(cfg.period_log2), $sformatf(
          "stream expects period %0d with the register model at %0d", cfg.period_log2,
          model_read(NODE_REG_CAPTURE_PERIOD)));
    u_tile.configure_capture(cfg.mode, cfg.delay);
    captures_before = u_tile.capture_count;

    // Records with random masks
    for (int unsigned index = 0; index < cfg.records; index++) begin
      logic [7:0] mask;
      for (int unsigned channel = 0; channel < SCAN_CHANNELS; channel++) begin
        mask[channel] = ($urandom_range(99) < cfg.mask_percent);
      end
      records.push_back({mask, 8'($urandom()), 8'($urandom())});
    end
    build_stream(cfg, records, packets, pause_index, pause_records);
    cfg.records = records.size();
    $display("[%0d] stream %s: divisor %0d, %0d records of %s, shift count %0d, window %0d, offset %0d, period %0d",
             cycle, name, cfg.divisor, cfg.records, (cfg.format == FORMAT_LOAD_ONLY) ? "8 bits" : "24 bits",
             cfg.shift_count, cfg.window, cfg.offset, 1 << cfg.period_log2);
    if (cfg.pause_after != 0) begin
      $display("[%0d] stream %s: pause after %0d records, held %0d cycles", cycle, name, pause_records,
               cfg.pause_hold);
    end

    // Shift it
    trace_strobes.delete();
    trace_enable.delete();
    trace_req.delete();
    trace_ack.delete();
    trace_global.delete();
    peer_strobes.delete();
    peer_enable.delete();
    peer_req.delete();
    peer_ack.delete();
    @(negedge clk);
    trace_start = cycle;
    trace_on = 1'b1;
    hold_cycles = 0;
    stall_percent = cfg.stall_percent;
    body_gap_percent = cfg.body_gap ? 30 : 0;
    read_tag = 6'($urandom_range(31));
    paused_seen = 1'b0;
    foreach (packets[index]) begin
      send_queue.push_back(packets[index]);
      if (cfg.read_during && (index == 2)) begin
        send('{make_header(CLASS_UC_READ, 0, unicast(reg_field(0, 1, NODE_REG_SCRATCH)), read_tag)});
      end

      // Hold the pause: every record before the marker is shifted, nothing is lost
      if ((cfg.pause_hold != 0) && (index == pause_index) && (pause_index != 0)) begin
        int unsigned strobes_at_pause;
        int unsigned fails_at_pause = 0;
        int unsigned logged_at_pause = 0;
        wait_response(RESP_PAUSED, paused_response);
        paused_seen = 1'b1;
        check_response_header(paused_response, RESP_PAUSED, 0, '0, 6'(cfg.stream));
        strobes_at_pause = trace_strobes.size();
        check(strobes_at_pause == pause_records, $sformatf("%0d strobes at the pause, expected %0d",
                                                           strobes_at_pause, pause_records));
        for (int unsigned record = 0; (record < strobes_at_pause) && (record < records.size()); record++) begin
          if (cfg.compare_en && (cfg.format == FORMAT_COMPARE) &&
              ((((trace_strobes[record].scan_out ^ records[record][15:8]) & records[record][23:16])) != '0)) begin
            if (fails_at_pause < cfg.fail_limit) begin
              logged_at_pause++;
            end
            fails_at_pause++;
          end
        end
        check(response_queue.size() == logged_at_pause, $sformatf(
              "%0d responses before the paused response, expected %0d fail entries",
              response_queue.size(), logged_at_pause));
        model_counters = '{pause_records, 0, fails_at_pause, fails_at_pause - logged_at_pause, 0, 0};
        reg_read_check(NODE_REG_SHIFT_SLOTS, 2, "counters in the pause");
        reg_read_check(NODE_REG_FAILS, 1, "fails in the pause");
        begin
          logic [31:0] status[$];
          reg_read(NODE_REG_STATUS, 1, 6'd7, status);
          check(status[0][4] && status[0][1], $sformatf("status %08h in the pause, expected paused and active",
                                                         status[0]));
        end
        repeat (cfg.pause_hold) @(posedge clk);
        check(trace_strobes.size() == strobes_at_pause, "strobe during the pause");
        for (int unsigned at = trace_enable.size() - cfg.pause_hold; at < trace_enable.size(); at++) begin
          check(trace_enable[at] && !trace_req[at], "scan enable low or capture request in the pause");
        end
      end
    end
    wait_response(RESP_DONE, response);
    stall_percent = 0;
    body_gap_percent = 0;
    repeat (4) @(posedge clk);
    trace_on = 1'b0;

    // A register read during the stream is served between its packets
    if (cfg.read_during) begin
      tb_packet read_response;
      wait_response(RESP_READ_DATA, read_response);
      check_response_header(read_response, RESP_READ_DATA, 1, NODE_REG_SCRATCH, read_tag);
      check(read_response.words[1] == model_read(NODE_REG_SCRATCH), "scratch read during a stream");
    end

    // One paused response per pause marker, before the done response
    if ((cfg.pause_after != 0) && (pause_index != 0) && !paused_seen) begin
      wait_response(RESP_PAUSED, paused_response);
      check_response_header(paused_response, RESP_PAUSED, 0, '0, 6'(cfg.stream));
    end

    // Fail entries must all come before the done response
    foreach (response_queue[index]) begin
      fz_header_t header = fz_header_t'(response_queue[index].words[0]);
      fz_ucast_addr_t address = fz_ucast_addr_t'(header.addressing);
      fz_resp_field_t field = fz_resp_field_t'(address.field);
      check(field.subtype == RESP_FAIL, "response other than a fail entry during a stream");
      fails.push_back(response_queue[index]);
    end
    response_queue.delete();

    // Strobes carry the records in order
    strobe_count = trace_strobes.size();
    if (cfg.abort) begin
      check(strobe_count <= cfg.records, $sformatf(
            "%0d strobes for %0d records before an abort", strobe_count, cfg.records));
    end else begin
      check(strobe_count == cfg.records, $sformatf("%0d strobes for %0d records", strobe_count, cfg.records));
    end
    foreach (trace_strobes[index]) begin
      if (index < records.size()) begin
        check(trace_strobes[index].scan_in == records[index][7:0], $sformatf(
              "strobe %0d scan-in %02h, expected %02h", index, trace_strobes[index].scan_in,
              records[index][7:0]));
      end
    end

    // Slot timing: slots every divisor cycles from the first strobe, a window after
    // every shift count strobes, and the end where scan enable falls outside a window
    lost = 0;
    windows = 0;
    window_errors = 0;
    pause_gap = 0;
    releases_before = main_handshake.releases;
    if (cfg.check_timing && (strobe_count != 0)) begin
      int unsigned slot = trace_strobes[0].cycle;
      int unsigned matched = 0;
      bit pause_pending = (cfg.pause_after != 0) && (pause_index != 0) && (pause_records != 0);
      while (slot < trace_enable.size()) begin
        if ((matched < strobe_count) && (trace_strobes[matched].cycle == slot)) begin
          matched++;
          if ((cfg.shift_count != 0) && (matched % cfg.shift_count == 0) && (cfg.window != 0)) begin
            int unsigned window_start = slot + cfg.divisor;
            int rise = rise_in_window(window_start, cfg.window, cfg.offset, cfg.period_log2, cfg.timeout,
                                      trace_global, ack_history, main_handshake);
            bit failed = (rise < 0) || !main_handshake.acked;
            if ((cfg.mode == CAPTURE_NORMAL) && (cfg.timeout == 0)) begin
              check(failed == window_failed(cfg, (rise < 0) ? -1 : rise - int'(window_start)), $sformatf(
                    "acknowledge of the window at cycle %0d off the clock controller's delay", window_start));
            end
            windows++;
            window_errors += failed;
            if (rise >= 0) begin
              expected_rises.push_back(rise);
            end
            for (int unsigned at = window_start; at < window_start + cfg.window; at++) begin
              if (at < trace_enable.size()) begin
                check(!trace_enable[at], $sformatf("scan enable high at cycle %0d of a window", at - window_start));
                if ((rise < 0) || (int'(at) < rise)) begin
                  check(!trace_req[at], "capture request before its phase");
                end
              end
            end
            if ((rise >= 0) && (cfg.mode == CAPTURE_NEVER)) begin
              int unsigned high_cycles = window_start + cfg.window - rise;
              if ((cfg.timeout != 0) && (cfg.timeout < high_cycles)) begin
                high_cycles = cfg.timeout;
              end
              for (int unsigned at = rise; at < rise + high_cycles + 1; at++) begin
                if (at < trace_req.size()) begin
                  check(trace_req[at] == (at < rise + high_cycles), $sformatf(
                        "capture request at cycle %0d after its rise, expected %0d cycles high",
                        at - rise, high_cycles));
                end
              end
            end
            slot = window_start + cfg.window;
          end else begin
            slot += cfg.divisor;
          end
        end else if (pause_pending && (matched == pause_records) && trace_enable[slot]) begin
          // The pause slot: slots restart with the first strobe after the resume
          pause_pending = 1'b0;
          pause_slot = slot;
          while ((slot < trace_enable.size()) && trace_enable[slot] &&
                 !((matched < strobe_count) && (trace_strobes[matched].cycle == slot))) begin
            slot++;
          end
          pause_gap = slot - pause_slot;
          if (cfg.pause_hold == 0) begin
            check(pause_gap <= RESUME_GAP_MAX, $sformatf("%0d cycles from the pause slot to the next strobe",
                                                         pause_gap));
          end
        end else if (trace_enable[slot]) begin
          lost++;
          slot += cfg.divisor;
        end else begin
          break;
        end
      end
      check(!pause_pending, "no pause slot after the records before the pause marker");
      check(matched == strobe_count, $sformatf("only %0d of %0d strobes fell on slot cycles", matched,
                                               strobe_count));
      for (int unsigned at = slot; at < trace_enable.size(); at++) begin
        check(!trace_enable[at] && !trace_req[at], "scan enable or capture request after the stream end");
      end

      // Every request rise is one the rule predicts, at its global phase
      for (int unsigned at = 1; at < trace_req.size(); at++) begin
        if (trace_req[at] && !trace_req[at-1]) begin
          observed_rises.push_back(at);
          if (cfg.period_log2 != 0) begin
            check((trace_global[at] % (1 << cfg.period_log2)) == (cfg.offset % (1 << cfg.period_log2)),
                  $sformatf("capture request rose at global cycle %0d, off the phase of offset %0d",
                            trace_global[at], cfg.offset));
          end
        end
      end
      check(observed_rises == expected_rises, $sformatf("capture requests rose at %p, expected %p",
                                                        observed_rises, expected_rises));
    end
    // Expected fails and counts
    fail_count = 0;
    patterns = (cfg.shift_count != 0) ? strobe_count / cfg.shift_count : 0;
    if (!cfg.check_timing) begin
      windows = (cfg.window != 0) ? patterns : 0;
    end
    check(windows == ((cfg.window != 0) ? patterns : 0), $sformatf("%0d capture windows for %0d patterns",
                                                                    windows, patterns));
    foreach (trace_strobes[index]) begin
      logic [7:0] fail_bits = '0;
      if ((index < records.size()) && cfg.compare_en && (cfg.format == FORMAT_COMPARE)) begin
        fail_bits = (trace_strobes[index].scan_out ^ records[index][15:8]) & records[index][23:16];
      end
      if (fail_bits != '0) begin
        int unsigned pattern = (cfg.shift_count != 0) ? index / cfg.shift_count : 0;
        int unsigned shift_cycle = (cfg.shift_count != 0) ? index % cfg.shift_count : index % 65536;
        if (fail_count < cfg.fail_limit) begin
          expected_fails.push_back(pattern);
          expected_fails.push_back({16'(shift_cycle), 8'd0, fail_bits});
        end
        fail_count++;
      end
    end
    logged = expected_fails.size() / 2;
    if (cfg.check_timing) begin
      // A release after the last window still counts, because the done response waits for it
      if (trace_global.size() != 0) begin
        void'(handshake_closed(main_handshake, trace_global[trace_global.size()-1], cfg.timeout, ack_history,
                               trace_global[0]));
      end
      if (cfg.timeout != 0) begin
        check(!main_handshake.open, "capture handshake still open at the done response");
      end
      errors_expected = window_errors + (main_handshake.releases - releases_before);
      if (main_handshake.releases != releases_before) begin
        $display("[%0d] stream %s: %0d handshakes released", cycle, name, main_handshake.releases - releases_before);
      end
    end else begin
      void'(handshake_closed(main_handshake, global_cycle - 1, cfg.timeout, ack_history, global_cycle));
      check(!main_handshake.open, "stream without a timing check starts with an open capture handshake");
      check(window_error_static(cfg) != 2, "stream without a timing check has phase-dependent capture errors");
      errors_expected = (window_error_static(cfg) == 1) ? windows : 0;
    end

    // Fail entries
    check(fails.size() == logged, $sformatf("%0d fail entries, expected %0d of %0d fails", fails.size(),
                                            logged, fail_count));
    foreach (fails[index]) begin
      if (index < logged) begin
        check_response_header(fails[index], RESP_FAIL, FAIL_PAYLOAD, '0, 6'(cfg.stream));
        check((fails[index].words[1] == expected_fails[2*index]) &&
              (fails[index].words[2] == expected_fails[2*index+1]), $sformatf(
              "fail entry %0d is %08h %08h, expected %08h %08h", index, fails[index].words[1],
              fails[index].words[2], expected_fails[2*index], expected_fails[2*index+1]));
      end
    end

    // Done response
    expected_words = '{strobe_count + lost, lost, fail_count, fail_count - logged, errors_expected};
    check_response_header(response, RESP_DONE, DONE_PAYLOAD, '0, 6'(cfg.stream));
    foreach (expected_words[index]) begin
      check(response.words[index+1] == expected_words[index], $sformatf("done word %0d is %0d, expected %0d",
                                                                        index, response.words[index+1],
                                                                        expected_words[index]));
    end
    if ((cfg.mode == CAPTURE_NORMAL) && (errors_expected == 0)) begin
      check(u_tile.capture_count - captures_before == windows, $sformatf(
            "tile captured %0d times in %0d windows", u_tile.capture_count - captures_before, windows));
    end

    // Counters and status through registers
    model_counters = '{strobe_count + lost, lost, fail_count, fail_count - logged, errors_expected, patterns};
    model_status[0] = (fail_count != 0);
    model_status[1] = 1'b0;
    model_status[2] = (errors_expected != 0);
    reg_read_check(NODE_REG_SHIFT_SLOTS, 6, "counters after the stream");
    reg_read_check(NODE_REG_STATUS, 1, "status after the stream");
    if (cfg.expect_hold) begin
      check(hold_cycles != 0, "the fail queue never held a slot");
    end
    if (cfg.expect_no_lost) begin
      check(lost == 0, $sformatf("%0d lost strobes", lost));
    end
    if (pause_gap != 0) begin
      $display("[%0d] stream %s: %0d cycles from the pause slot to the next strobe", cycle, name, pause_gap);
    end
    $display("[%0d] stream %s: %0d slots, %0d lost, %0d fails, %0d logged, %0d windows, %0d capture errors, %0d held cycles",
             cycle, name, strobe_count + lost, lost, fail_count, logged, windows, errors_expected, hold_cycles);
    expect_no_responses(name);
  endtask

  // A stream with settings that capture cleanly
  function automatic stream_cfg_t base_stream(input int unsigned divisor);
    stream_cfg_t cfg;
    cfg.stream = $urandom_range(0, 63);
    cfg.divisor = divisor;
    cfg.shift_count = $urandom_range(3, 24);
    cfg.format = FORMAT_COMPARE;
    cfg.compare_en = 1'b1;
    cfg.records = cfg.shift_count * $urandom_range(2, 4) + $urandom_range(0, cfg.shift_count - 1);
    cfg.extra_bits = $urandom_range(0, 23);
    cfg.mask_percent = $urandom_range(5, 60);
    cfg.fail_limit = 0;
    cfg.mode = CAPTURE_NORMAL;
    cfg.delay = $urandom_range(0, 6);
    cfg.offset = $urandom_range(0, 12);
    cfg.period_log2 = $urandom_range(0, 5);
    if (cfg.period_log2 == 0) begin
      cfg.window = cfg.offset + cfg.delay + ACK_EXTRA_CYCLES + 3 + $urandom_range(0, 10);
    end else begin
      cfg.window = (1 << cfg.period_log2) + cfg.delay + ACK_EXTRA_CYCLES + 3 + $urandom_range(0, 10);
    end
    cfg.timeout = 0;
    cfg.packet_gap_max = 0;
    cfg.random_sizes = 1'b0;
    cfg.packet_words = 0;
    cfg.stall_percent = 0;
    cfg.check_timing = 1'b1;
    cfg.read_during = 1'b0;
    cfg.body_gap = 1'b0;
    cfg.abort = 1'b0;
    cfg.pause_after = 0;
    cfg.pause_hold = 0;
    cfg.keep_period = 1'b0;
    cfg.expect_no_lost = 1'b0;
    cfg.expect_hold = 1'b0;
    return cfg;
  endfunction

  // Double buffering at every divisor, both formats and any packet size
  task automatic test_continuity();
    stream_cfg_t cfg;
    for (int unsigned divisor = DIVISOR_MIN; divisor <= DIVISOR_MAX; divisor++) begin
      cfg = base_stream(divisor);
      run_stream(cfg, $sformatf("continuity/%0d", divisor));
    end
    foreach (LOAD_DIVISORS[index]) begin
      cfg = base_stream(LOAD_DIVISORS[index]);
      cfg.format = FORMAT_LOAD_ONLY;
      cfg.records = cfg.shift_count * 12 + 5;
      cfg.extra_bits = $urandom_range(0, 7);
      run_stream(cfg, $sformatf("load-only/%0d", cfg.divisor));
    end
    for (int unsigned index = 0; index < 3; index++) begin
      cfg = base_stream($urandom_range(2, 5));
      cfg.random_sizes = 1'b1;
      cfg.read_during = 1'b1;
      run_stream(cfg, "packet sizes");
    end
    for (int unsigned words = 1; words <= PAYLOAD_WORDS; words++) begin
      cfg = base_stream(DIVISOR_MIN);
      cfg.packet_words = words;
      cfg.expect_no_lost = 1'b1;
      run_stream(cfg, $sformatf("%0d-word packets", words));
      cfg = base_stream(DIVISOR_MIN);
      cfg.format = FORMAT_LOAD_ONLY;
      cfg.records = cfg.shift_count * 6 + 3;
      cfg.packet_words = words;
      cfg.expect_no_lost = 1'b1;
      run_stream(cfg, $sformatf("%0d-word load-only packets", words));
    end
    cfg = base_stream(3);
    cfg.shift_count = 0;
    run_stream(cfg, "no capture");
    cfg = base_stream(5);
    cfg.window = 0;
    run_stream(cfg, "empty window");
    cfg = base_stream(2);
    cfg.records = 0;
    cfg.extra_bits = 0;
    run_stream(cfg, "no records");
  endtask

  // Staggered offsets, timeouts and late or missing acknowledges
  task automatic test_capture();
    stream_cfg_t cfg;
    int unsigned offsets[5] = '{0, 3, 11, 25, 40};
    int unsigned periods[5] = '{1, 2, 4, 5, 6};
    foreach (offsets[index]) begin
      cfg = base_stream(4);
      cfg.shift_count = 10;
      cfg.records = 45;
      cfg.delay = 2;
      cfg.window = 40;
      cfg.offset = offsets[index];
      cfg.period_log2 = 0;
      run_stream(cfg, $sformatf("offset %0d with a period of one cycle", cfg.offset));
    end
    foreach (offsets[index]) begin
      cfg = base_stream(4);
      cfg.shift_count = 10;
      cfg.records = 45;
      cfg.delay = 2;
      cfg.window = 40;
      cfg.offset = offsets[index];
      cfg.period_log2 = periods[index];
      run_stream(cfg, $sformatf("offset %0d at its global phase", cfg.offset));
    end
    cfg = base_stream(3);
    cfg.shift_count = 7;
    cfg.records = 60;
    cfg.period_log2 = 6;
    cfg.window = 24;
    cfg.offset = $urandom_range(0, 63);
    run_stream(cfg, "window shorter than the period");
    cfg = base_stream(3);
    cfg.mode = CAPTURE_NEVER;
    cfg.window = 30;
    cfg.offset = 4;
    cfg.period_log2 = 0;
    run_stream(cfg, "never answered");
    cfg = base_stream(6);
    cfg.mode = CAPTURE_NEVER;
    cfg.window = 30;
    cfg.offset = 4;
    cfg.timeout = 7;
    cfg.period_log2 = 0;
    run_stream(cfg, "timeout");
    cfg = base_stream(6);
    cfg.mode = CAPTURE_NEVER;
    cfg.window = 30;
    cfg.offset = 5;
    cfg.timeout = 7;
    cfg.period_log2 = 3;
    run_stream(cfg, "timeout at the global phase");
    cfg = base_stream(2);
    cfg.delay = 6;
    cfg.window = 40;
    cfg.offset = 2;
    cfg.timeout = 5;
    cfg.period_log2 = 0;
    run_stream(cfg, "acknowledge after the timeout");
    cfg = base_stream(2);
    cfg.delay = 9;
    cfg.offset = 6;
    cfg.period_log2 = 0;
    cfg.window = cfg.delay + ACK_EXTRA_CYCLES - 3;
    run_stream(cfg, "acknowledge after the window");
    cfg = base_stream(5);
    cfg.mode = CAPTURE_LATE;
    cfg.window = 24;
    cfg.offset = 1;
    cfg.period_log2 = 0;
    run_stream(cfg, "late acknowledge");
    cfg = base_stream(5);
    cfg.mode = CAPTURE_LATE;
    cfg.window = 24;
    cfg.offset = 1;
    cfg.period_log2 = 2;
    run_stream(cfg, "late acknowledge at the global phase");
    cfg = base_stream(4);
    run_stream(cfg, "clean capture after errors");
  endtask

  // Capture windows of one node from its strobes; check that every request rises
  // where the capture rule puts it, and return the global cycles of the rises
  task automatic check_node_capture(input string who, input stream_cfg_t cfg, ref strobe_t strobes[$],
                                    ref bit enable[$], ref bit req[$], ref bit history[$],
                                    ref handshake_t handshake, output int unsigned starts[$],
                                    output int unsigned rises[$]);
    int unsigned expected[$];
    int unsigned observed[$];
    int unsigned period = 1 << cfg.period_log2;
    starts.delete();
    rises.delete();
    for (int unsigned group = 1; group * cfg.shift_count <= strobes.size(); group++) begin
      int unsigned start = strobes[group*cfg.shift_count-1].cycle + cfg.divisor;
      int rise = rise_in_window(start, cfg.window, cfg.offset, cfg.period_log2, cfg.timeout, trace_global, history,
                                handshake);
      starts.push_back(start);
      check(rise >= 0, $sformatf("%s: no capture request phase in the window at cycle %0d", who, start));
      if (rise >= 0) begin
        expected.push_back(rise);
      end
      for (int unsigned at = start; (at < start + cfg.window) && (at < enable.size()); at++) begin
        check(!enable[at], $sformatf("%s: scan enable high at cycle %0d of a window", who, at - start));
      end
    end
    for (int unsigned at = 1; at < req.size(); at++) begin
      if (req[at] && !req[at-1]) begin
        observed.push_back(at);
        rises.push_back(trace_global[at]);
        check((trace_global[at] % period) == (cfg.offset % period), $sformatf(
              "%s: capture request rose at global cycle %0d, off the phase of offset %0d", who,
              trace_global[at], cfg.offset));
      end
    end
    check(observed == expected, $sformatf("%s: capture requests rose at %p, expected %p", who, observed,
                                          expected));
  endtask

  // Count the failing slots of one node from its strobes
  function automatic int unsigned count_fails(ref strobe_t strobes[$], ref logic [23:0] records[$]);
    int unsigned fails = 0;
    foreach (strobes[index]) begin
      if ((index < records.size()) &&
          (((strobes[index].scan_out ^ records[index][15:8]) & records[index][23:16]) != '0)) begin
        fails++;
      end
    end
    return fails;
  endfunction

  // Write registers of the second node, unacknowledged
  task automatic peer_write(input logic [7:0] addr, input logic [31:0] data[$]);
    tb_packet packet = new();
    packet.words.push_back(make_header(CLASS_UC_WRITE, data.size(), {PEER_X, PEER_Y, reg_field(0, 1, addr)},
                                       6'($urandom_range(31))));
    foreach (data[index]) begin
      packet.words.push_back(data[index]);
    end
    peer_send_queue.push_back(packet);
  endtask

  // Run one stream on both nodes and check that their capture requests never rise
  // in the same cycle. The first node starts main_delay cycles later, and with
  // hold_target set its responses wait until its fail queue has held that many
  // cycles. The first failing_records records fail on every channel.
  task automatic run_pair(input string name, input stream_cfg_t cfg, input int unsigned peer_offset,
                          input int unsigned peer_fail_limit, input int unsigned main_delay,
                          input int unsigned hold_target, input int unsigned failing_records,
                          input bit expect_meet, inout logic [23:0] records[$], output int final_skew);
    stream_cfg_t peer_cfg = cfg;
    tb_packet packets[$];
    tb_packet period_write;
    tb_packet response;
    tb_packet peer_done;
    logic [31:0] values[$];
    int unsigned main_starts[$];
    int unsigned main_rises[$];
    int unsigned peer_starts[$];
    int unsigned peer_rises[$];
    int unsigned main_fails;
    int unsigned peer_fails;
    int unsigned fail_entries;
    int unsigned old_rule_meets;
    int skews[$];
    longint unsigned start;

    // Offsets per node, then the period to both with one multicast write
    peer_cfg.offset = peer_offset;
    peer_cfg.fail_limit = peer_fail_limit;
    values = '{32'(cfg.offset), 32'(cfg.timeout), 32'(cfg.fail_limit)};
    reg_write(NODE_REG_CAPTURE_OFFSET, values, 1);
    values = '{32'(peer_cfg.offset), 32'(peer_cfg.timeout), 32'(peer_cfg.fail_limit)};
    peer_write(NODE_REG_CAPTURE_OFFSET, values);
    period_write = new();
    period_write.words = '{make_header(CLASS_MC_WRITE, 2, multicast_all(), 6'($urandom_range(31))),
                           {24'd0, NODE_REG_CAPTURE_PERIOD}, 32'(cfg.period_log2)};
    model_write(NODE_REG_CAPTURE_PERIOD, 32'(cfg.period_log2));
    send_queue.push_back(period_write);
    peer_send_queue.push_back(period_write);
    drain_sends();
    while ((peer_send_queue.size() != 0) || (peer_drive_packet != null)) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    reg_read_check(NODE_REG_CAPTURE_OFFSET, 6, $sformatf("%s settings", name));
    u_tile.configure_capture(CAPTURE_NORMAL, cfg.delay);
    u_peer_tile.configure_capture(CAPTURE_NORMAL, cfg.delay);

    // The same records for both tiles, kept from an earlier run when given
    for (int unsigned index = records.size(); index < cfg.records; index++) begin
      logic [7:0] mask;
      for (int unsigned channel = 0; channel < SCAN_CHANNELS; channel++) begin
        mask[channel] = (index < failing_records) || ($urandom_range(99) < cfg.mask_percent);
      end
      records.push_back({mask, 8'($urandom()), 8'($urandom())});
    end

    // Set the expected bits of the failing records against the cells that their strobes
    // shift out. The chain holds whatever the last stream left, and a record that happened
    // to match would change the holds between two runs of one pair.
    for (int unsigned index = 0; (index < failing_records) && (index < CHAIN_LENGTH); index++) begin
      for (int unsigned channel = 0; channel < SCAN_CHANNELS; channel++) begin
        records[index][SCAN_CHANNELS+channel] = !u_tile.g_rtl.u_core.cells_q[channel*CHAIN_LENGTH+index];
      end
    end
    build_stream(cfg, records, packets, unused_index, unused_records);
    $display("[%0d] stagger %s: divisor %0d, %0d records, shift count %0d, window %0d, period %0d, offsets %0d and %0d, start delay %0d",
             cycle, name, cfg.divisor, records.size(), cfg.shift_count, cfg.window, 1 << cfg.period_log2,
             cfg.offset, peer_cfg.offset, main_delay);

    // Start the second node, then the first one main_delay cycles later
    trace_strobes.delete();
    trace_enable.delete();
    trace_req.delete();
    trace_ack.delete();
    trace_global.delete();
    peer_strobes.delete();
    peer_enable.delete();
    peer_req.delete();
    peer_ack.delete();
    peer_response_queue.delete();
    @(negedge clk);
    trace_start = cycle;
    trace_on = 1'b1;
    hold_cycles = 0;
    hold_release = hold_target;
    stall_percent = cfg.stall_percent;
    #2;
    foreach (packets[index]) begin
      peer_send_queue.push_back(packets[index]);
    end
    repeat (main_delay) @(negedge clk);
    #2;
    foreach (packets[index]) begin
      send_queue.push_back(packets[index]);
    end

    // Wait for both done responses
    wait_response(RESP_DONE, response);
    stall_percent = 0;
    hold_release = 0;
    start = cycle;
    peer_done = null;
    while (peer_done == null) begin
      foreach (peer_response_queue[index]) begin
        fz_header_t header = fz_header_t'(peer_response_queue[index].words[0]);
        fz_ucast_addr_t address = fz_ucast_addr_t'(header.addressing);
        fz_resp_field_t field = fz_resp_field_t'(address.field);
        if (field.subtype == RESP_DONE) begin
          peer_done = peer_response_queue[index];
        end
      end
      if (cycle - start > RESPONSE_WAIT_CYCLES) begin
        $display("RESULT: FAIL (no done response from the second node)");
        $fatal(1, "response wait expired");
      end
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    trace_on = 1'b0;

    // Both nodes shift every record
    check(trace_strobes.size() == records.size(), $sformatf("%s: first node shifted %0d of %0d records", name,
                                                           trace_strobes.size(), records.size()));
    check(peer_strobes.size() == records.size(), $sformatf("%s: second node shifted %0d of %0d records", name,
                                                          peer_strobes.size(), records.size()));

    // Each node requests capture at its own phase
    check_node_capture("first node", cfg, trace_strobes, trace_enable, trace_req, ack_history, main_handshake,
                       main_starts, main_rises);
    check_node_capture("second node", peer_cfg, peer_strobes, peer_enable, peer_req, peer_ack_history,
                       peer_handshake, peer_starts, peer_rises);
    check(main_rises.size() == records.size() / cfg.shift_count, $sformatf(
          "%s: %0d capture requests for %0d patterns", name, main_rises.size(), records.size() / cfg.shift_count));
    check(peer_rises.size() == main_rises.size(), $sformatf("%s: %0d and %0d capture requests", name,
                                                            main_rises.size(), peer_rises.size()));

    // No two requests of the pair rise in the same cycle
    foreach (main_rises[index]) begin
      foreach (peer_rises[other]) begin
        check(main_rises[index] != peer_rises[other], $sformatf(
              "%s: both nodes raised capture requests at global cycle %0d", name, main_rises[index]));
      end
    end

    // Window skew, and the windows where offsets counted from each window would meet
    old_rule_meets = 0;
    foreach (main_starts[index]) begin
      if (index < peer_starts.size()) begin
        skews.push_back(int'(main_starts[index]) - int'(peer_starts[index]));
        if (main_starts[index] + cfg.offset == peer_starts[index] + peer_cfg.offset) begin
          old_rule_meets++;
        end
      end
    end
    if (expect_meet) begin
      check(old_rule_meets == main_starts.size(), $sformatf(
            "%s: windows skewed as %p, not by the offset difference", name, skews));
    end
    if (hold_target != 0) begin
      check(hold_cycles >= hold_target, $sformatf("%s: the fail queue held %0d cycles", name, hold_cycles));
    end
    if (cfg.stall_percent != 0) begin
      check(hold_cycles != 0, $sformatf("%s: the fail queue never held a slot", name));
      check((skews.size() > 1) && (skews[$] != skews[0]), $sformatf("%s: holds left the window skews at %p",
                                                                     name, skews));
    end
    final_skew = (skews.size() != 0) ? skews[$] : 0;

    // Done responses of both nodes
    main_fails = count_fails(trace_strobes, records);
    peer_fails = count_fails(peer_strobes, records);
    fail_entries = 0;
    foreach (response_queue[index]) begin
      fz_header_t header = fz_header_t'(response_queue[index].words[0]);
      fz_ucast_addr_t address = fz_ucast_addr_t'(header.addressing);
      fz_resp_field_t field = fz_resp_field_t'(address.field);
      check(field.subtype == RESP_FAIL, $sformatf("%s: response other than a fail entry", name));
      fail_entries++;
    end
    response_queue.delete();
    check_response_header(response, RESP_DONE, DONE_PAYLOAD, '0, 6'(cfg.stream));
    check((response.words[1] == records.size()) && (response.words[2] == 0) &&
          (response.words[3] == main_fails) && (response.words[5] == 0), $sformatf(
          "%s: first node done response %0d %0d %0d %0d %0d", name, response.words[1], response.words[2],
          response.words[3], response.words[4], response.words[5]));
    check(fail_entries == ((main_fails < cfg.fail_limit) ? main_fails : cfg.fail_limit), $sformatf(
          "%s: %0d fail entries for %0d fails", name, fail_entries, main_fails));
    check((peer_done.words[1] == records.size()) && (peer_done.words[2] == 0) &&
          (peer_done.words[3] == peer_fails) && (peer_done.words[5] == 0), $sformatf(
          "%s: second node done response %0d %0d %0d %0d %0d", name, peer_done.words[1], peer_done.words[2],
          peer_done.words[3], peer_done.words[4], peer_done.words[5]));
    check(peer_response_queue.size() == 1 + ((peer_fails < peer_cfg.fail_limit) ? peer_fails :
                                                                                  peer_cfg.fail_limit),
          $sformatf("%s: second node sent %0d responses", name, peer_response_queue.size()));
    peer_response_queue.delete();
    model_counters = '{records.size(), 0, main_fails, main_fails - fail_entries, 0,
                       records.size() / cfg.shift_count};
    model_status = {1'b0, model_status[3], 1'b0, 1'b0, main_fails != 0};
    reg_read_check(NODE_REG_SHIFT_SLOTS, 6, $sformatf("%s counters", name));
    $display("[%0d] stagger %s: %0d windows each, skews %p, %0d held cycles, %0d windows where window-relative offsets meet",
             cycle, name, main_starts.size(), skews, hold_cycles, old_rule_meets);
    expect_no_responses(name);
  endtask

  // Two tiles whose windows are skewed by a start delay or by fail queue holds
  task automatic test_stagger();
    stream_cfg_t cfg;
    logic [23:0] records[$];
    int skew;
    int held_skew;

    // A later start by the offset difference (16-cycle period)
    cfg = base_stream(4);
    cfg.shift_count = 8;
    cfg.records = 64;
    cfg.extra_bits = 0;
    cfg.delay = 3;
    cfg.period_log2 = 4;
    cfg.offset = 0;
    cfg.window = 16 + cfg.delay + ACK_EXTRA_CYCLES + 2;
    cfg.fail_limit = 0;
    run_pair("start delay", cfg, 8, 0, 8, 0, 0, 1'b1, records, skew);

    // Two routers further away at three cycles per hop (8-cycle period)
    cfg = base_stream(5);
    cfg.shift_count = 6;
    cfg.records = 48;
    cfg.extra_bits = 0;
    cfg.delay = 2;
    cfg.period_log2 = 3;
    cfg.offset = 0;
    cfg.window = 8 + cfg.delay + ACK_EXTRA_CYCLES + 4;
    cfg.fail_limit = 0;
    records.delete();
    run_pair("mesh distance", cfg, 6, 0, 6, 0, 0, 1'b1, records, skew);

    // The first pattern fails everywhere and the fail queue holds it for 8 cycles.
    // The first run measures the skew the holds leave, and the second gives the
    // other node that skew as its offset, where window-relative offsets would meet.
    cfg = base_stream(2);
    cfg.shift_count = 10;
    cfg.records = 80;
    cfg.extra_bits = 0;
    cfg.delay = 2;
    cfg.period_log2 = 5;
    cfg.offset = 0;
    cfg.window = 32 + cfg.delay + ACK_EXTRA_CYCLES + 1;
    cfg.fail_limit = 32'hffff;
    cfg.mask_percent = 0;
    records.delete();
    run_pair("fail queue holds, first run", cfg, 8, 0, 0, 8, 10, 1'b0, records, held_skew);
    check((held_skew > 0) && (held_skew % 32 != 0), $sformatf("fail queue holds left a skew of %0d", held_skew));
    run_pair("fail queue holds", cfg, cfg.offset + held_skew, 0, 0, 8, 10, 1'b1, records, skew);
    check(skew == held_skew, $sformatf("fail queue holds left a skew of %0d, then %0d", held_skew, skew));

    // Random holds and a start delay, with an offset past the period
    cfg = base_stream(3);
    cfg.shift_count = 7;
    cfg.records = 120;
    cfg.extra_bits = 0;
    cfg.delay = 4;
    cfg.period_log2 = 5;
    cfg.offset = 3;
    cfg.window = 32 + cfg.delay + ACK_EXTRA_CYCLES + 6;
    cfg.fail_limit = 32'hffff;
    cfg.mask_percent = 90;
    cfg.stall_percent = 95;
    records.delete();
    run_pair("random holds and start delay", cfg, 49, 0, 5, 0, 0, 1'b0, records, skew);
  endtask

  // Compare, fail log limit and fail queue hold
  task automatic test_compare();
    stream_cfg_t cfg;
    for (int unsigned divisor = DIVISOR_MIN; divisor <= 5; divisor++) begin
      cfg = base_stream(divisor);
      cfg.fail_limit = 32'hffff;
      cfg.mask_percent = 70;
      cfg.records = 150;
      cfg.check_timing = 1'b0;
      run_stream(cfg, $sformatf("full log/%0d", divisor));
    end
    cfg = base_stream(2);
    cfg.fail_limit = 5;
    cfg.mask_percent = 80;
    cfg.records = 120;
    cfg.stall_percent = 80;
    cfg.check_timing = 1'b0;
    run_stream(cfg, "log limit");

    // A limit well past the queue depth with responses rarely taken fills the queue
    cfg = base_stream(2);
    cfg.fail_limit = 12;
    cfg.mask_percent = 80;
    cfg.records = 120;
    cfg.stall_percent = 97;
    cfg.check_timing = 1'b0;
    cfg.expect_hold = 1'b1;
    run_stream(cfg, "log limit with hold");
    cfg = base_stream(3);
    cfg.fail_limit = 32'hffff;
    cfg.mask_percent = 90;
    cfg.records = 100;
    cfg.stall_percent = 95;
    cfg.check_timing = 1'b0;
    cfg.expect_hold = 1'b1;
    run_stream(cfg, "queue hold");
    cfg = base_stream(2);
    cfg.fail_limit = 32'hffff;
    cfg.mask_percent = 3;
    cfg.records = 200;
    cfg.check_timing = 1'b0;
    run_stream(cfg, "sparse masks");
    cfg = base_stream(4);
    cfg.fail_limit = 32'hffff;
    cfg.compare_en = 1'b0;
    cfg.mask_percent = 100;
    run_stream(cfg, "compare disabled");
  endtask

  // Starved streams lose strobes
  task automatic test_lost_strobes();
    stream_cfg_t cfg;
    for (int unsigned index = 0; index < 4; index++) begin
      cfg = base_stream($urandom_range(2, 9));
      cfg.records = 120;
      cfg.packet_gap_max = 120;
      cfg.random_sizes = 1'b1;
      cfg.body_gap = 1'b1;
      run_stream(cfg, "starved");
    end
  endtask

  // Two streams back to back whose last word ends in fill at a pattern boundary:
  // 114 load-only records leave 16 fill bits, 15 compare records leave 24
  task automatic test_fill();
    stream_cfg_t first;
    stream_cfg_t second;
    tb_packet packets[$];
    tb_packet second_packets[$];
    tb_packet response;
    logic [23:0] records[$];
    logic [23:0] second_records[$];
    logic [23:0] sent[$];

    $display("[%0d] fill: two streams back to back, fill bits at the last pattern boundary", cycle);
    first = base_stream(3);
    first.format = FORMAT_LOAD_ONLY;
    first.compare_en = 1'b0;
    first.shift_count = 38;
    first.records = 114;
    first.extra_bits = 0;
    first.fail_limit = 0;
    second = base_stream(5);
    second.stream = (first.stream + 1) % 64;
    second.shift_count = 5;
    second.records = 15;
    second.extra_bits = 0;
    second.offset = first.offset;
    second.period_log2 = first.period_log2;
    second.delay = first.delay;
    second.window = first.window;
    values_write_capture(first);
    u_tile.configure_capture(CAPTURE_NORMAL, first.delay);
    for (int unsigned index = 0; index < first.records; index++) begin
      records.push_back(24'($urandom()));
    end
    for (int unsigned index = 0; index < second.records; index++) begin
      second_records.push_back(24'($urandom()));
    end
    sent = records;
    foreach (second_records[index]) sent.push_back(second_records[index]);
    build_stream(first, records, packets, unused_index, unused_records);
    build_stream(second, second_records, second_packets, unused_index, unused_records);
    check((records.size() == 114) && (second_records.size() == 15), $sformatf(
          "fill model keeps %0d and %0d records", records.size(), second_records.size()));

    trace_strobes.delete();
    trace_on = 1'b1;
    foreach (packets[index]) send_queue.push_back(packets[index]);
    foreach (second_packets[index]) send_queue.push_back(second_packets[index]);
    wait_response(RESP_DONE, response);
    check_response_header(response, RESP_DONE, DONE_PAYLOAD, '0, 6'(first.stream));
    check(response.words[1] - response.words[2] == 114, $sformatf(
          "first done response: %0d slots, %0d lost for 114 records", response.words[1], response.words[2]));
    wait_response(RESP_DONE, response);
    check_response_header(response, RESP_DONE, DONE_PAYLOAD, '0, 6'(second.stream));
    check(response.words[1] - response.words[2] == 15, $sformatf(
          "second done response: %0d slots, %0d lost for 15 records", response.words[1], response.words[2]));
    repeat (20) @(posedge clk);
    trace_on = 1'b0;
    check(trace_strobes.size() == 129, $sformatf("%0d strobes for 114 and 15 records", trace_strobes.size()));
    foreach (trace_strobes[index]) begin
      if (index < sent.size()) begin
        check(trace_strobes[index].scan_in == sent[index][7:0], $sformatf("fill: scan-in of strobe %0d", index));
      end
    end
    response_queue.delete();
    model_status = {1'b0, model_status[3], 3'b000};
  endtask

  // Patterns of fewer than 32 bits in the last word of a stream. Every record sent is
  // shifted, and the padding of the last case forms one record that must be dropped.
  task automatic test_short_patterns();
    stream_cfg_t cfg;
    logic [31:0] counters[$];
    fz_format_e formats[4] = '{FORMAT_LOAD_ONLY, FORMAT_LOAD_ONLY, FORMAT_COMPARE, FORMAT_LOAD_ONLY};
    int unsigned shift_counts[4] = '{1, 2, 1, 3};
    int unsigned words[4] = '{3, 4, 3, 4};
    int unsigned sent[4] = '{12, 16, 4, 15};

    foreach (formats[index]) begin
      int unsigned record_bits = (formats[index] == FORMAT_LOAD_ONLY) ? LOAD_RECORD_BITS : RECORD_BITS;
      string name = $sformatf("short patterns %0d", index);
      cfg = base_stream(2);
      cfg.format = formats[index];
      cfg.compare_en = (formats[index] == FORMAT_COMPARE);
      cfg.shift_count = shift_counts[index];
      cfg.records = sent[index];
      cfg.extra_bits = 0;
      cfg.window = 2;
      cfg.packet_words = words[index];
      check((sent[index] * record_bits + 31) / 32 == words[index], $sformatf("%s: records fill %0d words", name,
                                                                             words[index]));
      run_stream(cfg, name);

      // Compare the counters with the records sent, apart from the fill_cut model
      reg_read(NODE_REG_SHIFT_SLOTS, 6, 6'd9, counters);
      check(counters[0] - counters[1] == sent[index], $sformatf("%s: %0d strobes, expected %0d", name,
                                                                counters[0] - counters[1], sent[index]));
      check(counters[5] == sent[index] / shift_counts[index], $sformatf("%s: %0d patterns, expected %0d", name,
                                                                        counters[5],
                                                                        sent[index] / shift_counts[index]));
    end
  endtask

  // An abort behind the end marker and queued data stops the stream at the next slot
  task automatic test_abort_behind_end();
    stream_cfg_t cfg;
    tb_packet packets[$];
    tb_packet response;
    logic [23:0] records[$];
    tb_packet abort;
    longint unsigned abort_sent;
    int unsigned strobes;
    fz_stream_word0_t word0;

    $display("[%0d] abort: behind the end marker and two data packets", cycle);
    cfg = base_stream(16);
    cfg.format = FORMAT_LOAD_ONLY;
    cfg.compare_en = 1'b0;
    cfg.shift_count = 0;
    cfg.window = 0;
    cfg.records = 28 * 12;
    cfg.extra_bits = 0;
    values_write_capture(cfg);
    for (int unsigned index = 0; index < cfg.records; index++) begin
      records.push_back(24'($urandom()));
    end
    build_stream(cfg, records, packets, unused_index, unused_records);
    trace_strobes.delete();
    trace_on = 1'b1;
    foreach (packets[index]) send_queue.push_back(packets[index]);
    word0 = '0;
    word0.kind = MARKER_ABORT;
    abort = new();
    abort.words = '{make_header(CLASS_STREAM, 1, multicast_all(), 6'(cfg.stream)), word0};
    send_queue.push_back(abort);

    // The node holds the last two data packets when the end and abort markers get in
    drain_sends();
    abort_sent = cycle;
    wait_response(RESP_DONE, response);
    strobes = trace_strobes.size();
    $display("[%0d] abort: %0d of %0d records shifted, done %0d cycles after the abort got in", cycle, strobes,
             cfg.records, cycle - abort_sent);
    check(cycle - abort_sent < 3 * 16 + 40, $sformatf("done response %0d cycles after the abort",
                                                       cycle - abort_sent));
    check(strobes + PAYLOAD_WORDS * 4 - 4 < cfg.records, $sformatf(
          "%0d of %0d records shifted after an abort behind the end marker", strobes, cfg.records));
    check_response_header(response, RESP_DONE, DONE_PAYLOAD, '0, 6'(cfg.stream));
    check(response.words[1] - response.words[2] == strobes, $sformatf(
          "aborted stream: %0d slots, %0d lost for %0d strobes", response.words[1], response.words[2], strobes));
    foreach (trace_strobes[index]) begin
      check(trace_strobes[index].scan_in == records[index][7:0], $sformatf("abort: scan-in of strobe %0d", index));
    end

    // The packets left behind are dropped, and the next stream starts clean
    repeat (40) @(posedge clk);
    trace_on = 1'b0;
    check(trace_strobes.size() == strobes, "strobe after the done response of an aborted stream");
    expect_no_responses("stream aborted behind its end marker");
    model_status = {1'b0, model_status[3], 3'b000};
    cfg = base_stream(4);
    run_stream(cfg, "after an abort behind the end marker");
  endtask

  // Markers and packets outside the normal sequence
  task automatic test_protocol();
    stream_cfg_t cfg;
    stream_cfg_t second;
    tb_packet packets[$];
    tb_packet second_packets[$];
    tb_packet response;
    logic [23:0] records[$];
    logic [23:0] second_records[$];
    logic [31:0] values[$];
    logic [31:0] words[$];
    fz_stream_word0_t word0;

    cfg = base_stream(3);
    cfg.pause_after = 2;
    run_stream(cfg, "pause and resume markers");
    cfg = base_stream(4);
    cfg.abort = 1'b1;
    run_stream(cfg, "abort");

    $display("[%0d] protocol: responses, spare class and stray flits are dropped", cycle);
    send('{make_header(CLASS_RESPONSE, 2, unicast('0), 6'd3), $urandom(), $urandom()});
    send('{make_header(CLASS_SPARE, 0, unicast('0), 6'd4)});
    send('{make_header(CLASS_SPARE, 7, unicast('0), 6'd4), $urandom(), $urandom(), $urandom(), $urandom(),
           $urandom(), $urandom(), $urandom()});
    drain_sends();
    reg_read_check(NODE_REG_ID, 7, "after dropped packets");

    $display("[%0d] protocol: scan data and end markers without a stream are dropped", cycle);
    word0 = '0;
    word0.kind = MARKER_END;
    send('{make_header(CLASS_SCAN, 3, multicast_all(), 6'd9), $urandom(), $urandom(), $urandom()});
    send('{make_header(CLASS_STREAM, 1, multicast_all(), 6'd9), word0});
    word0.kind = MARKER_ABORT;
    send('{make_header(CLASS_STREAM, 1, multicast_all(), 6'd9), word0});
    send('{make_header(CLASS_STREAM, 0, multicast_all(), 6'd9)});
    trace_strobes.delete();
    trace_on = 1'b1;
    drain_sends();
    repeat (50) @(posedge clk);
    trace_on = 1'b0;
    check(trace_strobes.size() == 0, "strobes without a stream");
    expect_no_responses("packets without a stream");

    $display("[%0d] protocol: short multicast write and repair packet at an unknown offset", cycle);
    send('{make_header(CLASS_MC_WRITE, 1, multicast_all(), 6'd2), {24'd0, NODE_REG_SCRATCH}});
    words = '{make_header(CLASS_REPAIR, 7, unicast(12'd3), 6'd0)};
    repeat (7) words.push_back($urandom());
    send(words);
    drain_sends();
    reg_read_check(NODE_REG_SCRATCH, 1, "after a multicast write without data");
    expect_no_responses("unknown repair offset");

    $display("[%0d] protocol: a setup marker ends the stream before it", cycle);
    cfg = base_stream(3);
    second = base_stream(5);
    second.stream = (cfg.stream + 1) % 64;
    values = '{32'(cfg.offset), 32'(cfg.timeout), 32'(cfg.fail_limit)};
    reg_write(NODE_REG_CAPTURE_OFFSET, values, 1);
    values = '{32'(cfg.period_log2)};
    reg_write(NODE_REG_CAPTURE_PERIOD, values, 1);
    u_tile.configure_capture(CAPTURE_NORMAL, cfg.delay);
    second.offset = cfg.offset;
    second.period_log2 = cfg.period_log2;
    second.delay = cfg.delay;
    second.window = cfg.window;
    for (int unsigned index = 0; index < cfg.records; index++) begin
      records.push_back(24'($urandom()));
    end
    for (int unsigned index = 0; index < second.records; index++) begin
      second_records.push_back(24'($urandom()));
    end
    build_stream(cfg, records, packets, unused_index, unused_records);
    build_stream(second, second_records, second_packets, unused_index, unused_records);
    void'(packets.pop_back());
    trace_strobes.delete();
    trace_on = 1'b1;
    foreach (packets[index]) begin
      send_queue.push_back(packets[index]);
    end
    foreach (second_packets[index]) begin
      send_queue.push_back(second_packets[index]);
    end
    wait_response(RESP_DONE, response);
    check_response_header(response, RESP_DONE, DONE_PAYLOAD, '0, 6'(cfg.stream));
    check((response.words[1] == records.size()) && (response.words[2] == 0) && (response.words[5] == 0),
          $sformatf("first done response counts %0d slots, %0d lost, %0d capture errors for %0d records",
                    response.words[1], response.words[2], response.words[5], records.size()));
    check(response.words[3] == response.words[4], "fails and overflows differ with logging off");
    wait_response(RESP_DONE, response);
    check_response_header(response, RESP_DONE, DONE_PAYLOAD, '0, 6'(second.stream));
    check((response.words[1] == second_records.size()) && (response.words[2] == 0),
          "second done response counts");
    trace_on = 1'b0;
    check(trace_strobes.size() == records.size() + second_records.size(), "strobes across two streams");
    foreach (trace_strobes[index]) begin
      logic [7:0] expected = (index < records.size()) ? records[index][7:0] :
                                                         second_records[index-records.size()][7:0];
      check(trace_strobes[index].scan_in == expected, "scan-in across two streams");
    end
    response_queue.delete();
    model_status = {1'b0, model_status[3], 3'b000};
  endtask


  // A marker packet of the given kind and mode
  function automatic tb_packet marker_packet(input fz_marker_e kind, input int unsigned stream,
                                             input fz_mode_e mode = MODE_SCAN);
    fz_stream_word0_t word0 = '0;
    fz_stream_word1_t word1 = '0;
    tb_packet packet = new();
    word0.kind = kind;
    word0.mode = mode;
    word0.divisor = 5'd4;
    word0.weight = 8'd1;
    if (kind == MARKER_SETUP) begin
      packet.words = '{make_header(CLASS_STREAM, SETUP_PAYLOAD, multicast_all(), 6'(stream)), word0, word1};
    end else begin
      packet.words = '{make_header(CLASS_STREAM, 1, multicast_all(), 6'(stream)), word0};
    end
    return packet;
  endfunction

  // Wait a bounded time for a counter to reach a value
  task automatic wait_count(ref int unsigned counter, input int unsigned target, input string what);
    int unsigned waited = 0;
    while ((counter < target) && (waited < 200)) begin
      @(posedge clk);
      waited++;
    end
    check(counter == target, $sformatf("%s: count %0d, expected %0d", what, counter, target));
  endtask

  // No response of one subtype in the queue
  task automatic check_no_response(input fz_resp_e subtype, input string what);
    foreach (response_queue[index]) begin
      fz_header_t header = fz_header_t'(response_queue[index].words[0]);
      fz_ucast_addr_t address = fz_ucast_addr_t'(header.addressing);
      fz_resp_field_t field = fz_resp_field_t'(address.field);
      check(field.subtype != subtype, $sformatf("%s: unexpected response of subtype %0d", what, subtype));
    end
  endtask

  // Done response words
  task automatic check_done_words(input tb_packet response, input int unsigned stream,
                                  input logic [31:0] expected[5], input string what);
    check_response_header(response, RESP_DONE, DONE_PAYLOAD, '0, 6'(stream));
    foreach (expected[index]) begin
      check(response.words[index+1] == expected[index], $sformatf("%s: done word %0d is %0d, expected %0d",
                                                                  what, index, response.words[index+1],
                                                                  expected[index]));
    end
  endtask

  // Pause at every divisor with the pause held, and pause and resume back to back
  task automatic test_pause();
    stream_cfg_t cfg;
    for (int unsigned divisor = DIVISOR_MIN; divisor <= DIVISOR_MAX; divisor++) begin
      cfg = base_stream(divisor);
      cfg.records = 40 + cfg.shift_count * $urandom_range(1, 3) + $urandom_range(0, cfg.shift_count - 1);
      cfg.pause_after = $urandom_range(1, 3);
      cfg.pause_hold = $urandom_range(20, 200);
      cfg.expect_no_lost = 1'b1;
      if (divisor >= 5) begin
        cfg.fail_limit = (divisor % 2 == 0) ? 32'hffff : $urandom_range(1, 6);
      end
      if (divisor % 5 == 0) begin
        cfg.format = FORMAT_LOAD_ONLY;
        cfg.records = cfg.records * 3;
      end
      run_stream(cfg, $sformatf("pause/%0d", divisor));
    end
    for (int unsigned divisor = 2; divisor <= 3; divisor++) begin
      for (int unsigned round = 0; round < 3; round++) begin
        cfg = base_stream(divisor);
        cfg.records = 150;
        cfg.pause_after = $urandom_range(1, 4);
        cfg.expect_no_lost = 1'b1;
        run_stream(cfg, $sformatf("pause and resume back to back/%0d", divisor));
      end
    end
  endtask

  // A node that has finished its stream ignores pause and resume markers
  task automatic test_finished_pause();
    stream_cfg_t cfg;
    tb_packet packets[$];
    tb_packet response;
    logic [23:0] records[$];
    cfg = base_stream(4);
    run_stream(cfg, "before markers to a finished node");
    $display("[%0d] finished node: pause and resume after the done response", cycle);
    trace_strobes.delete();
    trace_enable.delete();
    trace_on = 1'b1;
    send_queue.push_back(marker_packet(MARKER_PAUSE, cfg.stream));
    send_queue.push_back(marker_packet(MARKER_RESUME, cfg.stream));
    send_queue.push_back(marker_packet(MARKER_PAUSE, cfg.stream));
    drain_sends();
    expect_no_responses("pause and resume to a finished node");
    trace_on = 1'b0;
    check(trace_strobes.size() == 0, "strobes after pause and resume to a finished node");
    reg_read_check(NODE_REG_STATUS, 1, "status of a finished node after a pause");

    $display("[%0d] finished node: pause and resume right behind the end marker", cycle);
    cfg = base_stream(3);
    for (int unsigned index = 0; index < 30; index++) begin
      records.push_back(24'($urandom()));
    end
    cfg.fail_limit = 0;
    values_write_capture(cfg);
    build_stream(cfg, records, packets, unused_index, unused_records);
    packets.push_back(marker_packet(MARKER_PAUSE, cfg.stream));
    packets.push_back(marker_packet(MARKER_RESUME, cfg.stream));
    foreach (packets[index]) begin
      send_queue.push_back(packets[index]);
    end
    wait_response(RESP_DONE, response);
    check(response.words[1] == records.size(), $sformatf("%0d slots for %0d records", response.words[1],
                                                         records.size()));
    drain_sends();
    repeat (50) @(posedge clk);
    check_no_response(RESP_PAUSED, "pause behind the end marker");
    response_queue.delete();
    model_status[0] = 1'b0;
  endtask

  // Write the capture settings of a stream that run_stream does not run
  task automatic values_write_capture(input stream_cfg_t cfg);
    logic [31:0] values[$];
    values = '{32'(cfg.offset), 32'(cfg.timeout), 32'(cfg.fail_limit)};
    reg_write(NODE_REG_CAPTURE_OFFSET, values, 1);
    values = '{32'(cfg.period_log2)};
    reg_write(NODE_REG_CAPTURE_PERIOD, values, 1);
    u_tile.configure_capture(cfg.mode, cfg.delay);
  endtask

  // A harvested node consumes its packets, answers markers and never touches the tile
  task automatic test_harvested();
    stream_cfg_t cfg;
    tb_packet packets[$];
    tb_packet response;
    logic [23:0] records[$];
    logic [31:0] values[$];
    logic [31:0] zeros[5] = '{0, 0, 0, 0, 0};
    int unsigned pause_index;
    int unsigned pause_records;
    int unsigned activity_before;
    int unsigned starts_before;
    int unsigned sram_before;
    longint unsigned delivered;

    values = '{32'h1};
    reg_write(NODE_REG_CONTROL, values, 1);
    reg_read_check(NODE_REG_CONTROL, 1, "harvested bit");

    // Scan stream with a held pause
    cfg = base_stream(3);
    cfg.records = 90;
    cfg.fail_limit = 32'hffff;
    cfg.mask_percent = 100;
    cfg.pause_after = 2;
    values_write_capture(cfg);
    for (int unsigned index = 0; index < cfg.records; index++) begin
      records.push_back(24'($urandom()));
    end
    build_stream(cfg, records, packets, pause_index, pause_records);
    $display("[%0d] harvested: scan stream of %0d packets with a pause", cycle, packets.size());
    activity_before = tile_activity;
    sram_before = sram_accesses;
    trace_strobes.delete();
    trace_on = 1'b1;
    for (int unsigned index = 0; index <= pause_index; index++) begin
      send_queue.push_back(packets[index]);
    end
    drain_sends();
    delivered = cycle;
    wait_response(RESP_PAUSED, response);
    check_response_header(response, RESP_PAUSED, 0, '0, 6'(cfg.stream));
    check(cycle - delivered <= 12, $sformatf("harvested node answered the pause %0d cycles after it arrived",
                                             cycle - delivered));
    for (int unsigned index = pause_index + 1; index < packets.size(); index++) begin
      send_queue.push_back(packets[index]);
    end
    wait_response(RESP_DONE, response);
    check_done_words(response, cfg.stream, zeros, "harvested scan stream");
    drain_sends();
    repeat (20) @(posedge clk);
    trace_on = 1'b0;
    check(trace_strobes.size() == 0, "harvested node strobed");
    check(tile_activity == activity_before, "harvested node raised scan enable, strobe or capture request");
    check(sram_accesses == sram_before, "harvested node used the SRAM test port");
    check(u_dut.u_ingress.slot_used_q == '0, "harvested node kept a packet");
    model_counters = '{0, 0, 0, 0, 0, 0};
    model_status[0] = 1'b0;
    model_status[2] = 1'b0;
    reg_read_check(NODE_REG_SHIFT_SLOTS, 6, "harvested counters");
    reg_read_check(NODE_REG_STATUS, 1, "harvested status");
    expect_no_responses("harvested scan stream");

    // MBIST stream: no engine start, paused at once, done with zero counts
    $display("[%0d] harvested: MBIST stream with a pause", cycle);
    starts_before = mbist_starts;
    send_queue.push_back(marker_packet(MARKER_SETUP, 21, MODE_MBIST));
    send_queue.push_back(marker_packet(MARKER_PAUSE, 21));
    drain_sends();
    delivered = cycle;
    wait_response(RESP_PAUSED, response);
    check_response_header(response, RESP_PAUSED, 0, '0, 6'd21);
    check(cycle - delivered <= 12, "harvested node answered the MBIST pause late");
    send_queue.push_back(marker_packet(MARKER_RESUME, 21));
    send_queue.push_back(marker_packet(MARKER_END, 21));
    wait_response(RESP_DONE, response);
    check_done_words(response, 21, zeros, "harvested MBIST stream");
    check(mbist_starts == starts_before, "harvested node started its MBIST engine");
    check(sram_accesses == sram_before, "harvested node used the SRAM test port");
    check(tile_activity == activity_before, "harvested MBIST stream moved a scan output");
    expect_no_responses("harvested MBIST stream");

    // The bit is taken at the setup marker: clear it and shift again
    values = '{32'h0};
    reg_write(NODE_REG_CONTROL, values, 1);
    cfg = base_stream(4);
    run_stream(cfg, "after the harvested bit is cleared");
  endtask

  // A late acknowledge of one window never counts for the next window's request
  task automatic test_late_ack();
    stream_cfg_t cfg;
    int unsigned skips_before;
    int unsigned releases_before;
    for (int unsigned round = 0; round < 3; round++) begin
      cfg = base_stream(2);
      cfg.shift_count = 2;
      cfg.records = 40;
      cfg.mode = CAPTURE_LATE;
      cfg.delay = 4 + round * 2;
      cfg.window = 16 + round * 2;
      cfg.offset = 0;
      cfg.period_log2 = round;
      skips_before = open_handshake_skips;
      run_stream(cfg, $sformatf("late acknowledge in the next window/%0d", round));
      check(open_handshake_skips > skips_before, "no late acknowledge reached a later window");
    end

    // The acknowledge comes after the timeout and before the release, and the next
    // window starts before it has fallen
    cfg = base_stream(2);
    cfg.shift_count = 1;
    cfg.records = 2;
    cfg.extra_bits = 0;
    cfg.delay = 20;
    cfg.timeout = 16;
    cfg.window = 20;
    cfg.offset = 0;
    cfg.period_log2 = 0;
    skips_before = open_handshake_skips;
    releases_before = main_handshake.releases;
    run_stream(cfg, "acknowledge after a timeout in the next window");
    check(open_handshake_skips > skips_before, "no acknowledge after a timeout reached a later window");
    check(main_handshake.releases == releases_before, "handshake released although its acknowledge came in time");

    // The acknowledge comes after the release and may be taken by a later request
    cfg = base_stream(2);
    cfg.shift_count = 3;
    cfg.records = 45;
    cfg.delay = 15;
    cfg.timeout = 4;
    cfg.window = 8;
    cfg.period_log2 = 0;
    releases_before = main_handshake.releases;
    run_stream(cfg, "acknowledge after the release");
    check(main_handshake.releases > releases_before, "no handshake released before its late acknowledge");
  endtask

  // A late acknowledge of one stream's last request arrives in the next stream
  task automatic test_late_ack_across_streams();
    stream_cfg_t cfg;
    int unsigned skips_before;
    int unsigned releases_before;
    int unsigned first_rise;

    // Without a timeout the handshake stays open over the stream boundary: the
    // next stream's first request waits for the late acknowledge to come and go
    for (int unsigned round = 0; round < 2; round++) begin
      cfg = base_stream(3);
      cfg.shift_count = 4;
      cfg.records = 8;
      cfg.mode = CAPTURE_LATE;
      cfg.delay = 600 + round * 150;
      cfg.window = 12;
      cfg.offset = 0;
      cfg.period_log2 = 0;
      run_stream(cfg, $sformatf("late acknowledge behind the stream end/%0d", round));
      check(main_handshake.open, "handshake closed before the late acknowledge");
      cfg = base_stream(2);
      cfg.shift_count = 40;
      cfg.records = 480;
      cfg.window = 16;
      cfg.offset = 0;
      cfg.period_log2 = round;
      skips_before = open_handshake_skips;
      run_stream(cfg, $sformatf("capture after a late acknowledge from the stream before/%0d", round));
      check(open_handshake_skips > skips_before, "no window of the next stream waited for the late acknowledge");
      check(!main_handshake.open, "handshake still open after the next stream");
      for (first_rise = 1; first_rise < trace_req.size(); first_rise++) begin
        if (trace_req[first_rise] && !trace_req[first_rise-1]) begin
          break;
        end
      end
      check(first_rise < trace_req.size(), "no capture request in the stream after the late acknowledge");
      // The late acknowledge must fall inside this stream and before its first request
      if (first_rise < trace_req.size()) begin
        int unsigned rise_global = trace_global[first_rise];
        int late_high = -1;
        for (int unsigned at = trace_global[0]; (at < rise_global) && (at < ack_history.size()); at++) begin
          if (ack_history[at]) begin
            late_high = int'(at);
          end
        end
        check(late_high >= 0, "the late acknowledge did not reach the next stream");
        check(int'(rise_global) >= late_high + int'(ACK_SYNC_CYCLES) + 2, $sformatf(
              "first request at global cycle %0d, before the late acknowledge at %0d was seen low", rise_global,
              late_high));
      end
    end

    // With a timeout the done response waits until the late acknowledge has come
    // and gone, so the next stream starts with the handshake closed
    cfg = base_stream(3);
    cfg.shift_count = 4;
    cfg.records = 8;
    cfg.mode = CAPTURE_LATE;
    cfg.delay = 60;
    cfg.timeout = 200;
    cfg.window = 12;
    cfg.offset = 0;
    cfg.period_log2 = 0;
    releases_before = main_handshake.releases;
    run_stream(cfg, "done response after the late acknowledge");
    check(!main_handshake.open, "handshake open after the done response");
    check(main_handshake.releases == releases_before, "handshake released although its acknowledge came in time");

    // A late acknowledge past the timeout is released and counted before the done response
    cfg.delay = 300;
    cfg.timeout = 40;
    releases_before = main_handshake.releases;
    run_stream(cfg, "done response after a released handshake");
    check(main_handshake.releases > releases_before, "late handshake not released");
    repeat (400) @(posedge clk);
    cfg = base_stream(2);
    cfg.timeout = 40;
    run_stream(cfg, "stream after a released handshake");
  endtask

  // Drive the engine's outputs from the testbench
  task automatic script_engine(input bit enable);
    if (enable) begin
      script_done = 1'b0;
      script_paused = 1'b0;
      script_tested = '0;
      script_failed = '0;
      script_unrepairable = '0;
      force u_dut.mbist_shifter_done = script_done;
      force u_dut.mbist_shifter_paused = script_paused;
      force u_dut.mbist_tested_count = script_tested;
      force u_dut.mbist_failed_count = script_failed;
      force u_dut.mbist_unrepairable_count = script_unrepairable;
    end else begin
      release u_dut.mbist_shifter_done;
      release u_dut.mbist_shifter_paused;
      release u_dut.mbist_tested_count;
      release u_dut.mbist_failed_count;
      release u_dut.mbist_unrepairable_count;
    end
  endtask

  // One engine pulse, with counts for a done pulse
  task automatic script_pulse(input bit done, input logic [31:0] counts[3]);
    @(negedge clk);
    {script_tested, script_failed, script_unrepairable} = {counts[0], counts[1], counts[2]};
    if (done) begin
      script_done = 1'b1;
    end else begin
      script_paused = 1'b1;
    end
    @(negedge clk);
    script_done = 1'b0;
    script_paused = 1'b0;
    {script_tested, script_failed, script_unrepairable} = {$urandom(), $urandom(), $urandom()};
  endtask

  // MBIST markers against the engine: the skeleton engine, then a scripted one
  task automatic test_mbist();
    tb_packet response;
    logic [31:0] counts[3];
    logic [31:0] expected[5];
    int unsigned stream;
    int unsigned starts;
    int unsigned pauses;
    int unsigned resumes;
    int unsigned aborts;
    int unsigned dones;
    int unsigned activity_before = tile_activity;

    // Engine as built: done counts come from its own done pulse
    $display("[%0d] MBIST: setup and end against the engine as built", cycle);
    stream = 30;
    starts = mbist_starts;
    dones = mbist_dones;
    send_queue.push_back(marker_packet(MARKER_SETUP, stream, MODE_MBIST));
    send_queue.push_back(marker_packet(MARKER_END, stream));
    wait_response(RESP_DONE, response);
    check(mbist_starts == starts + 1, "MBIST setup marker did not start the engine once");
    check(mbist_dones == dones + 1, "done response without the engine's done pulse");
    expected = '{mbist_done_counts[0], 0, mbist_done_counts[1], mbist_done_counts[2], 0};
    check_done_words(response, stream, expected, "MBIST stream");
    expect_no_responses("MBIST stream");

    $display("[%0d] MBIST: pause, resume and end against the engine as built", cycle);
    stream = 31;
    dones = mbist_dones;
    send_queue.push_back(marker_packet(MARKER_SETUP, stream, MODE_MBIST));
    send_queue.push_back(marker_packet(MARKER_PAUSE, stream));
    wait_response(RESP_PAUSED, response);
    check_response_header(response, RESP_PAUSED, 0, '0, 6'(stream));
    send_queue.push_back(marker_packet(MARKER_RESUME, stream));
    send_queue.push_back(marker_packet(MARKER_END, stream));
    wait_response(RESP_DONE, response);
    check(mbist_dones == dones + 1, "done response without the engine's done pulse");
    expected = '{mbist_done_counts[0], 0, mbist_done_counts[1], mbist_done_counts[2], 0};
    check_done_words(response, stream, expected, "paused MBIST stream");
    expect_no_responses("paused MBIST stream");

    script_engine(1'b1);

    // Start, pause at a boundary, resume, end, then done
    $display("[%0d] MBIST: scripted engine paused and resumed", cycle);
    stream = 32;
    starts = mbist_starts;
    pauses = mbist_pauses;
    resumes = mbist_resumes;
    send_queue.push_back(marker_packet(MARKER_SETUP, stream, MODE_MBIST));
    wait_count(mbist_starts, starts + 1, "engine start");
    repeat ($urandom_range(5, 40)) @(posedge clk);
    send_queue.push_back(marker_packet(MARKER_PAUSE, stream));
    wait_count(mbist_pauses, pauses + 1, "engine pause");
    repeat ($urandom_range(10, 60)) @(posedge clk);
    check_no_response(RESP_PAUSED, "paused response before the engine stopped");
    model_status = {1'b0, model_status[3], 1'b0, 1'b1, 1'b0};
    reg_read_check(NODE_REG_STATUS, 1, "status while the engine stops");
    counts = '{$urandom(), $urandom(), $urandom()};
    script_pulse(1'b0, counts);
    wait_response(RESP_PAUSED, response);
    check_response_header(response, RESP_PAUSED, 0, '0, 6'(stream));
    model_status[4] = 1'b1;
    reg_read_check(NODE_REG_STATUS, 1, "status of a paused MBIST stream");
    send_queue.push_back(marker_packet(MARKER_RESUME, stream));
    wait_count(mbist_resumes, resumes + 1, "engine resume");
    model_status[4] = 1'b0;
    send_queue.push_back(marker_packet(MARKER_END, stream));
    drain_sends();
    repeat ($urandom_range(20, 80)) @(posedge clk);
    check_no_response(RESP_DONE, "done response before the engine finished");
    counts = '{$urandom_range(0, 16), $urandom_range(0, 16), $urandom_range(0, 16)};
    script_pulse(1'b1, counts);
    wait_response(RESP_DONE, response);
    expected = '{counts[0], 0, counts[1], counts[2], 0};
    check_done_words(response, stream, expected, "scripted MBIST stream");
    model_status[1] = 1'b0;
    expect_no_responses("scripted MBIST stream");

    // Abort while running: done once the engine ends its run
    $display("[%0d] MBIST: scripted engine aborted", cycle);
    stream = 33;
    aborts = mbist_aborts;
    starts = mbist_starts;
    send_queue.push_back(marker_packet(MARKER_SETUP, stream, MODE_MBIST));
    wait_count(mbist_starts, starts + 1, "engine start");
    send_queue.push_back(marker_packet(MARKER_ABORT, stream));
    wait_count(mbist_aborts, aborts + 1, "engine abort");
    repeat ($urandom_range(10, 50)) @(posedge clk);
    check_no_response(RESP_DONE, "done response before the aborted engine stopped");
    counts = '{$urandom_range(0, 16), $urandom_range(0, 16), $urandom_range(0, 16)};
    script_pulse(1'b1, counts);
    wait_response(RESP_DONE, response);
    expected = '{counts[0], 0, counts[1], counts[2], 0};
    check_done_words(response, stream, expected, "aborted MBIST stream");
    expect_no_responses("aborted MBIST stream");

    // The engine finishes instead of pausing, before the end marker
    $display("[%0d] MBIST: scripted engine finishes while a pause waits", cycle);
    stream = 34;
    starts = mbist_starts;
    pauses = mbist_pauses;
    resumes = mbist_resumes;
    send_queue.push_back(marker_packet(MARKER_SETUP, stream, MODE_MBIST));
    wait_count(mbist_starts, starts + 1, "engine start");
    send_queue.push_back(marker_packet(MARKER_PAUSE, stream));
    wait_count(mbist_pauses, pauses + 1, "engine pause");
    counts = '{$urandom_range(0, 16), $urandom_range(0, 16), $urandom_range(0, 16)};
    script_pulse(1'b1, counts);
    wait_response(RESP_PAUSED, response);
    check_response_header(response, RESP_PAUSED, 0, '0, 6'(stream));
    send_queue.push_back(marker_packet(MARKER_RESUME, stream));
    send_queue.push_back(marker_packet(MARKER_END, stream));
    wait_response(RESP_DONE, response);
    check(mbist_resumes == resumes, "resume sent to an engine that had finished");
    expected = '{counts[0], 0, counts[1], counts[2], 0};
    check_done_words(response, stream, expected, "MBIST stream finished in a pause");
    expect_no_responses("MBIST stream finished in a pause");

    // A pause after the end marker stops the engine; a finish answers it with done alone
    $display("[%0d] MBIST: pause after the end marker", cycle);
    stream = 35;
    starts = mbist_starts;
    pauses = mbist_pauses;
    send_queue.push_back(marker_packet(MARKER_SETUP, stream, MODE_MBIST));
    send_queue.push_back(marker_packet(MARKER_END, stream));
    wait_count(mbist_starts, starts + 1, "engine start");
    send_queue.push_back(marker_packet(MARKER_PAUSE, stream));
    wait_count(mbist_pauses, pauses + 1, "engine pause after the end marker");
    counts = '{$urandom_range(0, 16), $urandom_range(0, 16), $urandom_range(0, 16)};
    script_pulse(1'b1, counts);
    wait_response(RESP_DONE, response);
    expected = '{counts[0], 0, counts[1], counts[2], 0};
    check_done_words(response, stream, expected, "MBIST stream finished after its end marker");
    repeat (30) @(posedge clk);
    check_no_response(RESP_PAUSED, "paused response next to the done response");
    expect_no_responses("MBIST pause after the end marker");

    // Abort behind the end marker: the engine still gets it, and done follows its pulse
    $display("[%0d] MBIST: abort after the end marker", cycle);
    stream = 37;
    starts = mbist_starts;
    aborts = mbist_aborts;
    dones = mbist_dones;
    send_queue.push_back(marker_packet(MARKER_SETUP, stream, MODE_MBIST));
    send_queue.push_back(marker_packet(MARKER_END, stream));
    wait_count(mbist_starts, starts + 1, "engine start");
    repeat ($urandom_range(5, 40)) @(posedge clk);
    send_queue.push_back(marker_packet(MARKER_ABORT, stream));
    wait_count(mbist_aborts, aborts + 1, "engine abort after the end marker");
    repeat ($urandom_range(10, 50)) @(posedge clk);
    check_no_response(RESP_DONE, "done response before the engine ended its aborted run");
    counts = '{$urandom_range(0, 16), $urandom_range(0, 16), $urandom_range(0, 16)};
    script_pulse(1'b1, counts);
    wait_response(RESP_DONE, response);
    check(mbist_dones == dones + 1, "done response without the engine's done pulse");
    expected = '{counts[0], 0, counts[1], counts[2], 0};
    check_done_words(response, stream, expected, "MBIST stream aborted after its end marker");
    expect_no_responses("MBIST stream aborted after its end marker");

    // Abort a paused engine
    $display("[%0d] MBIST: abort of a paused engine", cycle);
    stream = 36;
    starts = mbist_starts;
    pauses = mbist_pauses;
    aborts = mbist_aborts;
    send_queue.push_back(marker_packet(MARKER_SETUP, stream, MODE_MBIST));
    wait_count(mbist_starts, starts + 1, "engine start");
    send_queue.push_back(marker_packet(MARKER_PAUSE, stream));
    wait_count(mbist_pauses, pauses + 1, "engine pause");
    counts = '{0, 0, 0};
    script_pulse(1'b0, counts);
    wait_response(RESP_PAUSED, response);
    send_queue.push_back(marker_packet(MARKER_ABORT, stream));
    wait_count(mbist_aborts, aborts + 1, "abort of a paused engine");
    counts = '{$urandom_range(0, 16), $urandom_range(0, 16), $urandom_range(0, 16)};
    script_pulse(1'b1, counts);
    wait_response(RESP_DONE, response);
    expected = '{counts[0], 0, counts[1], counts[2], 0};
    check_done_words(response, stream, expected, "aborted paused MBIST stream");
    expect_no_responses("aborted paused MBIST stream");

    script_engine(1'b0);
    check(tile_activity == activity_before, "MBIST streams raised scan enable, strobe or capture request");
  endtask

  // Send the three repair packets of a field, in a random order
  task automatic send_repair_field(input logic [REPAIR_FIELD_BITS-1:0] field, input int unsigned parts = 3);
    int unsigned offsets[3] = '{0, 7, 14};
    int unsigned sizes[3] = '{7, 7, 6};
    int unsigned order[3] = '{0, 1, 2};
    order.shuffle();
    for (int unsigned position = 0; position < parts; position++) begin
      int unsigned part = order[position];
      logic [31:0] words[$];
      words.push_back(make_header(CLASS_REPAIR, sizes[part], unicast(12'(offsets[part])), 6'($urandom_range(63))));
      for (int unsigned word = 0; word < sizes[part]; word++) begin
        words.push_back(field[(offsets[part]+word)*32+:32]);
      end
      send(words, $urandom_range(0, 10));
    end
  endtask

  // Load a field outside any stream and check the chain
  task automatic load_repair_field(input logic [REPAIR_FIELD_BITS-1:0] field, input string what);
    tb_packet response;
    send_repair_field(field);
    wait_response(RESP_REPAIR_LOADED, response);
    check_response_header(response, RESP_REPAIR_LOADED, 0, {4'd0, TILE_TYPE}, '0);
    @(posedge clk);
    check(u_tile.repair_applied == field, $sformatf("%s: repair chain contents differ from the field", what));
  endtask

  // A repair load sent while an MBIST stream is active waits for the stream's done
  // response. The run reads back and tests with the chain as it was at the setup
  // marker, so its signature is that of a run without the load.
  task automatic test_repair_during_mbist();
    localparam int unsigned FAULT_ROW = 1;
    localparam int unsigned FAILING_ROW = 5;
    localparam int unsigned ROWS = 512;
    localparam int unsigned RUN_OPERATIONS = 2 * ROWS;
    string phases[4] = '{"read-back", "memory test", "after the run", "node reset"};
    logic [REPAIR_FIELD_BITS-1:0] free_field;
    logic [REPAIR_FIELD_BITS-1:0] used_field;
    logic [31:0] expected_signature[$];
    logic [31:0] expected[5];
    fz_repair_record_t record;
    logic [31:0] values[$];

    // Memory 0 has a stuck-at-1 row: one must-repair row with every spare free
    free_field = '0;
    record = '0;
    record.row0_valid = 1'b1;
    record.row0 = 12'(FAILING_ROW);
    for (int unsigned word = 0; word < REPAIR_FIELD_WORDS; word++) begin
      expected_signature.push_back('0);
    end
    expected_signature[0] = record[31:0];
    expected_signature[1] = 32'(record[REPAIR_RECORD_BITS-1:32]);
    expected_signature.push_back(32'h0001_0001);
    expected_signature.push_back(32'h0000_0000);
    expected = '{1, 0, 1, 0, 0};

    // The held field uses every spare of memory 0, so a run that read it back
    // would find the memory unrepairable
    used_field = '0;
    record = '0;
    record.row0_valid = 1'b1;
    record.row0 = 12'd1;
    record.row1_valid = 1'b1;
    record.row1 = 12'd2;
    record.col0 = 7'd1;
    record.col1 = 7'd2;
    used_field[REPAIR_RECORD_BITS-1:0] = record;
    for (int unsigned bit_index = REPAIR_RECORD_BITS; bit_index < REPAIR_FIELD_BITS; bit_index++) begin
      used_field[bit_index] = 1'($urandom_range(1));
    end

    // Program: w0 then r0 over one memory of 512 rows of 8 bits, once no run is active
    begin
      logic [31:0] status[$];
      int unsigned waited = 0;
      do begin
        reg_read(NODE_REG_MBIST_STATUS, 1, 6'd11, status);
        waited++;
      end while (status[0][0] && (waited < 1000));
      check(!status[0][0], "MBIST engine still busy before the repair cases");
    end
    u_tile.u_sram.configure(0, 8, 0, ROWS);
    u_tile.u_sram.add_fault(0, FAULT_ROW, FAILING_ROW, 0, 0, 1'b1);
    values = '{32'h0000_0044, 32'h0000_0004};
    reg_write(NODE_REG_MARCH_BASE, values, 1);
    values = '{32'h0001_0002};
    reg_write(NODE_REG_MBIST_CONTROL, values, 1);
    values = '{32'((ROWS << 12) | 8)};
    reg_write(NODE_REG_GEOMETRY_BASE, values, 1);
    reg_read_check(NODE_REG_MARCH_BASE, 2, "program of the repair cases");
    begin
      logic [31:0] control[$];
      logic [31:0] geometry[$];
      reg_read(NODE_REG_MBIST_CONTROL, 1, 6'd12, control);
      reg_read(NODE_REG_GEOMETRY_BASE, 1, 6'd13, geometry);
      check(control[0] == 32'h0001_0002, $sformatf("MBIST control of the repair cases reads %08h", control[0]));
      check(geometry[0] == 32'((ROWS << 12) | 8), $sformatf("geometry of the repair cases reads %08h", geometry[0]));
    end

    foreach (phases[phase]) begin
      tb_packet response;
      logic [31:0] signature[$];
      int unsigned stream = 40 + phase;
      int unsigned dones = mbist_dones;
      int unsigned starts = mbist_starts;
      int unsigned updates_before;
      int unsigned shifts_before;
      longint unsigned writes_before = u_tile.u_sram.writes;

      load_repair_field(free_field, {"clear chain before ", phases[phase]});
      updates_before = u_tile.repair_update_count;
      shifts_before = repair_shifts;
      $display("[%0d] repair during MBIST: load in the %s", cycle, phases[phase]);
      send_queue.push_back(marker_packet(MARKER_SETUP, stream, MODE_MBIST));
      if (phase != 2) begin
        send_queue.push_back(marker_packet(MARKER_END, stream));
      end
      drain_sends();
      wait_count(mbist_starts, starts + 1, "engine start");
      case (phase)
        0: begin
          send_repair_field(used_field);
          drain_sends();
          check(repair_shifts - shifts_before < REPAIR_FIELD_BITS, "repair packets arrived after the read-back");
        end
        1, 3: begin
          while ((repair_shifts - shifts_before < REPAIR_FIELD_BITS) || (u_tile.u_sram.writes - writes_before < 16)) begin
            @(posedge clk);
          end
          repeat ($urandom_range(0, RUN_OPERATIONS / 2)) @(posedge clk);
          send_repair_field(used_field);
          drain_sends();
          repeat (30) @(posedge clk);
          check(mbist_dones == dones, "repair packets arrived after the run");
        end
        default: begin
          while (mbist_dones == dones) begin
            @(posedge clk);
          end
          send_repair_field(used_field);
          drain_sends();
          repeat ($urandom_range(700, 900)) @(posedge clk);
          check_no_response(RESP_REPAIR_LOADED, "load before the end marker");
          check(repair_shifts - shifts_before == REPAIR_FIELD_BITS, "chain shifted before the done response");
          send_queue.push_back(marker_packet(MARKER_END, stream));
        end
      endcase

      // A node reset drops the held load
      if (phase == 3) begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        response_queue.delete();
        model_reset();
        @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        check(u_tile.repair_applied == free_field, "reset during the run changed the chain");
        model_status = '0;
        reg_read_check(NODE_REG_STATUS, 1, "status after a reset with a held repair load");
        repeat (REPAIR_FIELD_BITS + 100) @(posedge clk);
        check(u_tile.repair_update_count == updates_before, "held repair load reached the chain after reset");
        expect_no_responses("held repair load after reset");

        // Two parts alone start nothing, because the reset cleared the progress
        send_repair_field(used_field, 2);
        repeat (REPAIR_FIELD_BITS + 100) @(posedge clk);
        check(u_tile.repair_update_count == updates_before, "repair load started without all three parts");
        expect_no_responses("two repair parts after reset");
        load_repair_field(used_field, "load after reset");
        model_status[3] = 1'b1;
        continue;
      end

      wait_response(RESP_DONE, response);
      check_done_words(response, stream, expected, $sformatf("MBIST stream with a load in the %s", phases[phase]));
      check_no_response(RESP_REPAIR_LOADED, "repair-loaded response before the done response");
      check(u_tile.repair_update_count == updates_before, "chain updated before the done response");
      check(u_tile.repair_applied == free_field, "chain changed before the done response");
      for (int unsigned first = 0; first < REPAIR_FIELD_WORDS + 2; first += PAYLOAD_WORDS) begin
        logic [31:0] part[$];
        int unsigned count = (REPAIR_FIELD_WORDS + 2 - first < PAYLOAD_WORDS) ? REPAIR_FIELD_WORDS + 2 - first :
                             PAYLOAD_WORDS;
        reg_read(NODE_REG_SIGNATURE_BASE + 8'(first), count, 6'd9, part);
        signature = {signature, part};
      end
      check(signature == expected_signature, $sformatf("signature with a load in the %s is %p, expected %p",
                                                       phases[phase], signature, expected_signature));
      wait_response(RESP_REPAIR_LOADED, response);
      check_response_header(response, RESP_REPAIR_LOADED, 0, {4'd0, TILE_TYPE}, '0);
      @(posedge clk);
      check(u_tile.repair_update_count == updates_before + 1, "held repair load not applied once");
      check(u_tile.repair_applied == used_field, "chain after the held load differs from the field");
      check(repair_shifts - shifts_before == 2 * REPAIR_FIELD_BITS, $sformatf(
            "chain shifted %0d times for the read-back and the load", repair_shifts - shifts_before));
      expect_no_responses("MBIST stream with a held repair load");
    end
    u_tile.u_sram.clear_faults(0);
  endtask

  // Reset in mid-stream and an access in the first cycle after it
  task automatic test_reset();
    stream_cfg_t cfg;
    tb_packet packets[$];
    logic [23:0] records[$];
    int unsigned pause_index;
    int unsigned pause_records;
    tb_packet paused_response;
    for (int unsigned round = 0; round < 4; round++) begin
      cfg = base_stream($urandom_range(2, 8));
      cfg.records = 300;
      cfg.pause_after = (round == 3) ? $urandom_range(1, 3) : 0;
      for (int unsigned index = 0; index < cfg.records; index++) begin
        records.push_back(24'($urandom()));
      end
      build_stream(cfg, records, packets, pause_index, pause_records);
      if (cfg.pause_after != 0) begin
        for (int unsigned index = 0; index <= pause_index; index++) begin
          send_queue.push_back(packets[index]);
        end
        wait_response(RESP_PAUSED, paused_response);
        repeat ($urandom_range(0, 30)) @(posedge clk);
        $display("[%0d] reset: in mid-pause after %0d records", cycle, pause_records);
      end else begin
        foreach (packets[index]) begin
          send_queue.push_back(packets[index]);
        end
        repeat ($urandom_range(40, 400)) @(posedge clk);
        $display("[%0d] reset: in mid-stream, round %0d", cycle, round);
      end
      #3;
      rst_n = 1'b0;
      #1;
      check((node_tile_ctl == '0) && !node_hub_flit.valid && !node_hub_ready, "node outputs active in reset");
      repeat ($urandom_range(2, 6)) @(posedge clk);
      response_queue.delete();
      records.delete();
      packets.delete();
      model_reset();
      @(posedge clk);
      rst_n <= 1'b1;
      reg_read_check(NODE_REG_ID, 7, "first access after reset");
      reg_read_check(NODE_REG_SHIFT_SLOTS, 6, "counters after reset");

      // No shifting until the next setup marker
      trace_strobes.delete();
      trace_on = 1'b1;
      repeat (100) @(posedge clk);
      trace_on = 1'b0;
      check(trace_strobes.size() == 0, "strobes after reset without a setup marker");
      expect_no_responses("reset");

      // Capture at the global phase of the reset period, without writing it
      cfg = base_stream($urandom_range(2, 16));
      cfg.keep_period = 1'b1;
      cfg.period_log2 = CAPTURE_PERIOD_RESET;
      cfg.window = (1 << CAPTURE_PERIOD_RESET) + cfg.delay + ACK_EXTRA_CYCLES + $urandom_range(0, 6);
      run_stream(cfg, "after reset with the reset capture period");
    end
  endtask

  // Top-level sequence
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    // Assert reset after time zero so that every flop sees its falling edge
    rst_n = 1'b1;
    tile_rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    tile_rst_n = 1'b0;
    trace_on = 1'b0;
    stall_percent = 0;
    body_gap_percent = 0;
    cycle = 0;
    checks = 0;
    errors = 0;
    repair_shifts = 0;
    offered_in_reset = 0;
    open_handshake_skips = 0;
    hold_cycles = 0;
    hold_release = 0;
    model_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    tile_rst_n <= 1'b1;
    @(posedge clk);

    test_registers();
    test_repair();
    test_continuity();
    test_capture();
    test_stagger();
    test_compare();
    test_lost_strobes();
    test_fill();
    test_short_patterns();
    test_abort_behind_end();
    test_protocol();
    test_pause();
    test_finished_pause();
    test_late_ack();
    test_late_ack_across_streams();
    test_harvested();
    test_mbist();
    test_repair_during_mbist();
    test_reset();
    check(offered_in_reset != 0, "no flit was offered during reset");

    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", errors, checks);
      $fatal(1, "node test failed");
    end
    $finish;
  end

endmodule
