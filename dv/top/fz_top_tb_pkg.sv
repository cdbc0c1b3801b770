// Top-level testbench classes

// Testbench code mixes int and packed fields on purpose, so widths are not linted here.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off SIDEEFFECT */

package fz_top_tb_pkg;
  import fz_pkg::*;

  // Case file steps, as written by the reference model
  localparam int unsigned CASE_MAGIC = 32'h465A4331;

  // Capture stagger period of the nodes from reset; the cases never write it
  localparam int unsigned NODE_CAPTURE_PERIOD = 2;

  // Rising edges of clk from the first one that samples rst_n high to the one at which the
  // logic leaves reset (the synchronizer's two stages and the block retiming stage)
  localparam int unsigned RESET_RELEASE_EDGES = 3;

  localparam int unsigned OP_END = 'h00;
  localparam int unsigned OP_BUILD = 'h01;
  localparam int unsigned OP_TILE_TYPES = 'h02;
  localparam int unsigned OP_EXP_EGRESS = 'h03;
  localparam int unsigned OP_EXP_CREDITS = 'h04;
  localparam int unsigned OP_EXP_SEQUENCE = 'h05;
  localparam int unsigned OP_EXP_TILE_SCAN = 'h06;
  localparam int unsigned OP_EXP_REPAIR = 'h07;
  localparam int unsigned OP_EXP_CAPTURE = 'h08;
  localparam int unsigned OP_EXP_ORDER = 'h09;
  localparam int unsigned OP_EXP_CAPTURE_ORDER = 'h0A;
  localparam int unsigned OP_CHECK_LOST = 'h0B;
  localparam int unsigned OP_NOTE = 'h0C;
  localparam int unsigned OP_CHECK_DONE_AFTER = 'h0D;
  localparam int unsigned OP_CHECK_LOAD_AFTER = 'h0E;
  localparam int unsigned OP_EXP_TILE_MODE = 'h18;
  localparam int unsigned OP_CHECK_UTILIZATION = 'h19;
  localparam int unsigned OP_EXP_TAP_CAPTURE = 'h1C;
  localparam int unsigned OP_EXP_EVENT_PATTERN = 'h1D;
  localparam int unsigned OP_CHECK_STROBES = 'h1E;
  localparam int unsigned OP_PACKET = 'h20;
  localparam int unsigned OP_IDLE = 'h21;
  localparam int unsigned OP_APB_WRITE = 'h22;
  localparam int unsigned OP_APB_READ = 'h23;
  localparam int unsigned OP_APB_POLL = 'h24;
  localparam int unsigned OP_WAIT_EVENT = 'h25;
  localparam int unsigned OP_WAIT_DRAIN = 'h26;
  localparam int unsigned OP_EGRESS_READY = 'h27;
  localparam int unsigned OP_CORE_RESET = 'h28;
  localparam int unsigned OP_ABANDON = 'h29;
  localparam int unsigned OP_APB_READ_SAVE = 'h2A;
  localparam int unsigned OP_CHECK_DROPS = 'h2B;
  localparam int unsigned OP_APB_READ_DIFF = 'h2C;
  localparam int unsigned OP_REPORT_LOST = 'h2D;
  localparam int unsigned OP_CHECK_RATE = 'h2E;
  localparam int unsigned OP_APB_READ_SUM = 'h2F;
  localparam int unsigned OP_SRAM_CONFIG = 'h30;
  localparam int unsigned OP_SRAM_FAULT = 'h31;
  localparam int unsigned OP_EXP_READBACK = 'h32;
  localparam int unsigned OP_BOOT_MEASURE = 'h33;
  localparam int unsigned OP_FUSE_LOAD = 'h34;
  localparam int unsigned OP_FUSE_WEAK = 'h35;
  localparam int unsigned OP_FUSE_STUCK = 'h36;
  localparam int unsigned OP_FUSE_COMPARE = 'h37;
  localparam int unsigned OP_FUSE_REPORT = 'h38;
  localparam int unsigned OP_FUSE_CLEAR = 'h39;
  localparam int unsigned OP_FUSE_TIMING = 'h3A;
  localparam int unsigned OP_FUSE_CUT_VALUE = 'h3B;
  localparam int unsigned OP_RESET_IN_PULSE = 'h3C;
  localparam int unsigned OP_WAIT_PULSE = 'h3D;
  localparam int unsigned OP_WATCH_BUDGET = 'h40;
  localparam int unsigned OP_MEASURE_IRQ = 'h41;
  localparam int unsigned OP_CLOCK_MODE = 'h42;
  localparam int unsigned OP_WITHHOLD = 'h43;
  localparam int unsigned OP_INJECT_REPAIR = 'h44;
  localparam int unsigned OP_MEASURE_POLL = 'h45;
  localparam int unsigned OP_TAP_RESET = 'h48;
  localparam int unsigned OP_TAP_IR = 'h49;
  localparam int unsigned OP_TAP_SCAN = 'h4A;
  localparam int unsigned OP_TAP_REG = 'h4B;
  localparam int unsigned OP_TAP_INJECT = 'h4C;
  localparam int unsigned OP_TAP_INJECT_STATUS = 'h4D;
  localparam int unsigned OP_TAP_CORE_RESET = 'h4F;

  localparam int unsigned PKT_WAIT_CREDIT = 1;
  localparam int unsigned PKT_HELD = 2;
  localparam int unsigned PKT_OPEN = 4;
  localparam int unsigned PKT_RESET_EDGE = 8;
  localparam int unsigned PKT_NO_STALL = 16;
  localparam int unsigned PKT_NO_GAP = 32;
  localparam int unsigned PKT_QUEUE = 64;
  localparam int unsigned EGRESS_MAY_DROP = 1;
  localparam int unsigned RESET_APB_FIRST = 1;
  localparam int unsigned RESET_APB_WRITE = 2;
  localparam int unsigned RESET_MID_TRAFFIC = 4;
  localparam int unsigned RESET_ACTIVE_WINDOW = 4;
  localparam int unsigned SRAM_CONFIGURE = 0;
  localparam int unsigned SRAM_ADD_FAULT = 1;
  localparam int unsigned CLOCK_CONFIGURE = 2;
  localparam int unsigned NODE_WITHHOLD = 3;
  localparam int unsigned FUSE_SET_WORD = 0;
  localparam int unsigned FUSE_SET_WEAK = 1;
  localparam int unsigned FUSE_SET_STUCK = 2;
  localparam int unsigned FUSE_BLANK = 3;
  localparam int unsigned FUSE_SET_TIMING = 4;
  localparam int unsigned FUSE_SET_CUT_VALUE = 5;
  localparam int unsigned IRQ_REPAIR_DONE = 16;
  localparam int unsigned EVENT_ADMITTED = 1;
  localparam int unsigned EVENT_PAUSED = 2;
  localparam int unsigned EVENT_RESUMED = 3;
  localparam int unsigned EVENT_DONE = 4;
  localparam int unsigned EVENT_ERROR = 5;
  localparam int unsigned EVENT_REJECTED = 6;
  localparam int unsigned ALL_TILES = 'hFFFF;
  localparam int unsigned ANY_STREAM = 'hFFFF;
  localparam int unsigned ANY_ADDRESS = 'hFFFFFFFF;
  localparam int unsigned TILE_CHECKED = 0;
  localparam int unsigned TILE_IDLE = 1;
  localparam int unsigned TILE_UNCHECKED = 2;
  localparam int unsigned TAP_RESET_TRST = 0;
  localparam int unsigned TAP_RESET_TMS = 1;
  localparam int unsigned TAP_RESET_IN_SHIFT = 2;
  localparam int unsigned TAP_RESET_FIRST_ACCESS = 'h100;
  localparam int unsigned TAP_REG_WRITE = 1;
  localparam int unsigned TAP_REG_NO_WAIT = 2;
  localparam int unsigned TAP_REG_RACE = 4;
  localparam int unsigned TAP_REG_RACE_FIRST = 8;
  localparam int unsigned TAP_REG_RACE_LAST = 16;
  localparam int unsigned TAP_INJECT_ROOM = 128;
  localparam int unsigned TAP_CORE_FALL = 0;
  localparam int unsigned TAP_CORE_RISE = 1;
  localparam int unsigned TAP_CORE_PULSE = 2;
  localparam int unsigned TAP_POLL_LIMIT = 64;

  // Check counting and messages
  class fz_log;
    static int unsigned checks = 0;
    static int unsigned errors = 0;
    static longint unsigned cycle = 0;

    static function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= 200) $display("ERROR [cycle %0d] %s", cycle, what);
      end
    endfunction

    static function void note(string what);
      $display("[cycle %0d] %s", cycle, what);
    endfunction
  endclass

  // Commands to the tile SRAM models and the fuse macro model, applied by the testbench
  // module at the next clock edge
  typedef struct {
    int unsigned op;
    int unsigned memory;
    int unsigned first;
    int unsigned second;
    int unsigned third;
    int unsigned fourth;
    int unsigned fifth;
  } fz_model_command_t;

  class fz_model_bus;
    static fz_model_command_t sram[NUM_TILES][$];
    static fz_model_command_t fuse[$];
    static logic [31:0] fuse_image[FUSE_WORDS];
    static bit fuse_present = 0;
    static bit fuse_dump_request = 0;
    static logic [31:0] repair_words[$];
    static int unsigned repair_packets = 0;

    static function void sram_command(int unsigned tile, fz_model_command_t command);
      sram[tile].push_back(command);
    endfunction

    static function bit sram_idle();
      foreach (sram[i]) if (sram[i].size() != 0) return 0;
      return 1;
    endfunction
  endclass

  // Packet words with header field access
  class fz_packet;
    logic [31:0] words[$];
    bit          may_drop;
    longint      seen_cycle;

    function int unsigned pkt_class();
      return words[0][31:29];
    endfunction

    function int unsigned length();
      return words[0][28:26];
    endfunction

    function int unsigned stream();
      return words[0][5:0];
    endfunction

    function int unsigned tx();
      return words[0][25:22];
    endfunction

    function int unsigned ty();
      return words[0][21:18];
    endfunction

    function int unsigned subtype();
      return words[0][17:14];
    endfunction

    function int unsigned aux();
      return words[0][13:6];
    endfunction

    function bit same(fz_packet other);
      if (other.words.size() != words.size()) return 0;
      foreach (words[i]) if (words[i] !== other.words[i]) return 0;
      return 1;
    endfunction

    function string image();
      string text;
      text = $sformatf("class %0d len %0d", pkt_class(), length());
      foreach (words[i]) text = {text, $sformatf(" %08h", words[i])};
      return text;
    endfunction
  endclass

  class fz_packet_list;
    fz_packet items[$];
  endclass

  // Ingress tester with credits and egress ready control
  class fz_tester;
    virtual fz_axis_if ingress;
    virtual fz_axis_if egress;
    int credits[STREAMS];
    int unsigned ready_high;
    int unsigned ready_low;
    int unsigned ready_percent;
    longint unsigned stall_cycles;

    function new(virtual fz_axis_if ingress, virtual fz_axis_if egress);
      this.ingress = ingress;
      this.egress = egress;
      foreach (credits[i]) credits[i] = 0;
      ready_high = 1;
      ready_low = 0;
      ready_percent = 0;
      stall_cycles = 0;
    endfunction

    function void idle();
      ingress.tvalid <= 1'b0;
      ingress.tlast <= 1'b0;
      ingress.tdata <= '0;
    endfunction

    // Send one packet; returns the cycle its header was taken
    task send(logic [31:0] words[$], output longint unsigned header_cycle,
              output bit header_first_cycle_ready, output int unsigned stalls);
      header_first_cycle_ready = 0;
      stalls = 0;
      header_cycle = 0;
      for (int i = 0; i < words.size(); i++) begin
        bit first_try;
        first_try = 1;
        ingress.tvalid <= 1'b1;
        ingress.tdata <= words[i];
        ingress.tlast <= (i == words.size() - 1);
        do begin
          @(posedge ingress.clk);
          if (i == 0 && first_try) header_first_cycle_ready = ingress.tready;
          if (ingress.tready !== 1'b1) stalls++;
          first_try = 0;
        end while (ingress.tready !== 1'b1);
        if (i == 0) header_cycle = fz_log::cycle;
      end
      idle();
    endtask

    // Packets queued per stream and sent as their credits come back
    fz_packet queued[$];
    bit       sending;
    bit       paused;

    task run_queue();
      forever begin
        int    pick;
        bit    blocked[int];
        pick = -1;
        if (!paused) foreach (queued[i]) begin
          int key;
          key = (queued[i].pkt_class() <= CLASS_SCAN) ? int'(queued[i].stream()) : -1;
          if (pick < 0 && !blocked.exists(key)) begin
            if (queued[i].pkt_class() == CLASS_SCAN && credits[queued[i].stream()] <= 0)
              blocked[key] = 1;
            else
              pick = i;
          end
        end
        if (pick < 0) begin
          @(posedge ingress.clk);
        end else begin
          fz_packet        packet;
          longint unsigned header_cycle;
          bit              first_ready;
          int unsigned     stalls;
          packet = queued[pick];
          queued.delete(pick);
          if (packet.pkt_class() == CLASS_SCAN) credits[packet.stream()]--;
          sending = 1;
          send(packet.words, header_cycle, first_ready, stalls);
          sending = 0;
        end
      end
    endtask

    // Stop the queue between packets and wait until the port is free
    task pause_queue();
      paused = 1;
      while (sending) @(posedge ingress.clk);
    endtask

    task wait_queue_empty();
      while (queued.size() != 0 || sending) @(posedge ingress.clk);
    endtask

    task wait_credit(int unsigned stream);
      while (credits[stream] <= 0) @(posedge ingress.clk);
    endtask

    function void set_ready(int unsigned high, int unsigned low, int unsigned percent);
      ready_high = high;
      ready_low = low;
      ready_percent = percent;
    endfunction

    // Drive egress TREADY by the current pattern
    task run_ready();
      int unsigned phase;
      phase = 0;
      forever begin
        bit ready;
        if (ready_percent != 0) begin
          ready = ($urandom_range(99) < ready_percent);
        end else if (ready_low == 0) begin
          ready = 1;
        end else begin
          ready = (phase < ready_high);
          phase = (phase + 1) % (ready_high + ready_low);
        end
        egress.tready <= ready;
        @(posedge egress.clk);
        if (egress.tvalid === 1'b1 && egress.tready !== 1'b1) stall_cycles++;
      end
    endtask
  endclass

  // APB4 driver
  class fz_apb_driver;
    virtual fz_apb_if apb;

    function new(virtual fz_apb_if apb);
      this.apb = apb;
    endfunction

    function void idle();
      apb.psel <= 1'b0;
      apb.penable <= 1'b0;
      apb.pwrite <= 1'b0;
      apb.paddr <= '0;
      apb.pwdata <= '0;
      apb.pstrb <= '0;
      apb.pprot <= '0;
    endfunction

    task access(bit write, logic [15:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                output bit slverr);
      apb.psel <= 1'b1;
      apb.penable <= 1'b0;
      apb.pwrite <= write;
      apb.paddr <= addr;
      apb.pwdata <= wdata;
      apb.pstrb <= 4'hf;
      apb.pprot <= 3'b000;
      @(posedge apb.clk);
      apb.penable <= 1'b1;
      do @(posedge apb.clk); while (apb.pready !== 1'b1);
      rdata = apb.prdata;
      slverr = apb.pslverr;
      idle();
    endtask

    task write(logic [15:0] addr, logic [31:0] wdata, output bit slverr);
      logic [31:0] unused;
      access(1'b1, addr, wdata, unused, slverr);
    endtask

    task read(logic [15:0] addr, output logic [31:0] rdata, output bit slverr);
      access(1'b0, addr, '0, rdata, slverr);
    endtask
  endclass

  // Egress scoreboard
  class fz_egress_scoreboard;
    fz_packet_list fail_lists[int];
    fz_packet      others[$];
    int unsigned   event_stream[$];
    int unsigned   event_code[$];
    longint        event_cycle[$];
    bit            event_optional[$];
    longint        seen_event[int];
    int unsigned   order_words[$];
    int unsigned   event_history[int][$];
    int unsigned   pattern_streams[$];
    int unsigned   credits_expected[STREAMS];
    int unsigned   credits_returned[STREAMS];
    int unsigned   dropped;
    int unsigned   fail_entries;
    fz_tester      tester;

    function new(fz_tester tester);
      this.tester = tester;
      clear();
    endfunction

    function void clear();
      fail_lists.delete();
      others.delete();
      event_stream.delete();
      event_code.delete();
      event_cycle.delete();
      event_optional.delete();
      order_words.delete();
      event_history.delete();
      pattern_streams.delete();
      foreach (credits_expected[i]) begin
        credits_expected[i] = 0;
        credits_returned[i] = 0;
      end
      dropped = 0;
    endfunction

    function void expect_packet(fz_packet packet);
      if (packet.pkt_class() == CLASS_RESPONSE && packet.subtype() == RESP_FAIL) begin
        int key;
        key = packet.tx() * 16 * STREAMS + packet.ty() * STREAMS + packet.stream();
        if (!fail_lists.exists(key)) fail_lists[key] = new();
        fail_lists[key].items.push_back(packet);
      end else if (packet.pkt_class() == CLASS_RESPONSE && packet.subtype() == RESP_EVENT) begin
        event_stream.push_back(packet.stream());
        event_code.push_back(packet.aux());
        event_cycle.push_back(-1);
        event_optional.push_back(packet.may_drop);
      end else begin
        others.push_back(packet);
      end
    endfunction

    function void expect_order(int unsigned first_stream, int unsigned first_event,
                               int unsigned second_stream, int unsigned second_event);
      order_words.push_back(first_stream * 256 + first_event);
      order_words.push_back(second_stream * 256 + second_event);
    endfunction

    function bit event_seen(int unsigned stream, int unsigned code);
      return seen_event.exists(stream * 256 + code);
    endfunction

    function void observe(fz_packet packet);
      bit matched;
      fz_log::check(packet.words.size() == packet.length() + 1,
                    $sformatf("egress TLAST after %0d words, header says %0d: %s",
                              packet.words.size(), packet.length() + 1, packet.image()));
      fz_log::check(packet.pkt_class() == CLASS_RESPONSE,
                    $sformatf("egress packet of class %0d: %s", packet.pkt_class(), packet.image()));
      if (packet.pkt_class() != CLASS_RESPONSE) return;
      case (packet.subtype())
        RESP_CREDIT: begin
          fz_log::check(packet.words.size() == 2 && packet.tx() == 0 && packet.ty() == 0
                        && packet.aux() == 0,
                        $sformatf("malformed tester credit: %s", packet.image()));
          if (packet.words.size() >= 2) begin
            credits_returned[packet.stream()] += packet.words[1];
            tester.credits[packet.stream()] += int'(packet.words[1]);
            fz_log::check(credits_returned[packet.stream()] <= credits_expected[packet.stream()],
                          $sformatf("stream %0d: %0d credits returned, %0d data packets sent",
                                    packet.stream(), credits_returned[packet.stream()],
                                    credits_expected[packet.stream()]));
          end
        end
        RESP_EVENT: begin
          matched = 0;
          seen_event[packet.stream() * 256 + packet.aux()] = fz_log::cycle;
          if (packet.aux() != EVENT_REJECTED) event_history[packet.stream()].push_back(packet.aux());
          foreach (event_stream[i]) begin
            if (!matched && event_cycle[i] < 0 && event_stream[i] == packet.stream()
                && event_code[i] == packet.aux()) begin
              event_cycle[i] = fz_log::cycle;
              matched = 1;
            end
          end
          fz_log::check(matched, $sformatf("unexpected stream event %0d of stream %0d",
                                           packet.aux(), packet.stream()));
          if (matched) fz_log::note($sformatf("egress: stream %0d event %0d", packet.stream(),
                                              packet.aux()));
        end
        RESP_FAIL: begin
          int key;
          key = packet.tx() * 16 * STREAMS + packet.ty() * STREAMS + packet.stream();
          matched = 0;
          fail_entries++;
          if (fail_lists.exists(key)) begin
            fz_packet_list list;
            list = fail_lists[key];
            while (!matched && list.items.size() != 0) begin
              if (list.items[0].same(packet)) begin
                matched = 1;
              end else if (list.items[0].may_drop) begin
                dropped++;
              end else begin
                break;
              end
              void'(list.items.pop_front());
            end
          end
          fz_log::check(matched, $sformatf("fail entry not expected in this order: %s",
                                           packet.image()));
        end
        default: begin
          matched = 0;
          foreach (others[i]) begin
            if (!matched && others[i].same(packet)) begin
              others.delete(i);
              matched = 1;
            end
          end
          fz_log::check(matched, $sformatf("unexpected egress packet: %s", packet.image()));
        end
      endcase
    endfunction

    function void expect_pattern(int unsigned stream);
      pattern_streams.push_back(stream);
    endfunction

    // Events of one stream: admitted, then paused and resumed in pairs, then done or error
    function void check_pattern(int unsigned stream);
      int unsigned codes[$];
      string       text;
      bit          good;
      int unsigned last;
      if (event_history.exists(stream)) codes = event_history[stream];
      text = "";
      foreach (codes[i]) text = {text, $sformatf(" %0d", codes[i])};
      fz_log::note($sformatf("stream %0d events:%s", stream, text));
      last = codes.size() - 1;
      good = codes.size() >= 2 && codes[0] == EVENT_ADMITTED
             && (codes[last] == EVENT_DONE || codes[last] == EVENT_ERROR) && (last % 2 == 1);
      for (int i = 1; good && i < last; i++)
        good = (codes[i] == ((i % 2 == 1) ? EVENT_PAUSED : EVENT_RESUMED));
      fz_log::check(good, $sformatf("stream %0d events out of order:%s", stream, text));
    endfunction

    function bit drained();
      foreach (fail_lists[key]) begin
        foreach (fail_lists[key].items[i]) if (!fail_lists[key].items[i].may_drop) return 0;
      end
      if (others.size() != 0) return 0;
      foreach (event_cycle[i]) if (event_cycle[i] < 0 && !event_optional[i]) return 0;
      foreach (credits_expected[i]) if (credits_returned[i] != credits_expected[i]) return 0;
      return 1;
    endfunction

    // Check what is left and the event order, then forget the expectations
    function void finish(bit abandon);
      foreach (fail_lists[key]) begin
        foreach (fail_lists[key].items[i]) begin
          if (fail_lists[key].items[i].may_drop) dropped++;
          else if (!abandon)
            fz_log::check(0, $sformatf("fail entry never seen: %s",
                                       fail_lists[key].items[i].image()));
        end
        fail_lists[key].items.delete();
      end
      if (!abandon) begin
        foreach (others[i])
          fz_log::check(0, $sformatf("egress packet never seen: %s", others[i].image()));
        foreach (event_cycle[i])
          if (event_cycle[i] < 0 && !event_optional[i])
            fz_log::check(0, $sformatf("stream %0d event %0d never seen", event_stream[i],
                                       event_code[i]));
        foreach (credits_expected[i])
          if (credits_returned[i] != credits_expected[i])
            fz_log::check(0, $sformatf("stream %0d: %0d credits returned for %0d data packets",
                                       i, credits_returned[i], credits_expected[i]));
        for (int i = 0; i + 1 < order_words.size(); i += 2) begin
          int unsigned first;
          int unsigned second;
          first = order_words[i];
          second = order_words[i + 1];
          fz_log::check(seen_event.exists(first) && seen_event.exists(second)
                        && seen_event[first] < seen_event[second],
                        $sformatf("stream %0d event %0d must leave before stream %0d event %0d",
                                  first / 256, first % 256, second / 256, second % 256));
        end
        foreach (pattern_streams[i]) check_pattern(pattern_streams[i]);
      end
      event_history.delete();
      pattern_streams.delete();
      others.delete();
      event_stream.delete();
      event_code.delete();
      event_cycle.delete();
      event_optional.delete();
      order_words.delete();
      seen_event.delete();
      foreach (credits_expected[i]) begin
        credits_expected[i] = 0;
        credits_returned[i] = 0;
      end
    endfunction
  endclass

  // Scan-in scan of one stream
  class fz_sequence;
    byte unsigned data[$];
    int unsigned  divisor;
    int unsigned  shift_count;
    int unsigned  window;
    longint unsigned slots;
    longint unsigned lost;
    int unsigned  tiles_done;
  endclass

  // Monitor state of one tile
  class fz_tile_state;
    int unsigned  sequence_ids[$];
    int unsigned  position;
    int unsigned  in_pattern;
    longint       last_strobe;
    longint       window_start;
    bit           window_due;
    bit           window_open;
    int           expected_offset;
    int unsigned  expected_captures;
    int unsigned  captures;
    longint       first_capture;
    bit           repair_expected;
    bit           repair_bits[$];
    int unsigned  repair_position;
    int unsigned  repair_loads;
    int unsigned  readback_expected;
    int unsigned  readback_shifts;
    int unsigned  strobe_errors;
    longint unsigned strobes;
    longint unsigned strobes_saved;
    int unsigned  mode;
    longint unsigned idle_cycles;
    longint unsigned unchecked_strobes;
    bit           shift_was_readback;
    longint       last_ack;
    longint       last_request_fall;
    longint       last_sram_access;
    longint       last_readback_shift;
    longint       load_start;
    longint       last_active;
  endclass

  // Tile-side scoreboard
  class fz_tile_scoreboard;
    fz_sequence   sequences[int];
    fz_tile_state tiles[NUM_TILES];
    int unsigned  capture_order[$];
    int unsigned  capture_errors;

    function new();
      foreach (tiles[i]) begin
        tiles[i] = new();
        tiles[i].last_active = -1;
      end
      abandon();
    endfunction

    function void abandon();
      foreach (tiles[i]) begin
        tiles[i].sequence_ids.delete();
        tiles[i].position = 0;
        tiles[i].in_pattern = 0;
        tiles[i].window_due = 0;
        tiles[i].window_open = 0;
        tiles[i].expected_offset = -1;
        tiles[i].expected_captures = 0;
        tiles[i].captures = 0;
        tiles[i].first_capture = -1;
        tiles[i].repair_expected = 0;
        tiles[i].repair_bits.delete();
        tiles[i].repair_position = 0;
        tiles[i].repair_loads = 0;
        tiles[i].readback_expected = 0;
        tiles[i].readback_shifts = 0;
        tiles[i].mode = TILE_CHECKED;
        tiles[i].last_ack = -1;
        tiles[i].last_request_fall = -1;
        tiles[i].last_sram_access = -1;
        tiles[i].last_readback_shift = -1;
        tiles[i].load_start = -1;
      end
      capture_order.delete();
    endfunction

    function void on_strobe(int unsigned tile, logic [7:0] scan_in, logic scan_enable);
      fz_tile_state state;
      fz_sequence   scan;
      longint       gap;
      longint       lost;
      state = tiles[tile];
      state.strobes++;
      fz_log::check(scan_enable === 1'b1,
                    $sformatf("tile %0d: shift strobe with scan enable low", tile));
      if (state.mode == TILE_UNCHECKED) begin
        state.unchecked_strobes++;
        return;
      end
      if (state.sequence_ids.size() == 0) begin
        state.strobe_errors++;
        fz_log::check(0, $sformatf("tile %0d: shift strobe with no record expected", tile));
        return;
      end
      scan = sequences[state.sequence_ids[0]];
      fz_log::check(scan_in === scan.data[state.position],
                    $sformatf("tile %0d record %0d: scan-in %02h, expected %02h", tile,
                              state.position, scan_in, scan.data[state.position]));

      // Count the slots left empty before this strobe
      lost = 0;
      if (state.position != 0) begin
        if (state.in_pattern == 0 && scan.window != 0) begin
          gap = longint'(fz_log::cycle) - (state.window_start + scan.window);
          if (gap > 0) lost = gap / scan.divisor;
        end else begin
          gap = longint'(fz_log::cycle) - state.last_strobe;
          fz_log::check(gap >= scan.divisor,
                        $sformatf("tile %0d: strobes %0d cycles apart at divisor %0d", tile, gap,
                                  scan.divisor));
          if (gap >= scan.divisor) lost = gap / scan.divisor - 1;
        end
      end
      scan.lost += lost;
      scan.slots += lost + 1;

      state.last_strobe = fz_log::cycle;
      state.position++;
      state.in_pattern++;
      if (state.in_pattern == scan.shift_count && scan.window != 0) begin
        state.in_pattern = 0;
        state.window_due = 1;
      end
      if (state.position == scan.data.size()) begin
        void'(state.sequence_ids.pop_front());
        state.position = 0;
        state.in_pattern = 0;
        scan.tiles_done++;
      end
    endfunction

    function void on_scan_enable_fall(int unsigned tile);
      fz_tile_state state;
      state = tiles[tile];
      if (state.window_due) begin
        state.window_due = 0;
        state.window_open = 1;
        state.window_start = fz_log::cycle;
      end
    endfunction

    function void on_capture_request(int unsigned tile, int unsigned node_cycle);
      fz_tile_state state;
      state = tiles[tile];
      if (state.mode == TILE_UNCHECKED) return;
      state.captures++;
      if (state.first_capture < 0) begin
        state.first_capture = fz_log::cycle;
        capture_order.push_back(tile);
      end
      fz_log::check(state.window_open, $sformatf("tile %0d: capture request outside a window",
                                                 tile));
      // The request rises at the first window cycle at the global phase of the offset,
      // with the capture period left at its reset value of 2 cycles
      if (state.window_open && state.expected_offset >= 0)
        fz_log::check((longint'(fz_log::cycle) - state.window_start < NODE_CAPTURE_PERIOD) &&
                      (node_cycle % NODE_CAPTURE_PERIOD == state.expected_offset % NODE_CAPTURE_PERIOD),
                      $sformatf("tile %0d: capture request %0d cycles into the window at phase %0d, offset %0d",
                                tile, longint'(fz_log::cycle) - state.window_start,
                                node_cycle % NODE_CAPTURE_PERIOD, state.expected_offset));
      state.window_open = 0;
    endfunction

    function void on_repair_shift(int unsigned tile, logic bit_in, logic bit_out);
      fz_tile_state state;
      state = tiles[tile];
      // A read-back that is due comes ahead of an expected load, which waits for the MBIST
      // stream to end
      state.shift_was_readback = !state.repair_expected
                                 || state.readback_shifts < state.readback_expected;
      if (state.shift_was_readback) begin
        state.last_readback_shift = fz_log::cycle;
        // A read-back shifts the chain round through its serial output
        if (state.readback_shifts < state.readback_expected) begin
          fz_log::check(bit_in === bit_out,
                        $sformatf("tile %0d: read-back shift %0d puts %b into the chain, its output is %b",
                                  tile, state.readback_shifts, bit_in, bit_out));
          state.readback_shifts++;
        end else begin
          fz_log::check(0, $sformatf("tile %0d: repair shift with no repair or read-back expected",
                                     tile));
        end
        return;
      end
      if (state.repair_position == 0) state.load_start = fz_log::cycle;
      if (state.repair_position < state.repair_bits.size())
        fz_log::check(bit_in === state.repair_bits[state.repair_position],
                      $sformatf("tile %0d: repair bit %0d is %b, expected %b", tile,
                                state.repair_position, bit_in,
                                state.repair_bits[state.repair_position]));
      state.repair_position++;
    endfunction

    function void on_repair_update(int unsigned tile);
      fz_tile_state state;
      state = tiles[tile];
      fz_log::check(state.repair_expected && state.repair_position == REPAIR_FIELD_BITS,
                    $sformatf("tile %0d: repair update after %0d shifts", tile,
                              state.repair_position));
      state.repair_position = 0;
      state.repair_loads++;
    endfunction

    // Handshake and SRAM times, kept across drains for the order checks
    function void on_capture_ack(int unsigned tile);
      tiles[tile].last_ack = fz_log::cycle;
    endfunction

    function void on_request_fall(int unsigned tile);
      tiles[tile].last_request_fall = fz_log::cycle;
    endfunction

    function void on_sram_access(int unsigned tile);
      tiles[tile].last_sram_access = fz_log::cycle;
    endfunction

    function void on_active(int unsigned tile);
      tiles[tile].last_active = fz_log::cycle;
    endfunction

    // Tiles that shifted, captured, tested memories or loaded their chain in recent cycles
    function int unsigned active_tiles(longint unsigned window);
      int unsigned count;
      count = 0;
      foreach (tiles[i]) begin
        if (tiles[i].last_active >= 0 && tiles[i].last_active + window >= fz_log::cycle)
          count++;
      end
      return count;
    endfunction

    // A tile held idle shows no scan enable, strobe, capture request or SRAM access
    function void on_idle_cycle(int unsigned tile, logic scan_enable, logic strobe, logic capture,
                                logic mem_read, logic mem_write);
      fz_tile_state state;
      state = tiles[tile];
      if (state.mode != TILE_IDLE) return;
      state.idle_cycles++;
      fz_log::check(scan_enable === 1'b0 && strobe === 1'b0 && capture === 1'b0
                    && mem_read === 1'b0 && mem_write === 1'b0,
                    $sformatf("tile %0d held idle: scan enable %b, strobe %b, capture %b, SRAM %b%b",
                              tile, scan_enable, strobe, capture, mem_read, mem_write));
    endfunction

    // Change a tile's mode; returns the cycles held idle or the strobes counted before it
    function longint unsigned set_mode(int unsigned tile, int unsigned mode);
      fz_tile_state    state;
      longint unsigned count;
      state = tiles[tile];
      count = (state.mode == TILE_IDLE) ? state.idle_cycles : state.unchecked_strobes;
      state.mode = mode;
      state.idle_cycles = 0;
      state.unchecked_strobes = 0;
      return count;
    endfunction

    function bit drained();
      foreach (tiles[i]) begin
        if (tiles[i].sequence_ids.size() != 0) return 0;
        if (tiles[i].captures < tiles[i].expected_captures) return 0;
        if (tiles[i].repair_expected && tiles[i].repair_loads == 0) return 0;
        if (tiles[i].readback_shifts < tiles[i].readback_expected) return 0;
      end
      return 1;
    endfunction

    function void finish_checks(int unsigned expected_order[$]);
      int unsigned seen[$];
      foreach (capture_order[i])
        foreach (expected_order[j]) if (expected_order[j] == capture_order[i]) seen.push_back(capture_order[i]);
      if (expected_order.size() != 0) begin
        bit in_order;
        in_order = (seen.size() == expected_order.size());
        foreach (seen[i]) if (in_order && seen[i] != expected_order[i]) in_order = 0;
        fz_log::check(in_order, "capture requests out of offset order");
      end
      foreach (tiles[i]) begin
        fz_tile_state state;
        state = tiles[i];
        if (state.sequence_ids.size() != 0)
          fz_log::check(0, $sformatf("tile %0d: stopped at record %0d of sequence %0d", i,
                                     state.position, state.sequence_ids[0]));
        fz_log::check(state.captures == state.expected_captures,
                      $sformatf("tile %0d: %0d capture requests, expected %0d", i,
                                state.captures, state.expected_captures));
        if (state.repair_expected)
          fz_log::check(state.repair_loads == 1,
                        $sformatf("tile %0d: repair chain loaded %0d times", i,
                                  state.repair_loads));
        fz_log::check(state.readback_shifts == state.readback_expected,
                      $sformatf("tile %0d: %0d read-back shifts of the repair chain, expected %0d",
                                i, state.readback_shifts, state.readback_expected));
        state.readback_expected = 0;
        state.readback_shifts = 0;
        state.expected_captures = 0;
        state.captures = 0;
        state.first_capture = -1;
        state.repair_expected = 0;
        state.repair_loads = 0;
        state.repair_position = 0;
      end
      capture_order.delete();
    endfunction
  endclass

  // TAP controller states, numbered as in the standard's state table
  localparam int unsigned TAP_RESET = 0;
  localparam int unsigned TAP_IDLE = 1;
  localparam int unsigned TAP_SELECT_DR = 2;
  localparam int unsigned TAP_CAPTURE_DR = 3;
  localparam int unsigned TAP_SHIFT_DR = 4;
  localparam int unsigned TAP_EXIT1_DR = 5;
  localparam int unsigned TAP_PAUSE_DR = 6;
  localparam int unsigned TAP_EXIT2_DR = 7;
  localparam int unsigned TAP_UPDATE_DR = 8;
  localparam int unsigned TAP_SELECT_IR = 9;
  localparam int unsigned TAP_CAPTURE_IR = 10;
  localparam int unsigned TAP_SHIFT_IR = 11;
  localparam int unsigned TAP_EXIT1_IR = 12;
  localparam int unsigned TAP_PAUSE_IR = 13;
  localparam int unsigned TAP_EXIT2_IR = 14;
  localparam int unsigned TAP_UPDATE_IR = 15;

  // Half period of tck in time units, and how long tms and tdi are held around the rising edge
  localparam int unsigned TCK_HALF = 10;
  localparam int unsigned TAP_HOLD = 2;

  localparam int unsigned TAP_IR_WIDTH = 4;
  localparam int unsigned TAP_IR_REG_ACCESS = 'h8;
  localparam int unsigned TAP_IR_INJECT = 'h9;
  localparam int unsigned TAP_ACCESS_WIDTH = 51;
  localparam int unsigned TAP_INJECT_WIDTH = 34;

  // TAP driver with a model of the controller state machine
  class fz_tap_driver;
    virtual fz_tap_if tap;
    int unsigned      state;
    int unsigned      edges;
    bit               scramble;
    bit               reset_seen;

    function new(virtual fz_tap_if tap);
      this.tap = tap;
      state = TAP_RESET;
      edges = 0;
      scramble = 1;
      reset_seen = 0;
      request_valid = 0;
      response_valid = 0;
    endfunction

    static function int unsigned next_state(int unsigned from, bit tms);
      case (from)
        TAP_RESET: return tms ? TAP_RESET : TAP_IDLE;
        TAP_IDLE: return tms ? TAP_SELECT_DR : TAP_IDLE;
        TAP_SELECT_DR: return tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
        TAP_CAPTURE_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
        TAP_SHIFT_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
        TAP_EXIT1_DR: return tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
        TAP_PAUSE_DR: return tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
        TAP_EXIT2_DR: return tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
        TAP_UPDATE_DR: return tms ? TAP_SELECT_DR : TAP_IDLE;
        TAP_SELECT_IR: return tms ? TAP_RESET : TAP_CAPTURE_IR;
        TAP_CAPTURE_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
        TAP_SHIFT_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
        TAP_EXIT1_IR: return tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
        TAP_PAUSE_IR: return tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
        TAP_EXIT2_IR: return tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
        default: return tms ? TAP_SELECT_DR : TAP_IDLE;
      endcase
    endfunction

    // Clock every edge of tck: a requested step, or else a parked one that stays in
    // Test-Logic-Reset, Run-Test/Idle or a pause state. tms and tdi hold their values only
    // around the rising edge, so that a falling-edge sampler reads them inverted.
    bit   request_valid;
    bit   request_tms;
    bit   request_tdi;
    bit   response_valid;
    logic response_tdo;

    task run();
      forever begin
        bit tms_value;
        bit tdi_value;
        bit requested;
        bit shifting;
        @(negedge tap.tck);
        #(TCK_HALF - TAP_HOLD);
        requested = request_valid;
        request_valid = 0;
        tms_value = requested ? request_tms : (state == TAP_RESET);
        tdi_value = requested ? request_tdi : 1'b0;
        if (tap.trst_n !== 1'b1) tms_value = 1'b1;
        if (!requested && tap.trst_n === 1'b1)
          fz_log::check(state == TAP_RESET || state == TAP_IDLE || state == TAP_PAUSE_DR
                        || state == TAP_PAUSE_IR,
                        $sformatf("TAP driver left in state %0d between steps", state));
        tap.tms = tms_value;
        tap.tdi = tdi_value;
        @(posedge tap.tck);
        if (tap.trst_n !== 1'b1) state = TAP_RESET;
        shifting = (state == TAP_SHIFT_DR) || (state == TAP_SHIFT_IR);
        fz_log::check(tap.tdo_en === shifting,
                      $sformatf("tdo_en %b in TAP state %0d", tap.tdo_en, state));
        if (!shifting)
          fz_log::check(tap.tdo === 1'b0, $sformatf("tdo %b with tdo_en low", tap.tdo));
        response_tdo = tap.tdo;
        state = (tap.trst_n !== 1'b1) ? TAP_RESET : next_state(state, tms_value);
        edges++;
        if (requested) response_valid = 1;
        #(TAP_HOLD);
        if (scramble && tap.trst_n === 1'b1) begin
          tap.tms = ~tms_value;
          tap.tdi = ~tdi_value;
        end
      end
    endtask

    task clock(bit tms_value, bit tdi_value, output logic tdo_value);
      request_tms = tms_value;
      request_tdi = tdi_value;
      response_valid = 0;
      request_valid = 1;
      wait (response_valid);
      response_valid = 0;
      tdo_value = response_tdo;
    endtask

    task step(bit tms_value);
      logic unused;
      clock(tms_value, 1'b0, unused);
    endtask

    // Hold trst_n low with tms high, then give the two edges the controller needs to leave reset
    task trst(int unsigned cycles);
      @(negedge tap.tck);
      scramble = 0;
      tap.tms = 1'b1;
      tap.trst_n = 1'b0;
      #1;
      if (reset_seen)
        fz_log::check(tap.tdo_en === 1'b0 && tap.tdo === 1'b0, "tdo or tdo_en high with trst_n low");
      repeat (cycles) @(negedge tap.tck);

      // The first reset of the run is checked after a tck edge, because the retimed TAP reset
      // holds its start value until then when the pin started low
      if (!reset_seen)
        fz_log::check(tap.tdo_en === 1'b0 && tap.tdo === 1'b0, "tdo or tdo_en high with trst_n low");
      reset_seen = 1;
      tap.trst_n = 1'b1;
      repeat (RESET_RELEASE_EDGES) step(1'b1);
      scramble = 1;
    endtask

    task tms_reset();
      repeat (5) step(1'b1);
      fz_log::check(state == TAP_RESET, "five tms-high edges did not reach Test-Logic-Reset");
    endtask

    task to_idle();
      while (state != TAP_IDLE) begin
        if (state == TAP_RESET || state == TAP_UPDATE_DR || state == TAP_UPDATE_IR
            || state == TAP_PAUSE_DR || state == TAP_PAUSE_IR)
          step(state == TAP_PAUSE_DR || state == TAP_PAUSE_IR);
        else step(1'b1);
      end
    endtask

    task idle(int unsigned cycles);
      to_idle();
      repeat (cycles) step(1'b0);
    endtask

    // Shift a register from Run-Test/Idle, least significant bit first, and stop in the
    // pause state when asked, ready for a timed update
    task shift(bit instruction, int unsigned length, logic [63:0] value, output logic [63:0] captured,
               input bit pause = 0);
      to_idle();
      step(1'b1);
      if (instruction) step(1'b1);
      step(1'b0);
      step(1'b0);
      captured = '0;
      for (int i = 0; i < length; i++) begin
        logic out;
        clock(i == length - 1, value[i], out);
        captured[i] = out;
      end
      if (pause) begin
        step(1'b0);
      end else begin
        step(1'b1);
        step(1'b0);
      end
    endtask

    // Leave the pause state so that Update-DR is entered at the next rising edge but one
    task update_from_pause();
      step(1'b1);
      step(1'b1);
      step(1'b0);
    endtask
  endclass

  // Case file interpreter
  class fz_case_runner;
    virtual fz_tb_ctl_if ctl;
    fz_tester            tester;
    fz_apb_driver        apb;
    fz_egress_scoreboard egress;
    fz_tile_scoreboard   tiles;
    logic [31:0]         words[$];
    int unsigned         pc;
    logic [31:0]         saved[int];
    int unsigned         capture_order_expected[$];
    int unsigned         lost_checks[$];
    int unsigned         max_cycles;
    int unsigned         steps;
    fz_tap_driver        tap;
    int unsigned         instruction;
    logic [63:0]         tap_expected[$];
    logic [63:0]         tap_mask[$];
    int                  core_fall_edges;
    int                  core_rise_edge;
    int unsigned         core_pulse_cycles;
    bit                  race_tap_seen;
    bit                  race_apb_seen;
    bit                  race_settled;

    function new(virtual fz_tb_ctl_if ctl, fz_tester tester, fz_apb_driver apb,
                 fz_egress_scoreboard egress, fz_tile_scoreboard tiles);
      this.ctl = ctl;
      this.tester = tester;
      this.apb = apb;
      this.egress = egress;
      this.tiles = tiles;
      max_cycles = 0;
      steps = 0;
      instruction = 1;
      core_fall_edges = -1;
      core_rise_edge = -1;
      core_pulse_cycles = 0;
    endfunction

    function logic [31:0] arg(int unsigned index);
      return words[pc + 1 + index];
    endfunction

    task wait_cycles(int unsigned cycles);
      repeat (cycles) @(posedge ctl.clk);
    endtask

    task apb_read_checked(logic [15:0] addr, output logic [31:0] rdata, output bit slverr);
      apb.read(addr, rdata, slverr);
      fz_log::note($sformatf("apb read %04h = %08h%s", addr, rdata, slverr ? " (slverr)" : ""));
    endtask

    task run_packet(int unsigned count);
      logic [31:0]     packet[$];
      logic [31:0]     flags;
      longint unsigned header_cycle;
      bit              first_ready;
      int unsigned     stalls;
      int unsigned     stream;
      flags = arg(0);
      for (int i = 1; i < count; i++) packet.push_back(arg(i));
      stream = packet[0][5:0];
      if ((flags & PKT_QUEUE) != 0) begin
        fz_packet queued;
        queued = new();
        queued.words = packet;
        if ((flags & PKT_OPEN) != 0) tester.credits[stream] = STREAM_START_CREDITS;
        tester.queued.push_back(queued);
        return;
      end
      tester.wait_queue_empty();
      if ((flags & PKT_OPEN) != 0) tester.credits[stream] = STREAM_START_CREDITS;
      if (packet[0][31:29] == CLASS_SCAN) begin
        if ((flags & PKT_WAIT_CREDIT) != 0) tester.wait_credit(stream);
        tester.credits[stream]--;
      end
      // Vary the gap between packets by seed, except where the first cycle matters
      if ((flags & (PKT_RESET_EDGE | PKT_NO_GAP)) == 0 && $urandom_range(3) == 0)
        wait_cycles($urandom_range(4, 1));
      tester.send(packet, header_cycle, first_ready, stalls);
      if ((flags & PKT_NO_STALL) != 0)
        fz_log::check(stalls == 0, $sformatf("ingress stalled %0d cycles on a packet it must drop",
                                             stalls));
      if ((flags & PKT_RESET_EDGE) != 0)
        fz_log::check(first_ready, "ingress not ready in the first cycle after reset");
      if ((flags & PKT_HELD) != 0)
        fz_log::check(egress.event_seen(flags[13:8], flags[23:16]),
                      $sformatf("packet without credit taken before stream %0d event %0d",
                                flags[13:8], flags[23:16]));
    endtask

    task wait_drain(int unsigned timeout);
      int unsigned waited;
      waited = 0;
      while (!(egress.drained() && tiles.drained() && tester.queued.size() == 0) && waited < timeout) begin
        @(posedge ctl.clk);
        waited++;
      end
      fz_log::check(waited < timeout, $sformatf("expected traffic incomplete after %0d cycles",
                                               timeout));
      // Let late or extra responses arrive before the books are closed
      wait_cycles(200);
      egress.finish(0);
      tiles.finish_checks(capture_order_expected);
      capture_order_expected.delete();
      fz_log::note("drained");
    endtask

    task core_reset(int unsigned cycles, int unsigned flags, logic [15:0] addr,
                    logic [31:0] expected);
      logic [31:0] rdata;
      bit          slverr;
      fz_log::note($sformatf("core reset for %0d cycles", cycles));
      if ((flags & RESET_MID_TRAFFIC) != 0) begin
        int unsigned active;
        active = tiles.active_tiles(RESET_ACTIVE_WINDOW);
        fz_log::note($sformatf("%0d tiles active in the last %0d cycles before the reset", active,
                               RESET_ACTIVE_WINDOW));
        fz_log::check(active >= flags[15:8],
                      $sformatf("reset meant for mid-traffic finds %0d active tiles, expected at least %0d",
                                active, flags[15:8]));
      end
      ctl.rst_n <= 1'b0;
      wait_cycles(cycles);
      ctl.rst_n <= 1'b1;
      wait_cycles(RESET_RELEASE_EDGES);
      if ((flags & (RESET_APB_FIRST | RESET_APB_WRITE)) == (RESET_APB_FIRST | RESET_APB_WRITE)) begin
        apb.write(addr, expected, slverr);
        fz_log::check(!slverr, $sformatf("first access after reset: write of %08h to %04h answered with pslverr",
                                         expected, addr));
      end else if ((flags & RESET_APB_FIRST) != 0) begin
        apb.read(addr, rdata, slverr);
        fz_log::check(!slverr && rdata === expected,
                      $sformatf("first access after reset: %04h = %08h, expected %08h", addr,
                                rdata, expected));
      end
    endtask

    // A stream event after a tile's capture handshake ended: after its last acknowledge when
    // one is due, and at least the given cycles after its last request fell
    function void check_done_after(int unsigned tile, int unsigned stream, int unsigned code,
                                   int unsigned after_fall, bit ack_due);
      fz_tile_state state;
      longint       seen;
      state = tiles.tiles[tile];
      if (!egress.event_seen(stream, code)) begin
        fz_log::check(0, $sformatf("stream %0d event %0d not seen before its order check", stream,
                                   code));
        return;
      end
      seen = egress.seen_event[stream * 256 + code];
      fz_log::note($sformatf("tile %0d: last request fell at cycle %0d, last acknowledge at %0d, stream %0d event %0d at %0d",
                             tile, state.last_request_fall, state.last_ack, stream, code, seen));
      if (ack_due)
        fz_log::check(state.last_ack >= 0 && seen > state.last_ack,
                      $sformatf("stream %0d event %0d at cycle %0d, before the acknowledge of tile %0d at %0d",
                                stream, code, seen, tile, state.last_ack));
      fz_log::check(state.last_request_fall >= 0
                    && seen >= state.last_request_fall + longint'(after_fall),
                    $sformatf("stream %0d event %0d at cycle %0d, less than %0d cycles after the request of tile %0d fell at %0d",
                              stream, code, seen, after_fall, tile, state.last_request_fall));
    endfunction

    // A held repair load starts after the tile's MBIST accesses and read-back
    function void check_load_after(int unsigned tile);
      fz_tile_state state;
      state = tiles.tiles[tile];
      fz_log::note($sformatf("tile %0d: last SRAM access at cycle %0d, last read-back shift at %0d, load from %0d",
                             tile, state.last_sram_access, state.last_readback_shift,
                             state.load_start));
      fz_log::check(state.load_start >= 0 && state.load_start > state.last_sram_access
                    && state.load_start > state.last_readback_shift,
                    $sformatf("tile %0d: repair load from cycle %0d, last SRAM access %0d, last read-back shift %0d",
                              tile, state.load_start, state.last_sram_access,
                              state.last_readback_shift));
    endfunction

    // Wait for the next fuse program pulse and check its bit address
    task wait_pulse(int unsigned bit_addr, int unsigned timeout);
      int unsigned waited;
      bit          high_q;
      waited = 0;
      high_q = (ctl.fuse_prog_pulse === 1'b1);
      while (waited < timeout) begin
        @(negedge ctl.clk);
        waited++;
        if (ctl.fuse_prog_pulse === 1'b1 && !high_q) break;
        high_q = (ctl.fuse_prog_pulse === 1'b1);
      end
      fz_log::check(ctl.fuse_prog_pulse === 1'b1 && !high_q,
                    $sformatf("no fuse program pulse within %0d cycles", timeout));
      fz_log::note($sformatf("fuse pulse on bit %0d after %0d cycles", ctl.fuse_prog_addr,
                             waited));
      fz_log::check(bit_addr == ANY_ADDRESS || ctl.fuse_prog_addr === bit_addr,
                    $sformatf("first pulse on fuse bit %0d, expected %0d", ctl.fuse_prog_addr,
                              bit_addr));
    endtask

    // Reset the core a set number of cycles into the n-th pulse on one fuse bit. The pulse is
    // sampled and the reset pulled at falling edges, after the fuse model has seen the pulse
    // high, because the model never sees a pulse that is cut before its first rising edge.
    task reset_in_pulse(int unsigned bit_addr, int unsigned count, int unsigned delay,
                        int unsigned cycles, int unsigned timeout);
      int unsigned seen;
      int unsigned waited;
      int unsigned cut_before;
      bit          high_q;
      seen = 0;
      waited = 0;
      high_q = 1'b0;
      cut_before = ctl.fuse_pulses_cut;

      // Count rising edges of the pulse on that bit
      while (seen < count && waited < timeout) begin
        @(negedge ctl.clk);
        waited++;
        if (ctl.fuse_prog_pulse === 1'b1 && !high_q && ctl.fuse_prog_addr === bit_addr) seen++;
        high_q = (ctl.fuse_prog_pulse === 1'b1);
      end
      fz_log::check(seen == count,
                    $sformatf("pulse %0d on fuse bit %0d not seen within %0d cycles", count,
                              bit_addr, timeout));

      // Reset inside the pulse, or at once when it never came so that the case goes on
      if (seen == count) begin
        repeat (delay) @(negedge ctl.clk);
        fz_log::check(ctl.fuse_prog_pulse === 1'b1 && ctl.fuse_prog_addr === bit_addr,
                      $sformatf("pulse on fuse bit %0d ended before the reset, %0d cycles in",
                                bit_addr, delay));
        fz_log::note($sformatf("core reset %0d cycles into pulse %0d on fuse word %0d bit %0d",
                               delay, count, bit_addr / 32, bit_addr % 32));
      end
      ctl.rst_n <= 1'b0;
      wait_cycles(cycles);

      // Check that the fuse model saw the pulse cut short
      if (seen == count)
        fz_log::check(ctl.fuse_pulses_cut == cut_before + 1,
                      $sformatf("fuse model counted %0d cut pulses, expected 1",
                                ctl.fuse_pulses_cut - cut_before));
      ctl.rst_n <= 1'b1;
      wait_cycles(RESET_RELEASE_EDGES);
    endtask

    // Reset the core and count the cycles from the reset pin's release to repair-done,
    // seen as the repair-done interrupt one cycle after it
    task boot_measure(int unsigned reset_cycles, int unsigned limit, int unsigned timeout);
      longint unsigned start;
      longint unsigned cycles;
      bit              slverr;
      int unsigned     waited;
      fz_log::note($sformatf("core reset for %0d cycles, repair boot measured", reset_cycles));
      ctl.rst_n <= 1'b0;
      wait_cycles(reset_cycles);
      ctl.rst_n <= 1'b1;
      @(posedge ctl.clk);
      start = fz_log::cycle;
      wait_cycles(1);
      apb.write(REG_CONTROL, 32'h1, slverr);
      fz_log::check(!slverr, "interrupt enable write after reset answered with pslverr");
      waited = 0;
      while (ctl.irq !== 1'b1 && waited < timeout) begin
        @(posedge ctl.clk);
        waited++;
      end
      cycles = fz_log::cycle - start;
      fz_log::check(ctl.irq === 1'b1, $sformatf("no repair-done interrupt within %0d cycles",
                                                timeout));
      if (ctl.irq === 1'b1) begin
        $display("repair boot: %0d cycles from reset release to repair-done (limit %0d)", cycles,
                 limit);
        fz_log::check(cycles <= limit, $sformatf("repair boot took %0d cycles, limit %0d",
                                                 cycles, limit));
      end
      apb.write(REG_IRQ_STATUS, IRQ_REPAIR_DONE, slverr);
      apb.write(REG_CONTROL, 32'h0, slverr);
    endtask

    // Poll the budget registers until enough streams have sent an event. Pausing weight is
    // read before admitted weight, so that a stream moving from admitted to pausing between
    // the reads is never counted twice. The live budget is read before and after both, and
    // the larger of the two is used, because it may fall or rise between the reads.
    task watch_budget(int unsigned stream, int unsigned code, int unsigned count,
                      int unsigned timeout);
      longint unsigned start;
      int unsigned     samples;
      int unsigned     largest;
      start = fz_log::cycle;
      samples = 0;
      largest = 0;
      while (events_seen(stream, code) < count && fz_log::cycle - start < timeout) begin
        logic [31:0] pausing;
        logic [31:0] admitted;
        logic [31:0] live_before;
        logic [31:0] live_after;
        int unsigned live;
        bit          pausing_error;
        bit          admitted_error;
        bit          before_error;
        bit          after_error;
        apb.read(REG_LIVE_BUDGET, live_before, before_error);
        apb.read(REG_PAUSING_WEIGHT, pausing, pausing_error);
        apb.read(REG_ADMITTED_WEIGHT, admitted, admitted_error);
        apb.read(REG_LIVE_BUDGET, live_after, after_error);
        live = (live_before[15:0] > live_after[15:0]) ? live_before[15:0] : live_after[15:0];
        samples++;
        if (admitted[15:0] + pausing[15:0] > largest) largest = admitted[15:0] + pausing[15:0];
        fz_log::check(!pausing_error && !admitted_error && !before_error && !after_error
                      && admitted[15:0] + pausing[15:0] <= live,
                      $sformatf("budget poll: admitted %0d + pausing %0d over live budget %0d",
                                admitted[15:0], pausing[15:0], live));
      end
      fz_log::check(events_seen(stream, code) >= count,
                    $sformatf("%0d of %0d events %0d seen in %0d cycles", events_seen(stream, code),
                              count, code, timeout));
      fz_log::note($sformatf("budget polls: %0d samples over %0d cycles, largest admitted + pausing %0d",
                             samples, fz_log::cycle - start, largest));
    endtask

    // Write a register and count the cycles to the interrupt it causes. The count starts at
    // the setup edge of the write, where the register file samples it, and ends at the first
    // edge that sees irq high, so it includes the interrupt's own latency. With flits_per_entry
    // not zero the bound grows by that many cycles for every fail entry that left egress in
    // the window or was dropped in it (the drop register read before and after).
    task measure_irq(logic [15:0] addr, logic [31:0] data, int unsigned bound,
                     int unsigned timeout, logic [31:0] expected_cause,
                     int unsigned flits_per_entry, logic [15:0] drop_addr);
      longint unsigned start;
      longint unsigned cycles;
      logic [31:0]     cause;
      logic [31:0]     drops_before;
      logic [31:0]     drops_after;
      bit              slverr;
      int unsigned     waited;
      int unsigned     entries_before;
      int unsigned     entries;
      int unsigned     drops;
      int unsigned     backlog;

      // Clear every cause and enable the pin
      apb.write(REG_IRQ_STATUS, 32'hffff_ffff, slverr);
      apb.write(REG_CONTROL, 32'h1, slverr);
      drops_before = 0;
      if (flits_per_entry != 0) begin
        apb_read_checked(drop_addr, drops_before, slverr);
        fz_log::check(!slverr, $sformatf("apb read %04h answered with pslverr", drop_addr));
      end
      wait_cycles(2);
      fz_log::check(ctl.irq === 1'b0, "interrupt high before the measured write");

      // Write and wait for the pin
      entries_before = egress.fail_entries;
      apb.write(addr, data, slverr);
      fz_log::check(!slverr, $sformatf("apb write %04h answered with pslverr", addr));
      start = fz_log::cycle - 1;
      waited = 0;
      while (ctl.irq !== 1'b1 && waited < timeout) begin
        @(posedge ctl.clk);
        waited++;
      end
      cycles = fz_log::cycle - start;
      entries = egress.fail_entries - entries_before;

      // Count the response backlog of the window
      drops = 0;
      if (flits_per_entry != 0) begin
        apb_read_checked(drop_addr, drops_after, slverr);
        fz_log::check(!slverr, $sformatf("apb read %04h answered with pslverr", drop_addr));
        drops = drops_after - drops_before;
      end
      backlog = flits_per_entry * (entries + drops);
      fz_log::check(ctl.irq === 1'b1, $sformatf("no interrupt within %0d cycles of the write of %04h",
                                                timeout, addr));
      if (ctl.irq === 1'b1) begin
        $display("interrupt after write: %0d cycles from the write of %08h to %04h to irq (bound %0d = %0d + backlog %0d, %0d fail entries at egress and %0d dropped)",
                 cycles, data, addr, bound + backlog, bound, backlog, entries, drops);
        fz_log::check(cycles <= bound + backlog,
                      $sformatf("interrupt %0d cycles after the write, bound %0d", cycles,
                                bound + backlog));
      end

      // Check that only the expected cause raised it
      apb_read_checked(REG_IRQ_STATUS, cause, slverr);
      fz_log::check(!slverr && cause === expected_cause,
                    $sformatf("interrupt causes %08h, expected %08h", cause, expected_cause));
      apb.write(REG_IRQ_STATUS, 32'hffff_ffff, slverr);
      apb.write(REG_CONTROL, 32'h0, slverr);
    endtask

    // Write a register and count the cycles until a polled register reaches a value, from the
    // setup edge of the write to the end of the read that sees it. The count runs up to one
    // read later than the change. With a stream named, the event must have left egress since
    // the write, no earlier than the floor.
    task measure_poll(logic [15:0] addr, logic [31:0] data, logic [15:0] poll_addr,
                      logic [31:0] mask, logic [31:0] value, int unsigned bound,
                      int unsigned timeout, int unsigned stream, int unsigned code,
                      int unsigned floor);
      longint unsigned start;
      longint unsigned cycles;
      logic [31:0]     rdata;
      bit              slverr;
      bit              reached;
      int              key;

      // Write and poll
      apb.write(addr, data, slverr);
      fz_log::check(!slverr, $sformatf("apb write %04h answered with pslverr", addr));
      start = fz_log::cycle - 1;
      do begin
        apb.read(poll_addr, rdata, slverr);
        reached = !slverr && ((rdata & mask) === value);
      end while (!reached && fz_log::cycle - start < timeout);
      cycles = fz_log::cycle - start;
      fz_log::check(reached, $sformatf("apb %04h never reached %08h under mask %08h within %0d cycles of the write of %04h (last %08h)",
                                       poll_addr, value, mask, timeout, addr, rdata));
      if (reached) begin
        $display("poll after write: %0d cycles from the write of %08h to %04h to %04h reading %08h (bound %0d)",
                 cycles, data, addr, poll_addr, rdata, bound);
        fz_log::check(cycles <= bound, $sformatf("apb %04h reached %08h %0d cycles after the write, bound %0d",
                                                 poll_addr, value, cycles, bound));
      end

      // Time of the named event
      if (stream != ANY_STREAM) begin
        key = stream * 256 + code;
        fz_log::check(egress.seen_event.exists(key) && egress.seen_event[key] >= longint'(start),
                      $sformatf("stream %0d event %0d not seen between the write and the poll", stream,
                                code));
        if (egress.seen_event.exists(key) && egress.seen_event[key] >= longint'(start)) begin
          $display("event after write: stream %0d event %0d left egress %0d cycles after the write (floor %0d)",
                   stream, code, egress.seen_event[key] - longint'(start), floor);
          fz_log::check(egress.seen_event[key] - longint'(start) >= longint'(floor),
                        $sformatf("stream %0d event %0d %0d cycles after the write, floor %0d", stream,
                                  code, egress.seen_event[key] - longint'(start), floor));
        end
      end
    endtask

    // Read a count and the cycles it took, and check one count per cycle plus a fixed slack
    task check_rate(logic [15:0] count_addr, logic [15:0] cycles_addr, int unsigned expected,
                    int unsigned slack);
      logic [31:0] count;
      logic [31:0] cycles;
      bit          count_error;
      bit          cycles_error;
      apb_read_checked(count_addr, count, count_error);
      apb_read_checked(cycles_addr, cycles, cycles_error);
      fz_log::check(!count_error && count === expected,
                    $sformatf("apb read %04h = %0d, expected %0d", count_addr, count, expected));
      if (!cycles_error && cycles != 0)
        $display("rate: %0d in %0d cycles, %0d.%03d per cycle (%04h over %04h, slack %0d)", count,
                 cycles, count / cycles, longint'(count % cycles) * 1000 / cycles, count_addr,
                 cycles_addr, slack);
      fz_log::check(!cycles_error && cycles >= count && cycles <= count + slack,
                    $sformatf("%0d cycles for %0d, expected %0d to %0d", cycles, count, count,
                              count + slack));
    endtask

    function int unsigned events_seen(int unsigned stream, int unsigned code);
      int unsigned seen;
      seen = 0;
      for (int s = 0; s < STREAMS; s++)
        if ((stream == ANY_STREAM || stream == s) && egress.event_seen(s, code)) seen++;
      return seen;
    endfunction

    // Average admitted weight over an interval from saved cycle and accumulator reads
    function void check_utilization(int unsigned cycle_start, int unsigned acc_start,
                                    int unsigned cycle_end, int unsigned acc_end,
                                    int unsigned budget, int unsigned floor_permille);
      longint unsigned cycles;
      longint unsigned weight;
      longint unsigned permille;
      if (!(saved.exists(cycle_start) && saved.exists(acc_start) && saved.exists(cycle_end)
            && saved.exists(acc_end))) begin
        fz_log::check(0, "utilization check against values never saved");
        return;
      end
      cycles = saved[cycle_end] - saved[cycle_start];
      weight = saved[acc_end] - saved[acc_start];
      permille = (cycles == 0 || budget == 0) ? 0 : weight * 1000 / (cycles * budget);
      $display("power utilization: %0d.%0d%% of a budget of %0d over %0d cycles (floor %0d.%0d%%)",
               permille / 10, permille % 10, budget, cycles, floor_permille / 10,
               floor_permille % 10);
      fz_log::check(cycles != 0 && permille >= floor_permille,
                    $sformatf("average admitted weight %0d.%0d%% of the budget, floor %0d.%0d%%",
                              permille / 10, permille % 10, floor_permille / 10,
                              floor_permille % 10));
    endfunction

    function bit fuse_ready();
      fz_log::check(fz_model_bus::fuse_present, "no fuse macro model on the fuse ports");
      return fz_model_bus::fuse_present;
    endfunction

    // Load words, weak or stuck bits into the fuse macro model, or blank it
    task fuse_setup(int unsigned op, int unsigned count);
      if (!fuse_ready()) return;
      if (op == OP_FUSE_CLEAR) begin
        fz_model_command_t command;
        command.op = FUSE_BLANK;
        fz_model_bus::fuse.push_back(command);
      end else if (op == OP_FUSE_TIMING) begin
        fz_model_command_t command;
        command.op = FUSE_SET_TIMING;
        command.first = arg(0);
        command.second = arg(1);
        fz_model_bus::fuse.push_back(command);
      end else if (op == OP_FUSE_CUT_VALUE) begin
        fz_model_command_t command;
        command.op = FUSE_SET_CUT_VALUE;
        command.first = arg(0);
        fz_model_bus::fuse.push_back(command);
      end else if (op == OP_FUSE_LOAD) begin
        for (int i = 1; i < count; i++) begin
          fz_model_command_t command;
          command.op = FUSE_SET_WORD;
          command.first = arg(0) + i - 1;
          command.second = arg(i);
          fz_model_bus::fuse.push_back(command);
        end
      end else begin
        for (int i = 0; i < count; i++) begin
          fz_model_command_t command;
          command.op = (op == OP_FUSE_WEAK) ? FUSE_SET_WEAK : FUSE_SET_STUCK;
          command.first = arg(i);
          command.second = 1;
          fz_model_bus::fuse.push_back(command);
        end
      end
      while (fz_model_bus::fuse.size() != 0) @(posedge ctl.clk);
    endtask

    task fuse_dump();
      fz_model_bus::fuse_dump_request = 1;
      while (fz_model_bus::fuse_dump_request) @(posedge ctl.clk);
    endtask

    // Compare the programmed array with the model's image, word by word
    task fuse_compare(int unsigned count);
      int unsigned differing;
      if (!fuse_ready()) return;
      fuse_dump();
      differing = 0;
      for (int i = 2; i < count; i++) begin
        int unsigned address;
        address = arg(0) + i - 2;
        if (fz_model_bus::fuse_image[address] !== arg(i)) begin
          differing++;
          if (differing <= 8)
            fz_log::note($sformatf("fuse word %0d is %08h, expected %08h", address,
                                   fz_model_bus::fuse_image[address], arg(i)));
        end
      end
      fz_log::check(differing == 0 && count - 2 == arg(1),
                    $sformatf("%0d of %0d fuse words differ from the model's image", differing,
                              arg(1)));
      fz_log::note($sformatf("fuse words %0d to %0d compared", arg(0), arg(0) + arg(1) - 1));
    endtask

    // Walk the session headers of the programmed array and report its size
    task fuse_report(int unsigned limit_bits);
      int unsigned address;
      int unsigned sessions;
      if (!fuse_ready()) return;
      fuse_dump();
      address = 0;
      sessions = 0;
      while (address < FUSE_WORDS && fz_model_bus::fuse_image[address][31:24] == FUSE_MARKER
             && fz_model_bus::fuse_image[address][FUSE_LENGTH_W:1] != 0) begin
        address += fz_model_bus::fuse_image[address][FUSE_LENGTH_W:1];
        sessions++;
      end
      $display("fuse image: %0d bits in %0d sessions (limit %0d)", address * 32, sessions,
               limit_bits);
      fz_log::check(sessions != 0 && address * 32 <= limit_bits,
                    $sformatf("fuse image of %0d bits in %0d sessions, limit %0d", address * 32,
                              sessions, limit_bits));
    endtask

    // TAP steps

    task tap_instruction(int unsigned code);
      logic [63:0] captured;
      if (instruction == code) return;
      tap.shift(1, TAP_IR_WIDTH, code, captured);
      fz_log::check(captured[1:0] == 2'b01, $sformatf("IR captured %b", captured[3:0]));
      instruction = code;
    endtask

    // Shift a data register; a core reset armed by the case falls that many edges in
    task tap_scan(int unsigned length, logic [63:0] value, output logic [63:0] captured,
                  input bit pause = 0);
      if (core_fall_edges >= 0) begin
        int          edges;
        int unsigned pulse;
        edges = core_fall_edges;
        pulse = core_pulse_cycles;
        core_fall_edges = -1;
        core_pulse_cycles = 0;
        fork
          begin
            repeat (edges) @(posedge tap.tap.tck);
            @(negedge tap.tap.tck);
            ctl.rst_n <= 1'b0;
            fz_log::note($sformatf("core reset falls %0d tck edges into a TAP scan", edges));

            // Release a pulse after its clk cycles, while the scan goes on
            if (pulse > 0) begin
              repeat (pulse) @(posedge ctl.clk);
              ctl.rst_n <= 1'b1;
              fz_log::note($sformatf("core reset rises after %0d cycles", pulse));
            end
          end
        join_none
      end
      tap.shift(0, length, value, captured, pause);
    endtask

    // A first access (mode bit 8) reads an APB register and offers a packet on AXI4-Stream,
    // both in the first clk cycle after the TAP logic leaves reset. The packet follows the
    // expected read value in the step's arguments.
    task tap_reset(int unsigned mode, int unsigned cycles, int unsigned bits,
                   int unsigned count = 3);
      bit first_access;
      first_access = (mode & TAP_RESET_FIRST_ACCESS) != 0;
      mode = mode & 'hff;
      if (first_access) tester.pause_queue();
      if (mode == TAP_RESET_TMS) begin
        tap.tms_reset();
      end else begin
        if (mode == TAP_RESET_IN_SHIFT) begin
          tap.to_idle();
          tap.step(1'b1);
          tap.step(1'b0);
          tap.step(1'b0);
          repeat (bits) tap.step(1'b0);
        end
        tap.trst(cycles);
      end
      instruction = 1;
      if (first_access) first_access_after_tap_reset(count);
      fz_log::note($sformatf("TAP reset by %s", mode == TAP_RESET_TMS ? "tms" : "trst_n"));
    endtask

    // Run both accesses from the edge at which the TAP controller left reset
    task first_access_after_tap_reset(int unsigned count);
      logic [31:0]     packet[$];
      logic [31:0]     rdata;
      bit              slverr;
      longint unsigned header_cycle;
      bit              first_ready;
      int unsigned     stalls;
      longint unsigned release_cycle;
      for (int i = 5; i < count; i++) packet.push_back(arg(i));
      release_cycle = fz_log::cycle;
      fork
        apb.read(arg(3), rdata, slverr);
        tester.send(packet, header_cycle, first_ready, stalls);
      join
      fz_log::check(!slverr && rdata === arg(4),
                    $sformatf("first APB access after trst_n: %04h = %08h, expected %08h",
                              arg(3), rdata, arg(4)));
      fz_log::check(first_ready, "ingress not ready in the first cycle after trst_n");
      fz_log::note($sformatf("first accesses after trst_n from cycle %0d: apb read %04h = %08h, header %s",
                             release_cycle, arg(3), rdata,
                             first_ready ? "taken at the first edge" : "stalled"));
      tester.paused = 0;
    endtask

    task tap_status(output logic [63:0] captured);
      tap_instruction(TAP_IR_INJECT);
      tap_scan(TAP_INJECT_WIDTH, '0, captured);
    endtask

    // Register access: start it, then poll the busy bit
    task tap_register(int unsigned flags, logic [15:0] addr, logic [31:0] data,
                      logic [31:0] expected, logic [31:0] mask, bit error, logic [31:0] apb_data);
      logic [63:0] request;
      logic [63:0] captured;
      int unsigned polls;
      bit          write;
      write = (flags & TAP_REG_WRITE) != 0;
      tap_instruction(TAP_IR_REG_ACCESS);
      request = {13'd0, 1'b1, write, addr, data};
      if (core_rise_edge >= 2 || (flags & TAP_REG_RACE) != 0) begin
        tap_scan(TAP_ACCESS_WIDTH, request, captured, 1);
        if (core_rise_edge >= 2) begin
          // Release the core at a falling edge of tck and enter Update-DR at the chosen edge
          @(negedge tap.tap.tck);
          ctl.rst_n <= 1'b1;
          fz_log::note($sformatf("core reset rises, TAP update at rising edge %0d",
                                 core_rise_edge));
          #1;
          repeat (core_rise_edge - 2) tap.step(1'b0);
          core_rise_edge = -1;
          tap.update_from_pause();
        end else begin
          fork
            tap.update_from_pause();
            begin
              logic [31:0] unused;
              bit          apb_error;
              @(posedge tap.tap.tck);
              @(posedge tap.tap.tck);
              repeat (flags[15:8]) @(posedge ctl.clk);
              apb.write(addr, apb_data, apb_error);
              fz_log::check(!apb_error, "apb write racing the TAP answered with pslverr");
            end
          join
        end
      end else begin
        tap_scan(TAP_ACCESS_WIDTH, request, captured);
      end
      if ((flags & TAP_REG_NO_WAIT) != 0) return;

      polls = 0;
      do begin
        tap.idle(4);
        tap_scan(TAP_ACCESS_WIDTH, '0, captured);
        polls++;
      end while (captured[49] === 1'b1 && polls < TAP_POLL_LIMIT);
      fz_log::note($sformatf("tap %s %04h: %013h after %0d polls", write ? "write" : "read", addr,
                             captured[50:0], polls));
      fz_log::check(captured[49] === 1'b0, $sformatf("TAP access %04h busy after %0d polls",
                                                     addr, polls));
      fz_log::check(captured[50] === error,
                    $sformatf("TAP access %04h error %b, expected %b", addr, captured[50], error));
      fz_log::check(captured[48] === write && captured[47:32] === addr,
                    $sformatf("TAP access captured write %b address %04h", captured[48],
                              captured[47:32]));
      if (error || write)
        fz_log::check(captured[31:0] === 32'd0,
                      $sformatf("TAP access %04h read data %08h after a write or an error", addr,
                                captured[31:0]));
      else
        fz_log::check((captured[31:0] & mask) === (expected & mask),
                      $sformatf("TAP read %04h = %08h, expected %08h mask %08h", addr,
                                captured[31:0], expected, mask));

      // Racing writes end with one of the two values, and a later APB start never loses to
      // the TAP once it has won
      if ((flags & TAP_REG_RACE) != 0) begin
        logic [31:0] final_value;
        bit          apb_error;
        if ((flags & TAP_REG_RACE_FIRST) != 0) begin
          race_tap_seen = 0;
          race_apb_seen = 0;
        end
        apb.read(addr, final_value, apb_error);
        fz_log::note($sformatf("race at APB offset %0d: %04h = %08h", flags[15:8], addr,
                               final_value));
        fz_log::check(!apb_error && (final_value === data || final_value === apb_data),
                      $sformatf("racing writes left %08h, expected %08h or %08h", final_value,
                                data, apb_data));
        if (final_value === data) begin
          fz_log::check(!race_apb_seen, "TAP write won after an earlier APB start had won");
          race_tap_seen = 1;
        end else begin
          race_apb_seen = 1;
        end
        if ((flags & TAP_REG_RACE_LAST) != 0)
          fz_log::check(race_tap_seen && race_apb_seen,
                        "the race sweep never crossed the cycle where both arrive together");
      end
    endtask

    // Send a packet through the TAP, one word per scan
    task tap_inject(int unsigned count);
      logic [31:0] flags;
      logic [31:0] packet[$];
      int unsigned stream;
      int unsigned pushed;
      flags = arg(0);
      for (int i = 1; i < count; i++) packet.push_back(arg(i));
      stream = packet[0][5:0];
      pushed = (flags[31:24] == 0) ? packet.size() : flags[31:24];
      tap_instruction(TAP_IR_INJECT);
      if ((flags & PKT_OPEN) != 0) tester.credits[stream] = STREAM_START_CREDITS;
      if (packet[0][31:29] == CLASS_SCAN) begin
        if ((flags & PKT_WAIT_CREDIT) != 0)
          while (tester.credits[stream] <= 0) @(posedge ctl.clk);
        tester.credits[stream]--;
      end
      for (int i = 0; i < pushed; i++) begin
        logic [63:0] captured;
        tap_scan(TAP_INJECT_WIDTH, {30'd0, 1'b1, i == packet.size() - 1, packet[i]}, captured);
        if ((flags & TAP_INJECT_ROOM) != 0)
          fz_log::check(captured[7:0] != 0 && captured[33] === 1'b0,
                        $sformatf("TAP injection status %09h before word %0d", captured[33:0], i));
      end
    endtask

    task tap_inject_status(logic [15:0] dropped, bit open, bit discarding, logic [7:0] free,
                           logic [7:0] free_mask);
      logic [63:0] captured;
      tap_status(captured);
      fz_log::note($sformatf("TAP injection status %09h", captured[33:0]));
      fz_log::check(captured[31:16] === dropped && captured[32] === open
                    && captured[33] === discarding && captured[15:8] === 8'd0
                    && (captured[7:0] & free_mask) === (free & free_mask),
                    $sformatf("TAP injection status %09h, expected dropped %0d open %b discarding %b free %0d mask %02h",
                              captured[33:0], dropped, open, discarding, free, free_mask));
    endtask

    task run();
      bit done;
      done = 0;
      pc = 0;
      fz_log::check(words.size() > 0 && words[0] == CASE_MAGIC, "case file has no magic word");
      if (words.size() == 0 || words[0] != CASE_MAGIC) return;
      pc = 1;
      while (!done) begin
        int unsigned op;
        int unsigned count;
        logic [31:0] rdata;
        bit          slverr;
        if (pc >= words.size() || $isunknown(words[pc])) begin
          fz_log::check(0, "case file ends without an end step");
          return;
        end
        op = words[pc][31:24];
        count = words[pc][23:0];
        steps++;
        case (op)
          OP_END: done = 1;
          OP_BUILD: begin
            fz_log::check(arg(0) == (IS_SMALL ? 1 : 0) && arg(1) == NUM_TILES,
                          "case file written for the other build");
            max_cycles = arg(2);
          end
          OP_TILE_TYPES: for (int i = 0; i < NUM_TILES; i++) ctl.tile_type[i] = arg(i);
          OP_EXP_EGRESS: begin
            fz_packet packet;
            packet = new();
            packet.may_drop = arg(0) & EGRESS_MAY_DROP;
            for (int i = 1; i < count; i++) packet.words.push_back(arg(i));
            egress.expect_packet(packet);
          end
          OP_EXP_CREDITS: egress.credits_expected[arg(0)] += arg(1);
          OP_EXP_SEQUENCE: begin
            fz_sequence scan;
            scan = new();
            scan.divisor = arg(2);
            scan.shift_count = arg(3);
            scan.window = arg(4);
            for (int i = 0; i < arg(1); i++) scan.data.push_back(arg(5 + i / 4) >> (8 * (i % 4)));
            tiles.sequences[arg(0)] = scan;
          end
          OP_EXP_TILE_SCAN: begin
            if (arg(0) == ALL_TILES) begin
              for (int t = 0; t < NUM_TILES; t++)
                for (int i = 1; i < count; i++) tiles.tiles[t].sequence_ids.push_back(arg(i));
            end else begin
              for (int i = 1; i < count; i++) tiles.tiles[arg(0)].sequence_ids.push_back(arg(i));
            end
          end
          OP_EXP_REPAIR: begin
            for (int t = 0; t < NUM_TILES; t++) begin
              if (arg(0) == ALL_TILES || arg(0) == t) begin
                tiles.tiles[t].repair_expected = 1;
                tiles.tiles[t].repair_bits.delete();
                for (int b = 0; b < REPAIR_FIELD_BITS; b++)
                  tiles.tiles[t].repair_bits.push_back(arg(1 + b / 32) >> (b % 32));
              end
            end
          end
          OP_EXP_CAPTURE: begin
            tiles.tiles[arg(0)].expected_offset = arg(1);
            tiles.tiles[arg(0)].expected_captures += arg(2);
          end
          OP_EXP_ORDER: egress.expect_order(arg(0), arg(1), arg(2), arg(3));
          OP_EXP_EVENT_PATTERN: for (int i = 0; i < count; i++) egress.expect_pattern(arg(i));
          OP_CHECK_STROBES: begin
            for (int t = 0; t < NUM_TILES; t++) begin
              if (arg(0) == ALL_TILES || arg(0) == t) begin
                if (arg(1) != 0) begin
                  tiles.tiles[t].strobes_saved = tiles.tiles[t].strobes;
                end else begin
                  fz_log::check(tiles.tiles[t].strobes == tiles.tiles[t].strobes_saved,
                                $sformatf("tile %0d: %0d shift strobes while it must stand still",
                                          t, tiles.tiles[t].strobes - tiles.tiles[t].strobes_saved));
                end
              end
            end
            fz_log::note($sformatf("tile strobes %s", arg(1) != 0 ? "saved" : "checked"));
          end
          OP_EXP_CAPTURE_ORDER: for (int i = 0; i < count; i++) capture_order_expected.push_back(arg(i));
          OP_CHECK_LOST: begin
            fz_sequence scan;
            if (!tiles.sequences.exists(arg(0))) begin
              fz_log::check(0, $sformatf("lost strobe check of unknown sequence %0d", arg(0)));
            end else begin
              scan = tiles.sequences[arg(0)];
              fz_log::note($sformatf("lost strobes, sequence %0d at divisor %0d: %0d of %0d slots (%0d ppm) over %0d tiles",
                                     arg(0), scan.divisor, scan.lost, scan.slots,
                                     scan.slots == 0 ? 0 : scan.lost * 1000000 / scan.slots,
                                     scan.tiles_done));
              fz_log::check(scan.slots != 0 && scan.lost * 1000000 < arg(1) * scan.slots,
                            $sformatf("lost strobe target of %0d ppm missed", arg(1)));
            end
          end
          OP_NOTE: fz_log::note($sformatf("step %0d", arg(0)));
          OP_CHECK_DONE_AFTER: check_done_after(arg(0), arg(1), arg(2), arg(3), arg(4));
          OP_CHECK_LOAD_AFTER: check_load_after(arg(0));
          OP_CLOCK_MODE, OP_WITHHOLD: begin
            fz_model_command_t command;
            command.op = (op == OP_CLOCK_MODE) ? CLOCK_CONFIGURE : NODE_WITHHOLD;
            command.first = arg(1);
            command.second = (count > 2) ? arg(2) : 0;
            for (int t = 0; t < NUM_TILES; t++)
              if (arg(0) == ALL_TILES || arg(0) == t) fz_model_bus::sram_command(t, command);
            while (!fz_model_bus::sram_idle()) @(posedge ctl.clk);
          end
          OP_INJECT_REPAIR: begin
            for (int i = 0; i < count; i++) fz_model_bus::repair_words.push_back(arg(i));
            fz_model_bus::repair_packets++;
            while (fz_model_bus::repair_packets != 0) @(posedge ctl.clk);
          end
          OP_EXP_TILE_MODE: begin
            longint unsigned total;
            total = 0;
            for (int t = 0; t < NUM_TILES; t++)
              if (arg(0) == ALL_TILES || arg(0) == t) total += tiles.set_mode(t, arg(1));
            fz_log::note($sformatf("tile monitor mode %0d, %0d idle cycles or strobes before it",
                                   arg(1), total));
          end
          OP_CHECK_UTILIZATION: check_utilization(arg(0), arg(1), arg(2), arg(3), arg(4), arg(5));
          OP_WATCH_BUDGET: watch_budget(arg(0), arg(1), arg(2), arg(3));
          OP_MEASURE_IRQ: measure_irq(arg(0), arg(1), arg(2), arg(3), arg(4), arg(5), arg(6));
          OP_MEASURE_POLL: measure_poll(arg(0), arg(1), arg(2), arg(3), arg(4), arg(5), arg(6), arg(7),
                                        arg(8), arg(9));
          OP_CHECK_RATE: check_rate(arg(0), arg(1), arg(2), arg(3));
          OP_PACKET: run_packet(count);
          OP_IDLE: wait_cycles(arg(0));
          OP_APB_WRITE: begin
            apb.write(arg(0), arg(1), slverr);
            fz_log::check(!slverr, $sformatf("apb write %04h answered with pslverr", arg(0)));
          end
          OP_APB_READ: begin
            apb_read_checked(arg(0), rdata, slverr);
            fz_log::check(slverr == arg(3)[0] && (slverr || (rdata & arg(2)) === (arg(1) & arg(2))),
                          $sformatf("apb read %04h = %08h slverr %0d, expected %08h mask %08h slverr %0d",
                                    arg(0), rdata, slverr, arg(1), arg(2), arg(3)));
          end
          OP_APB_READ_SAVE: begin
            apb_read_checked(arg(0), rdata, slverr);
            fz_log::check(!slverr, $sformatf("apb read %04h answered with pslverr", arg(0)));
            saved[arg(1)] = rdata;
          end
          OP_APB_POLL: begin
            int unsigned waited;
            waited = 0;
            do begin
              apb.read(arg(0), rdata, slverr);
              waited += 4;
            end while (!((rdata & arg(1)) === arg(2)) && waited < arg(3));
            fz_log::check((rdata & arg(1)) === arg(2),
                          $sformatf("apb %04h never reached %08h under mask %08h (last %08h)",
                                    arg(0), arg(2), arg(1), rdata));
            if ((rdata & arg(1)) === arg(2))
              fz_log::note($sformatf("apb %04h reached %08h", arg(0), rdata));
          end
          OP_WAIT_EVENT: begin
            int unsigned waited;
            waited = 0;
            while (!egress.event_seen(arg(0), arg(1)) && waited < arg(2)) begin
              @(posedge ctl.clk);
              waited++;
            end
            fz_log::check(waited < arg(2), $sformatf("stream %0d event %0d not seen in %0d cycles",
                                                    arg(0), arg(1), arg(2)));
          end
          OP_WAIT_DRAIN: wait_drain(arg(0));
          OP_EGRESS_READY: tester.set_ready(arg(0), arg(1), arg(2));
          OP_CORE_RESET: core_reset(arg(0), arg(1), arg(2), arg(3));
          OP_ABANDON: begin
            // Leave the edge first, so that no monitor of this edge sees cleared books
            @(negedge ctl.clk);
            egress.finish(1);
            tiles.abandon();
            tester.queued.delete();
            foreach (tester.credits[i]) tester.credits[i] = 0;
            fz_log::note("expectations abandoned");
          end
          OP_CHECK_DROPS: begin
            logic [31:0] base;
            apb_read_checked(arg(0), rdata, slverr);
            base = 0;
            if (arg(2) != 0) begin
              fz_log::check(saved.exists(arg(1)), "drop check against a value never saved");
              if (saved.exists(arg(1))) base = saved[arg(1)];
            end
            fz_log::check(!slverr && rdata - base == egress.dropped,
                          $sformatf("drop count %04h moved by %0d, %0d fail entries missing", arg(0),
                                    rdata - base, egress.dropped));
            fz_log::note($sformatf("egress drops: %0d", egress.dropped));
          end
          OP_APB_READ_SUM: begin
            longint unsigned total;
            bit              any_error;
            total = 0;
            any_error = 0;
            for (int i = 1; i < count; i++) begin
              apb_read_checked(arg(i), rdata, slverr);
              total += rdata;
              any_error |= slverr;
            end
            fz_log::check(!any_error && total == arg(0),
                          $sformatf("sum of %0d registers from %04h is %0d, expected %0d", count - 1,
                                    arg(1), total, arg(0)));
          end
          OP_APB_READ_DIFF: begin
            logic [31:0] first;
            bit          first_error;
            apb_read_checked(arg(0), first, first_error);
            apb_read_checked(arg(1), rdata, slverr);
            fz_log::check(!first_error && !slverr && first - rdata == arg(2),
                          $sformatf("apb %04h - %04h = %0d, expected %0d", arg(0), arg(1),
                                    first - rdata, arg(2)));
          end
          OP_REPORT_LOST: begin
            logic [31:0] slots;
            bit          slots_error;
            apb_read_checked(arg(0), slots, slots_error);
            apb_read_checked(arg(1), rdata, slverr);
            fz_log::note($sformatf("lost strobes by the node counters: %0d of %0d shift slots (%0d ppm)",
                                   rdata, slots,
                                   slots == 0 ? 0 : longint'(rdata) * 1000000 / longint'(slots)));
            fz_log::check(!slots_error && !slverr && slots != 0
                          && longint'(rdata) * 1000000 < longint'(arg(2)) * longint'(slots),
                          $sformatf("lost strobe target of %0d ppm missed by the node counters",
                                    arg(2)));
          end
          OP_SRAM_CONFIG, OP_SRAM_FAULT: begin
            fz_model_command_t command;
            command.op = (op == OP_SRAM_CONFIG) ? SRAM_CONFIGURE : SRAM_ADD_FAULT;
            command.memory = arg(1);
            command.first = arg(2);
            command.second = arg(3);
            command.third = arg(4);
            command.fourth = (count > 5) ? arg(5) : 0;
            command.fifth = (count > 6) ? arg(6) : 0;
            for (int t = 0; t < NUM_TILES; t++)
              if (arg(0) == ALL_TILES || arg(0) == t) fz_model_bus::sram_command(t, command);
            while (!fz_model_bus::sram_idle()) @(posedge ctl.clk);
          end
          OP_EXP_READBACK: begin
            for (int t = 0; t < NUM_TILES; t++)
              if (arg(0) == ALL_TILES || arg(0) == t) tiles.tiles[t].readback_expected += arg(1);
          end
          OP_BOOT_MEASURE: boot_measure(arg(0), arg(1), arg(2));
          OP_FUSE_LOAD, OP_FUSE_WEAK, OP_FUSE_STUCK, OP_FUSE_CLEAR, OP_FUSE_TIMING,
              OP_FUSE_CUT_VALUE:
          fuse_setup(op, count);
          OP_RESET_IN_PULSE: reset_in_pulse(arg(0), arg(1), arg(2), arg(3), arg(4));
          OP_WAIT_PULSE: wait_pulse(arg(0), arg(1));
          OP_FUSE_COMPARE: fuse_compare(count);
          OP_FUSE_REPORT: fuse_report(arg(0));
          OP_EXP_TAP_CAPTURE: begin
            tap_expected.push_back({arg(1), arg(0)});
            tap_mask.push_back({arg(3), arg(2)});
          end
          OP_TAP_RESET: tap_reset(arg(0), arg(1), arg(2), count);
          OP_TAP_IR: begin
            logic [63:0] captured;
            tap.shift(1, TAP_IR_WIDTH, arg(0), captured);
            instruction = arg(0);
            fz_log::note($sformatf("IR %01h, captured %04b", arg(0), captured[3:0]));
            fz_log::check((captured[3:0] & arg(2)) === (arg(1) & arg(2)),
                          $sformatf("IR captured %04b, expected %04b", captured[3:0], arg(1)));
          end
          OP_TAP_SCAN: begin
            logic [63:0] captured;
            tap_scan(arg(0), {arg(2), arg(1)}, captured);
            fz_log::check(tap_expected.size() != 0, "TAP scan without an expected capture");
            if (tap_expected.size() != 0) begin
              logic [63:0] expected;
              logic [63:0] mask;
              expected = tap_expected.pop_front();
              mask = tap_mask.pop_front();
              fz_log::note($sformatf("TAP scan of %0d bits, instruction %01h: %016h", arg(0),
                                     instruction, captured));
              fz_log::check((captured & mask) === (expected & mask),
                            $sformatf("TAP scan captured %016h, expected %016h mask %016h",
                                      captured, expected, mask));
            end
          end
          OP_TAP_REG: tap_register(arg(0), arg(1), arg(2), arg(3), arg(4), arg(5), arg(6));
          OP_TAP_INJECT: tap_inject(count);
          OP_TAP_INJECT_STATUS: tap_inject_status(arg(0), arg(1), arg(2), arg(3), arg(4));
          OP_TAP_CORE_RESET: begin
            if (arg(0) == TAP_CORE_FALL) begin
              core_fall_edges = arg(1);
            end else if (arg(0) == TAP_CORE_PULSE) begin
              core_fall_edges = arg(1);
              core_pulse_cycles = arg(2);
            end else begin
              core_rise_edge = arg(1);
            end
          end
          default: begin
            fz_log::check(0, $sformatf("unknown case step %02h", op));
            return;
          end
        endcase
        pc += count + 1;
      end
    endtask
  endclass

endpackage

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on SIDEEFFECT */
