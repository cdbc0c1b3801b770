// Port bridge unit testbench

`timescale 1ns / 1ps

module tb_port_bridge;
  import fz_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 6000000;
  localparam int unsigned EGRESS_LIMIT = 64;
`ifdef FZ_SMALL
  localparam int unsigned GRID = 4;
`else
  localparam int unsigned GRID = 16;
`endif

  // Packet kinds the generator makes
  typedef enum int {
    KIND_STREAM,
    KIND_SCAN,
    KIND_MC_WRITE,
    KIND_UC_WRITE,
    KIND_UC_READ,
    KIND_BAD_CLASS,
    KIND_BAD_COORD,
    KIND_BAD_RECT,
    KIND_BAD_TAG_READ,
    KIND_BAD_TAG_WRITE,
    KIND_TLAST_EARLY,
    KIND_TLAST_LATE,
    KIND_READ_TOO_LONG,
    KIND_COUNT
  } kind_e;

  // Drop causes as the model reports them
  typedef enum int {
    FATE_STREAM,
    FATE_INJECT,
    FATE_BAD_LENGTH,
    FATE_BAD_CLASS,
    FATE_BAD_COORD,
    FATE_BAD_RECT,
    FATE_BAD_TAG
  } fate_e;

  localparam int unsigned CAUSES = 6;
  localparam int unsigned CAUSE_LENGTH = 0;
  localparam int unsigned CAUSE_CLASS = 1;
  localparam int unsigned CAUSE_COORD = 2;
  localparam int unsigned CAUSE_RECT = 3;
  localparam int unsigned CAUSE_TAG = 4;
  localparam int unsigned CAUSE_ABANDON = 5;

  logic                                           clk;
  logic                                           rst_n;

  logic                                           s_axis_tvalid;
  logic                                           s_axis_tready;
  logic              [                      31:0] s_axis_tdata;
  logic                                           s_axis_tlast;
  logic                                           m_axis_tvalid;
  logic                                           m_axis_tready;
  logic              [                      31:0] m_axis_tdata;
  logic                                           m_axis_tlast;
  logic                                           tap_bridge_valid;
  logic                                           bridge_tap_ready;
  logic              [                      31:0] tap_bridge_data;
  logic                                           tap_bridge_last;
  logic                                           tap_bridge_abandon;
  logic                                           bridge_stream_valid;
  logic                                           stream_bridge_ready;
  logic              [                      31:0] bridge_stream_data;
  logic                                           bridge_stream_head;
  logic                                           bridge_stream_tail;
  logic                                           bridge_inject_valid;
  logic                                           inject_bridge_ready;
  logic              [                      31:0] bridge_inject_data;
  logic                                           bridge_inject_head;
  logic                                           bridge_inject_tail;
  logic                                           sink_egress_valid;
  logic              [                      31:0] sink_egress_data;
  logic                                           sink_egress_last;
  logic                                           sink_egress_reserved;
  logic              [$clog2(EGRESS_WORDS+1)-1:0] egress_sink_free;
  logic                                           msg_egress_valid;
  logic                                           egress_msg_ready;
  fz_egress_msg_t                                 msg_egress_msg;
  logic                                           egress_msg_held;
  fz_bridge_errors_t                              bridge_regs_errors;
  logic                                           bridge_regs_drop;

  fz_port_bridge u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tready       (s_axis_tready),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tlast        (s_axis_tlast),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tlast        (m_axis_tlast),
      .tap_bridge_valid    (tap_bridge_valid),
      .bridge_tap_ready    (bridge_tap_ready),
      .tap_bridge_data     (tap_bridge_data),
      .tap_bridge_last     (tap_bridge_last),
      .tap_bridge_abandon  (tap_bridge_abandon),
      .bridge_stream_valid (bridge_stream_valid),
      .stream_bridge_ready (stream_bridge_ready),
      .bridge_stream_data  (bridge_stream_data),
      .bridge_stream_head  (bridge_stream_head),
      .bridge_stream_tail  (bridge_stream_tail),
      .bridge_inject_valid (bridge_inject_valid),
      .inject_bridge_ready (inject_bridge_ready),
      .bridge_inject_data  (bridge_inject_data),
      .bridge_inject_head  (bridge_inject_head),
      .bridge_inject_tail  (bridge_inject_tail),
      .sink_egress_valid   (sink_egress_valid),
      .sink_egress_data    (sink_egress_data),
      .sink_egress_last    (sink_egress_last),
      .sink_egress_reserved(sink_egress_reserved),
      .egress_sink_free    (egress_sink_free),
      .msg_egress_valid    (msg_egress_valid),
      .egress_msg_ready    (egress_msg_ready),
      .msg_egress_msg      (msg_egress_msg),
      .egress_msg_held     (egress_msg_held),
      .bridge_regs_errors  (bridge_regs_errors),
      .bridge_regs_drop    (bridge_regs_drop)
  );

  // Test state
  int unsigned        checks;
  int unsigned        failures;
  int unsigned        cycle;

  // Traffic settings, changed per phase
  int unsigned        axi_gap_pct;
  int unsigned        tap_gap_pct;
  int unsigned        stream_ready_pct;
  int unsigned        inject_ready_pct;
  int unsigned        egress_ready_pct;
  int unsigned        fail_pct;
  int unsigned        msg_pct;
  int unsigned        read_delay_max;

  // Words to send as {last, data}
  logic        [32:0] axi_words            [     $];
  int                 axi_fates            [     $];
  logic        [32:0] tap_words            [     $];
  int                 tap_fates            [     $];
  int                 tap_abandon_at       [     $];

  // Expected packets as {tail, data}
  logic        [32:0] exp_axi_stream       [     $];
  logic        [32:0] exp_axi_inject       [     $];
  logic        [32:0] exp_tap_stream       [     $];
  logic        [32:0] exp_tap_inject       [     $];
  logic        [32:0] exp_egress_sink      [     $];
  logic        [32:0] exp_egress_msg       [     $];

  // Words seen on outputs, per packet
  logic        [31:0] got_stream           [     $];
  logic        [31:0] got_inject           [     $];
  logic        [31:0] got_egress           [     $];

  int unsigned        exp_errors           [CAUSES];
  int unsigned        got_errors           [CAUSES];
  int unsigned        exp_drops;
  int unsigned        got_drops;

  // Response sink model
  logic        [31:0] pending_reads        [     $];
  int unsigned        pending_read_due     [     $];
  bit                 pending_read_drop    [     $];
  logic        [32:0] sink_words           [     $];
  logic               sink_packet_reserved;
  bit                 sink_packet_dropped;
  int                 buffer_words;
  int unsigned        fail_drops;
  int unsigned        reads_sent;
  int unsigned        reads_answered;
  int unsigned        stall_cycles;
  logic               axi_started;
  logic               read_seen;
  logic               both_class_now;
  logic               both_class_prev;
  int unsigned        both_class_cycles;
  int unsigned        both_class_runs;
  bit                 lose_reads;
  logic        [31:0] lost_reads           [     $];
  bit                 held_on_last;
  bit                 held_off_last;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL (watchdog after %0d cycles, %0d checks)", cycle, checks);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // Reference model: fate of one ingress packet
  function automatic fate_e packet_fate(input logic [32:0] words[$]);
    logic [31:0] header;
    int unsigned class_value;
    int unsigned length;
    header = words[0][31:0];
    class_value = 32'(header[31:29]);
    length = 32'(header[28:26]);
    if (class_value >= 5) begin
      return FATE_BAD_CLASS;
    end
    if (class_value <= 2) begin
      if ((32'(header[25:22]) >= GRID) || (32'(header[21:18]) >= GRID) ||
          (32'(header[17:14]) >= GRID) || (32'(header[13:10]) >= GRID)) begin
        return FATE_BAD_COORD;
      end
      if ((header[25:22] > header[17:14]) || (header[21:18] > header[13:10])) begin
        return FATE_BAD_RECT;
      end
    end else begin
      if ((32'(header[25:22]) >= GRID) || (32'(header[21:18]) >= GRID)) begin
        return FATE_BAD_COORD;
      end
      if (header[5] && ((class_value == 4) || header[17])) begin
        return FATE_BAD_TAG;
      end
      if ((class_value == 4) && (header[16:14] == 3'd7)) begin
        return FATE_BAD_LENGTH;
      end
    end
    if (words.size() != length + 1) begin
      return FATE_BAD_LENGTH;
    end
    return (class_value <= 1) ? FATE_STREAM : FATE_INJECT;
  endfunction

  // Make one packet of a kind
  function automatic void make_packet(input kind_e kind, output logic [32:0] words[$]);
    logic [31:0] header;
    int unsigned length;
    int unsigned total;
    int unsigned tx0;
    int unsigned tx1;
    int unsigned ty0;
    int unsigned ty1;

    tx0 = $urandom_range(GRID - 1);
    tx1 = $urandom_range(GRID - 1, tx0);
    ty0 = $urandom_range(GRID - 1);
    ty1 = $urandom_range(GRID - 1, ty0);
    length = $urandom_range(7);
    header = $urandom();

    case (kind)
      KIND_STREAM, KIND_SCAN, KIND_MC_WRITE, KIND_BAD_RECT: begin
        header[31:29] = (kind == KIND_STREAM) ? 3'd0 : (kind == KIND_SCAN) ? 3'd1 :
                        (kind == KIND_MC_WRITE) ? 3'd2 : 3'($urandom_range(2));
        if ((kind == KIND_BAD_RECT) && (tx0 == tx1) && (ty0 == ty1)) begin
          tx0 = 0;
          tx1 = 1;
        end
        header[25:22] = 4'(tx0);
        header[21:18] = 4'(ty0);
        header[17:14] = 4'(tx1);
        header[13:10] = 4'(ty1);
        if (kind == KIND_BAD_RECT) begin
          if (tx0 != tx1) begin
            header[25:22] = 4'(tx1);
            header[17:14] = 4'(tx0);
          end else begin
            header[21:18] = 4'(ty1);
            header[13:10] = 4'(ty0);
          end
        end
      end
      KIND_BAD_COORD: begin
        if ($urandom_range(1) == 0) begin
          header[31:29] = 3'($urandom_range(2));
          header[25:22] = 4'(tx0);
          header[21:18] = 4'(ty0);
          header[17:14] = 4'(tx1);
          header[13:10] = 4'(ty1);
          case ($urandom_range(
              3
          ))
            0: header[25:22] = 4'($urandom_range(15, GRID));
            1: header[21:18] = 4'($urandom_range(15, GRID));
            2: header[17:14] = 4'($urandom_range(15, GRID));
            default: header[13:10] = 4'($urandom_range(15, GRID));
          endcase
        end else begin
          header[31:29] = 3'($urandom_range(4, 3));
          header[5] = 1'b0;
          header[16:14] = 3'($urandom_range(6));
          if ($urandom_range(1) == 0) header[25:22] = 4'($urandom_range(15, GRID));
          else header[21:18] = 4'($urandom_range(15, GRID));
          if (header[31:29] == 3'd4) length = 0;
        end
      end
      KIND_UC_WRITE, KIND_BAD_TAG_WRITE: begin
        header[31:29] = 3'd3;
        header[25:22] = 4'($urandom_range(GRID - 1));
        header[21:18] = 4'($urandom_range(GRID - 1));
        if (kind == KIND_BAD_TAG_WRITE) begin
          header[17] = 1'b1;
          header[5]  = 1'b1;
        end else if (header[17]) begin
          header[5] = 1'b0;
        end
      end
      KIND_UC_READ, KIND_BAD_TAG_READ, KIND_READ_TOO_LONG: begin
        header[31:29] = 3'd4;
        header[25:22] = 4'($urandom_range(GRID - 1));
        header[21:18] = 4'($urandom_range(GRID - 1));
        header[16:14] = 3'($urandom_range(6));
        header[5] = (kind == KIND_BAD_TAG_READ);
        if (kind == KIND_READ_TOO_LONG) begin
          header[16:14] = 3'd7;
        end
        length = ($urandom_range(3) == 0) ? $urandom_range(7) : 0;
      end
      KIND_BAD_CLASS: begin
        header[31:29] = 3'($urandom_range(7, 5));
      end
      default: begin
        header[31:29] = 3'($urandom_range(4));
        header[25:22] = 4'(tx0);
        header[21:18] = 4'(ty0);
        header[17:14] = 4'(tx1);
        header[13:10] = 4'(ty1);
        header[5] = 1'b0;
        if (header[31:29] == 3'd4) begin
          header[16:14] = 3'($urandom_range(6));
        end
      end
    endcase

    // Place TLAST, off the length field for the length kinds
    if (kind == KIND_TLAST_EARLY) begin
      length = $urandom_range(7, 1);
      total  = $urandom_range(length, 1);
    end else if (kind == KIND_TLAST_LATE) begin
      length = $urandom_range(6);
      total  = $urandom_range(length + 6, length + 2);
    end else begin
      total = length + 1;
    end
    header[28:26] = 3'(length);

    words = {};
    for (int i = 0; i < total; i++) begin
      words.push_back({(i == total - 1), (i == 0) ? header : 32'($urandom())});
    end
  endfunction

  function automatic kind_e random_kind(input int unsigned bad_pct);
    kind_e kind;
    if ($urandom_range(99) < bad_pct) begin
      kind = kind_e'($urandom_range(KIND_READ_TOO_LONG, KIND_BAD_CLASS));
`ifndef FZ_SMALL
      // Every coordinate is inside the large build
      if (kind == KIND_BAD_COORD) begin
        kind = KIND_BAD_RECT;
      end
`endif
    end else begin
      kind = kind_e'($urandom_range(KIND_UC_READ, KIND_STREAM));
    end
    return kind;
  endfunction

  // Queue a packet on a source
  task automatic send_axi(input kind_e kind);
    logic [32:0] words[$];
    make_packet(kind, words);
    foreach (words[i]) begin
      axi_words.push_back(words[i]);
      axi_fates.push_back(words[i][32] ? int'(packet_fate(words)) : -1);
    end
  endtask

  task automatic send_tap(input kind_e kind, input bit abandon);
    logic [32:0] words[$];
    int unsigned keep;
    if (abandon) begin
      make_packet(kind_e'($urandom_range(KIND_UC_WRITE, KIND_STREAM)), words);
      keep = $urandom_range(words.size() - 1);
      for (int i = 0; i < keep; i++) begin
        tap_words.push_back(words[i]);
        tap_fates.push_back(-1);
        tap_abandon_at.push_back(0);
      end
      tap_words.push_back('0);
      tap_fates.push_back(-1);
      tap_abandon_at.push_back(1);
    end else begin
      make_packet(kind, words);
      foreach (words[i]) begin
        tap_words.push_back(words[i]);
        tap_fates.push_back(words[i][32] ? int'(packet_fate(words)) : -1);
        tap_abandon_at.push_back(0);
      end
    end
  endtask

  // Record what the model expects once a packet has been taken whole
  task automatic expect_packet(input logic [32:0] words[$], input int fate, input bit from_tap);
    logic [32:0] marked;
    case (fate)
      FATE_STREAM, FATE_INJECT: begin
        foreach (words[i]) begin
          marked = {(i == words.size() - 1), words[i][31:0]};
          if (fate == FATE_STREAM) begin
            if (from_tap) exp_tap_stream.push_back(marked);
            else exp_axi_stream.push_back(marked);
          end else begin
            if (from_tap) exp_tap_inject.push_back(marked);
            else exp_axi_inject.push_back(marked);
          end
        end
      end
      FATE_BAD_LENGTH: exp_errors[CAUSE_LENGTH]++;
      FATE_BAD_CLASS: exp_errors[CAUSE_CLASS]++;
      FATE_BAD_COORD: exp_errors[CAUSE_COORD]++;
      FATE_BAD_RECT: exp_errors[CAUSE_RECT]++;
      default: exp_errors[CAUSE_TAG]++;
    endcase
  endtask

  // Test port driver
  logic [32:0] axi_packet[$];
  logic [32:0] tap_packet[$];

  always @(posedge clk) begin
    logic took;
    took = s_axis_tvalid && s_axis_tready;
    if (took) begin
      axi_started <= 1'b1;
      axi_packet.push_back(axi_words.pop_front());
      if (axi_fates[0] >= 0) begin
        expect_packet(axi_packet, axi_fates[0], 1'b0);
        axi_packet = {};
      end
      void'(axi_fates.pop_front());
    end
    if (s_axis_tvalid && !s_axis_tready && axi_started && rst_n) begin
      stall_cycles <= stall_cycles + 1;
    end
    if (s_axis_tvalid && !took) begin
      s_axis_tvalid <= 1'b1;
    end else if ((axi_words.size() > 0) && ($urandom_range(99) >= axi_gap_pct)) begin
      s_axis_tvalid <= 1'b1;
      s_axis_tdata  <= axi_words[0][31:0];
      s_axis_tlast  <= axi_words[0][32];
    end else begin
      s_axis_tvalid <= 1'b0;
    end
  end

  // TAP driver; an abandon entry pulses abandon alone
  always @(posedge clk) begin
    logic took;
    took = tap_bridge_valid && bridge_tap_ready;
    tap_bridge_abandon <= 1'b0;
    if (took) begin
      tap_packet.push_back(tap_words.pop_front());
      if (tap_fates[0] >= 0) begin
        expect_packet(tap_packet, tap_fates[0], 1'b1);
        tap_packet = {};
      end
      void'(tap_fates.pop_front());
      void'(tap_abandon_at.pop_front());
    end
    if (tap_bridge_valid && !took) begin
      tap_bridge_valid <= 1'b1;
    end else if ((tap_words.size() > 0) && rst_n && ($urandom_range(99) >= tap_gap_pct)) begin
      if (tap_abandon_at[0] != 0) begin
        tap_bridge_valid   <= 1'b0;
        tap_bridge_abandon <= 1'b1;
        exp_errors[CAUSE_ABANDON]++;
        tap_packet = {};
        void'(tap_words.pop_front());
        void'(tap_fates.pop_front());
        void'(tap_abandon_at.pop_front());
      end else begin
        tap_bridge_valid <= 1'b1;
        tap_bridge_data  <= tap_words[0][31:0];
        tap_bridge_last  <= tap_words[0][32];
      end
    end else begin
      tap_bridge_valid <= 1'b0;
    end
  end

  // Compare a finished output packet with the expected heads
  function automatic bit packet_matches(input logic [32:0] expected[$], input logic [31:0] got[$]);
    if (expected.size() < got.size()) begin
      return 1'b0;
    end
    foreach (got[i]) begin
      if ((expected[i][31:0] !== got[i]) || (expected[i][32] !== (i == got.size() - 1))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Stream control and injector models
  always @(posedge clk) begin
    stream_bridge_ready <= ($urandom_range(99) < stream_ready_pct);
    inject_bridge_ready <= ($urandom_range(99) < inject_ready_pct);

    if (bridge_stream_valid && stream_bridge_ready) begin
      got_stream.push_back(bridge_stream_data);
      if (bridge_stream_tail) begin
        if (packet_matches(exp_axi_stream, got_stream)) begin
          repeat (got_stream.size()) void'(exp_axi_stream.pop_front());
          check(1'b1, "stream packet");
        end else if (packet_matches(exp_tap_stream, got_stream)) begin
          repeat (got_stream.size()) void'(exp_tap_stream.pop_front());
          check(1'b1, "stream packet");
        end else begin
          check(1'b0, $sformatf("unexpected stream packet, header %08h", got_stream[0]));
        end
        got_stream = {};
      end
    end

    if (bridge_inject_valid && inject_bridge_ready) begin
      got_inject.push_back(bridge_inject_data);
      if (bridge_inject_head && (bridge_inject_data[31:29] == 3'd4)) begin
        read_seen <= 1'b1;
        reads_sent++;
        if (lose_reads) begin
          lost_reads.push_back(bridge_inject_data);
        end else begin
          pending_reads.push_back(bridge_inject_data);
          pending_read_due.push_back(cycle + $urandom_range(read_delay_max));
          pending_read_drop.push_back(1'b0);
        end
      end
      if (bridge_inject_tail) begin
        if (packet_matches(exp_axi_inject, got_inject)) begin
          repeat (got_inject.size()) void'(exp_axi_inject.pop_front());
          check(1'b1, "inject packet");
        end else if (packet_matches(exp_tap_inject, got_inject)) begin
          repeat (got_inject.size()) void'(exp_tap_inject.pop_front());
          check(1'b1, "inject packet");
        end else begin
          check(1'b0, $sformatf("unexpected inject packet, header %08h", got_inject[0]));
        end
        got_inject = {};
      end
    end
  end

  // Response sink model, driven at the falling edge so that a head sees the
  // free count of the cycle it is pushed in
  always @(negedge clk) begin
    logic [31:0] header;
    int unsigned count;
    if ((sink_words.size() == 0) && rst_n) begin
      if ((pending_reads.size() > 0) && (cycle >= pending_read_due[0])) begin
        count = 32'(pending_reads[0][16:14]) + 1;
        header = {
          3'd6,
          3'(count),
          pending_reads[0][25:18],
          4'd1,
          pending_reads[0][13:6],
          pending_reads[0][5:0]
        };
        sink_packet_dropped = pending_read_drop[0];
        if (sink_packet_dropped) begin
          exp_drops++;
        end else begin
          check(buffer_words + count + 1 <= EGRESS_LIMIT + 1, "read response has room");
        end
        sink_words.push_back({1'b0, header});
        for (int i = 0; i < count; i++) begin
          sink_words.push_back({(i == count - 1), 32'($urandom())});
        end
        sink_packet_reserved = 1'b1;
        void'(pending_reads.pop_front());
        void'(pending_read_due.pop_front());
        void'(pending_read_drop.pop_front());
        reads_answered++;
      end else if ($urandom_range(99) < fail_pct) begin
        header = {
          3'd6,
          3'd2,
          4'($urandom_range(GRID - 1)),
          4'($urandom_range(GRID - 1)),
          4'd0,
          8'd0,
          6'($urandom())
        };
        if (egress_sink_free >= 3) begin
          sink_words.push_back({1'b0, header});
          sink_words.push_back({1'b0, 32'($urandom())});
          sink_words.push_back({1'b1, 32'($urandom())});
          sink_packet_reserved = 1'b0;
          sink_packet_dropped = 1'b0;
        end else begin
          fail_drops++;
        end
      end
    end
    if (sink_words.size() > 0) begin
      sink_egress_valid = 1'b1;
      sink_egress_data = sink_words[0][31:0];
      sink_egress_last = sink_words[0][32];
      sink_egress_reserved = sink_packet_reserved;
      if (!sink_packet_dropped) begin
        exp_egress_sink.push_back(sink_words[0]);
        buffer_words++;
      end
      void'(sink_words.pop_front());
    end else begin
      sink_egress_valid = 1'b0;
    end
  end

  // Controller message model
  always @(posedge clk) begin
    fz_egress_msg_t message;
    if (msg_egress_valid && egress_msg_ready) begin
      msg_egress_valid <= 1'b0;
    end else if (!msg_egress_valid && rst_n && ($urandom_range(99) < msg_pct)) begin
      message.subtype = ($urandom_range(1) == 0) ? RESP_CREDIT : RESP_EVENT;
      message.aux = 8'($urandom());
      message.stream = 6'($urandom());
      message.has_payload = 1'($urandom_range(1));
      message.payload = $urandom();
      msg_egress_valid <= 1'b1;
      msg_egress_msg   <= message;
      exp_egress_msg.push_back({
                               !message.has_payload,
                               {
                                 3'd6,
                                 2'b00,
                                 message.has_payload,
                                 8'd0,
                                 message.subtype,
                                 message.aux,
                                 message.stream
                               }
                               });
      if (message.has_payload) begin
        exp_egress_msg.push_back({1'b1, message.payload});
      end
    end
  end

  // Egress monitor, with the message flag seen on each last beat
  always @(posedge clk) begin
    m_axis_tready <= ($urandom_range(99) < egress_ready_pct);
    if (m_axis_tvalid && m_axis_tlast) begin
      if (egress_msg_held) held_on_last = 1'b1;
      else held_off_last = 1'b1;
    end
    if (m_axis_tvalid && m_axis_tready) begin
      got_egress.push_back(m_axis_tdata);
      if (m_axis_tlast) begin
        if (packet_matches(exp_egress_sink, got_egress)) begin
          repeat (got_egress.size()) void'(exp_egress_sink.pop_front());
          buffer_words -= got_egress.size();
          check(!held_on_last, "egress packet without the message flag");
        end else if (packet_matches(exp_egress_msg, got_egress)) begin
          repeat (got_egress.size()) void'(exp_egress_msg.pop_front());
          check(!held_off_last, "egress message flagged until its last beat is taken");
        end else begin
          check(1'b0, $sformatf("unexpected egress packet, header %08h", got_egress[0]));
        end
        got_egress = {};
        held_on_last = 1'b0;
        held_off_last = 1'b0;
      end
    end
  end

  // Error pulse counts
  always @(posedge clk) begin
    if (rst_n) begin
      got_errors[CAUSE_LENGTH] += 32'(bridge_regs_errors.axi.bad_length) + 32'(bridge_regs_errors.tap.bad_length);
      got_errors[CAUSE_CLASS] += 32'(bridge_regs_errors.axi.bad_class) + 32'(bridge_regs_errors.tap.bad_class);
      got_errors[CAUSE_COORD] += 32'(bridge_regs_errors.axi.bad_coord) + 32'(bridge_regs_errors.tap.bad_coord);
      got_errors[CAUSE_RECT] += 32'(bridge_regs_errors.axi.bad_rect) + 32'(bridge_regs_errors.tap.bad_rect);
      got_errors[CAUSE_TAG] += 32'(bridge_regs_errors.axi.bad_tag) + 32'(bridge_regs_errors.tap.bad_tag);
      got_errors[CAUSE_ABANDON] += 32'(bridge_regs_errors.axi.tap_abandon) +
          32'(bridge_regs_errors.tap.tap_abandon);
      got_drops += 32'(bridge_regs_drop);
      both_class_now = bridge_regs_errors.axi.bad_class && bridge_regs_errors.tap.bad_class;
      if (both_class_now) both_class_cycles++;
      if (both_class_now && both_class_prev) both_class_runs++;
      both_class_prev <= both_class_now;
    end
  end

  // Phase helpers
  task automatic clear_model();
    axi_words = {};
    axi_fates = {};
    tap_words = {};
    tap_fates = {};
    tap_abandon_at = {};
    axi_packet = {};
    tap_packet = {};
    exp_axi_stream = {};
    exp_axi_inject = {};
    exp_tap_stream = {};
    exp_tap_inject = {};
    exp_egress_sink = {};
    exp_egress_msg = {};
    got_stream = {};
    got_inject = {};
    got_egress = {};
    held_on_last = 1'b0;
    held_off_last = 1'b0;
    pending_reads = {};
    pending_read_due = {};
    pending_read_drop = {};
    sink_words = {};
    buffer_words = 0;
    for (int i = 0; i < CAUSES; i++) begin
      exp_errors[i] = 0;
      got_errors[i] = 0;
    end
    exp_drops = 0;
    got_drops = 0;
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    tap_bridge_valid = 1'b0;
    msg_egress_valid = 1'b0;
    clear_model();
    repeat (cycles) begin
      @(posedge clk);
      check(!s_axis_tready && !m_axis_tvalid && !bridge_tap_ready, "ports idle in reset");
      check(!bridge_stream_valid && !bridge_inject_valid, "outputs idle in reset");
    end
    @(negedge clk);
    clear_model();
    rst_n = 1'b1;
  endtask

  task automatic set_traffic(input int unsigned axi_gap, input int unsigned tap_gap,
                             input int unsigned downstream, input int unsigned egress,
                             input int unsigned fails, input int unsigned msgs);
    axi_gap_pct = axi_gap;
    tap_gap_pct = tap_gap;
    stream_ready_pct = downstream;
    inject_ready_pct = downstream;
    egress_ready_pct = egress;
    fail_pct = fails;
    msg_pct = msgs;
  endtask

  // Wait until every queue is empty, then compare the counts
  task automatic drain_and_check(input string phase);
    int unsigned quiet;
    set_traffic(axi_gap_pct, tap_gap_pct, 100, 100, 0, 0);
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if ((axi_words.size() == 0) && (tap_words.size() == 0) && (pending_reads.size() == 0) &&
          (sink_words.size() == 0) && !msg_egress_valid && !m_axis_tvalid &&
          !bridge_stream_valid && !bridge_inject_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    check(exp_axi_stream.size() == 0, {phase, ": test port stream packets delivered"});
    check(exp_axi_inject.size() == 0, {phase, ": test port inject packets delivered"});
    check(exp_tap_stream.size() == 0, {phase, ": TAP stream packets delivered"});
    check(exp_tap_inject.size() == 0, {phase, ": TAP inject packets delivered"});
    check(exp_egress_sink.size() == 0, {phase, ": buffered egress packets delivered"});
    check(exp_egress_msg.size() == 0, {phase, ": messages delivered"});
    for (int i = 0; i < CAUSES; i++) begin
      check(exp_errors[i] == got_errors[i], $sformatf(
            "%s: cause %0d counted %0d, expected %0d", phase, i, got_errors[i], exp_errors[i]));
    end
    check(exp_drops == got_drops, $sformatf(
          "%s: egress drops counted %0d, expected %0d", phase, got_drops, exp_drops));
    $display("[%0d] %s done: %0d checks, errors %0d/%0d/%0d/%0d/%0d/%0d", cycle, phase, checks,
             got_errors[0], got_errors[1], got_errors[2], got_errors[3], got_errors[4],
             got_errors[5]);
  endtask

  // Phases
  task automatic phase_first_cycle();
    logic [32:0] words[$];
    $display("[%0d] access in the first cycle after reset", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    make_packet(KIND_UC_WRITE, words);
    while (words.size() != 1) make_packet(KIND_UC_WRITE, words);
    repeat (3) @(posedge clk);
    @(negedge clk);
    axi_words.push_back(words[0]);
    axi_fates.push_back(int'(packet_fate(words)));
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = words[0][31:0];
    s_axis_tlast  = 1'b1;
    check(!s_axis_tready, "tready low in reset with tvalid high");
    @(negedge clk);
    check(!s_axis_tready, "tready low in reset with tvalid high");
    rst_n = 1'b1;
    #0.5;
    check(s_axis_tready, "tready high in the first cycle after reset");
    drain_and_check("first cycle");
  endtask

  task automatic phase_malformed();
    $display("[%0d] every malformed kind on both sources", cycle);
    set_traffic(0, 60, 100, 100, 0, 0);
    for (int kind = KIND_BAD_CLASS; kind <= KIND_READ_TOO_LONG; kind++) begin
`ifndef FZ_SMALL
      if (kind == KIND_BAD_COORD) continue;
`endif
      repeat (3) send_axi(kind_e'(kind));
      send_tap(kind_e'(kind), 1'b0);
      send_axi(KIND_UC_WRITE);
    end
    drain_and_check("malformed");
  endtask

  task automatic phase_back_to_back();
    $display("[%0d] back-to-back packets at one word per cycle", cycle);
    set_traffic(0, 100, 100, 100, 0, 0);
    stall_cycles = 0;
    axi_started  = 1'b0;
    for (int i = 0; i < 400; i++) begin
      send_axi(kind_e'($urandom_range(KIND_UC_WRITE, KIND_STREAM)));
    end
    while (axi_words.size() > 0) @(posedge clk);
    check(stall_cycles == 0, $sformatf("no ingress stall at full rate, saw %0d", stall_cycles));
    drain_and_check("back to back");
  endtask

  task automatic phase_random(input int unsigned packets, input string name);
    $display("[%0d] random traffic: %s", cycle, name);
    set_traffic($urandom_range(50), 70, $urandom_range(90, 30), $urandom_range(90, 20), 8, 5);
    read_delay_max = 40;
    for (int i = 0; i < packets; i++) begin
      send_axi(random_kind(20));
      if ($urandom_range(9) == 0) begin
        send_tap(random_kind(20), ($urandom_range(5) == 0));
      end
    end
    drain_and_check(name);
  endtask

  task automatic phase_tap_merge();
    $display("[%0d] TAP packets merged with full-rate test port traffic", cycle);
    set_traffic(0, 0, 100, 100, 0, 0);
    for (int i = 0; i < 60; i++) begin
      send_axi(kind_e'($urandom_range(KIND_UC_WRITE, KIND_STREAM)));
      send_tap(kind_e'($urandom_range(KIND_UC_WRITE, KIND_STREAM)), 1'b0);
    end
    for (int i = 0; i < 20; i++) begin
      send_tap(kind_e'($urandom_range(KIND_UC_WRITE, KIND_STREAM)), 1'b1);
      send_tap(KIND_MC_WRITE, 1'b0);
    end
    drain_and_check("TAP merge");
  endtask

  task automatic phase_read_reservation();
    logic [32:0] words[$];
    int unsigned waited;
    $display("[%0d] read held until egress has room", cycle);
    set_traffic(0, 100, 100, 0, 0, 0);
    read_delay_max = 5;

    // Fill egress with fail entries while the tester holds TREADY low
    fail_pct = 100;
    while (egress_sink_free >= 3) @(posedge clk);
    fail_pct = 0;
    repeat (4) @(posedge clk);

    // A read of seven words needs eight words of room
    make_packet(KIND_UC_READ, words);
    words[0][16:14] = 3'd6;
    words[0][28:26] = 3'd0;
    words = words[0:0];
    words[0][32] = 1'b1;
    axi_words.push_back(words[0]);
    axi_fates.push_back(int'(packet_fate(words)));
    read_seen = 1'b0;
    waited = 0;
    repeat (300) begin
      @(posedge clk);
      if (!read_seen) waited++;
    end
    check(!read_seen, "read waits while egress is full");

    // Let the tester drain egress
    egress_ready_pct = 100;
    while (!read_seen && (waited < 2000)) begin
      @(posedge clk);
      waited++;
    end
    check(read_seen, "read passes once egress drains");
    drain_and_check("read reservation");

    // Reads under heavy egress backpressure and fail traffic
    set_traffic(10, 100, 100, 5, 30, 5);
    read_delay_max = 60;
    for (int i = 0; i < 80; i++) begin
      send_axi(($urandom_range(1) == 0) ? KIND_UC_READ : KIND_UC_WRITE);
    end
    drain_and_check("reads under backpressure");
  endtask

  // One error cause from both sources in one cycle and the next
  task automatic phase_same_cause();
    logic [32:0] words[$];
    $display("[%0d] one cause from both sources in consecutive cycles", cycle);
    set_traffic(0, 0, 100, 100, 0, 0);
    both_class_cycles = 0;
    both_class_runs   = 0;
    @(negedge clk);
    for (int i = 0; i < 4; i++) begin
      make_packet(KIND_BAD_CLASS, words);
      words = words[0:0];
      words[0][28:26] = 3'd0;
      words[0][32] = 1'b1;
      if (i < 2) begin
        axi_words.push_back(words[0]);
        axi_fates.push_back(int'(packet_fate(words)));
      end else begin
        tap_words.push_back(words[0]);
        tap_fates.push_back(int'(packet_fate(words)));
        tap_abandon_at.push_back(0);
      end
    end
    drain_and_check("same cause");
    check(both_class_cycles == 2, $sformatf(
          "both sources reported in %0d cycles, expected 2", both_class_cycles));
    check(both_class_runs == 1, "both sources reported in two consecutive cycles");
  endtask

  // A read waiting for egress room lets stream data of its own source pass
  task automatic phase_read_parked();
    logic [32:0] words[$];
    int unsigned waited;
    $display("[%0d] stream data passes a read that waits for egress", cycle);
    set_traffic(0, 100, 100, 0, 0, 0);
    read_delay_max = 5;
    fail_pct = 100;
    while (egress_sink_free >= 3) @(posedge clk);
    fail_pct = 0;
    repeat (4) @(posedge clk);

    make_packet(KIND_UC_READ, words);
    words[0][16:14] = 3'd6;
    words[0][28:26] = 3'd0;
    words = words[0:0];
    words[0][32] = 1'b1;
    axi_words.push_back(words[0]);
    axi_fates.push_back(int'(packet_fate(words)));
    read_seen = 1'b0;
    for (int i = 0; i < 12; i++) begin
      send_axi(($urandom_range(1) == 0) ? KIND_STREAM : KIND_SCAN);
    end
    waited = 0;
    while (((axi_words.size() > 0) || (exp_axi_stream.size() > 0)) && (waited < 2000)) begin
      @(posedge clk);
      waited++;
    end
    check((axi_words.size() == 0) && (exp_axi_stream.size() == 0),
          "stream packets behind a waiting read are delivered");
    check(!read_seen, "the read still waits for egress room");
    egress_ready_pct = 100;
    drain_and_check("read parked");
    check(read_seen, "the parked read is sent once egress drains");
  endtask

  // A read whose response never comes gives its reservation back
  task automatic phase_read_timeout();
    logic [32:0] words[$];
    int unsigned count;
    int unsigned free_before;
    int unsigned drops_before;
    int unsigned waited;
    $display("[%0d] reservation of an unanswered read given back", cycle);
    set_traffic(0, 100, 100, 100, 0, 0);
    repeat (20) @(posedge clk);
    free_before = 32'(egress_sink_free);
    check(free_before == EGRESS_LIMIT, $sformatf(
          "egress empty before the read, free %0d", free_before));
    lose_reads = 1'b1;
    make_packet(KIND_UC_READ, words);
    words[0][28:26] = 3'd0;
    words = words[0:0];
    words[0][32] = 1'b1;
    count = 32'(words[0][16:14]) + 1;
    axi_words.push_back(words[0]);
    axi_fates.push_back(int'(packet_fate(words)));
    read_seen = 1'b0;
    while (!read_seen) @(posedge clk);
    repeat (2) @(posedge clk);
    check(32'(egress_sink_free) == free_before - count - 1, $sformatf(
          "read reserves %0d words, free %0d", count + 1, egress_sink_free));
    repeat (READ_TIMEOUT_CYCLES - 10) @(posedge clk);
    check(32'(egress_sink_free) == free_before - count - 1, "reservation kept until the timeout");
    waited = 0;
    while ((32'(egress_sink_free) != free_before) && (waited < 40)) begin
      @(posedge clk);
      waited++;
    end
    check(32'(egress_sink_free) == free_before, $sformatf(
          "reservation given back after the timeout, free %0d", egress_sink_free));

    // The late answer still leaves on egress while there is room
    drops_before = got_drops;
    lose_reads = 1'b0;
    pending_reads.push_back(lost_reads.pop_front());
    pending_read_due.push_back(cycle);
    pending_read_drop.push_back(1'b0);
    drain_and_check("read timeout");
    check(32'(egress_sink_free) == free_before, "late read data leaves no reservation behind");
    check(got_drops == drops_before, "late read data with room counts no egress drop");
  endtask

  // Send one read of seven words, whose response takes eight words of room
  task automatic send_long_read();
    logic [32:0] words[$];
    make_packet(KIND_UC_READ, words);
    words[0][16:14] = 3'd6;
    words[0][28:26] = 3'd0;
    words = words[0:0];
    words[0][32] = 1'b1;
    axi_words.push_back(words[0]);
    axi_fates.push_back(int'(packet_fate(words)));
  endtask

  // Fill egress with fail entries while the tester holds TREADY low
  task automatic fill_egress();
    fail_pct = 100;
    while (egress_sink_free >= 3) @(posedge clk);
    fail_pct = 0;
    repeat (4) @(posedge clk);
  endtask

  // Late read data finds egress full and is dropped whole
  task automatic phase_late_read_dropped();
    int unsigned free_full;
    int unsigned drops_before;
    int unsigned waited;
    $display("[%0d] late read data dropped and counted when egress is full", cycle);
    set_traffic(0, 100, 100, 0, 0, 0);
    repeat (20) @(posedge clk);
    check(32'(egress_sink_free) == EGRESS_LIMIT, "egress empty before the read");

    // Reserve, then let the reservation time out
    lose_reads = 1'b1;
    send_long_read();
    read_seen = 1'b0;
    while (!read_seen) @(posedge clk);
    repeat (2) @(posedge clk);
    check(32'(egress_sink_free) == EGRESS_LIMIT - 8, $sformatf(
          "read reserves 8 words, free %0d", egress_sink_free));
    repeat (READ_TIMEOUT_CYCLES - 10) @(posedge clk);
    waited = 0;
    while ((32'(egress_sink_free) != EGRESS_LIMIT) && (waited < 40)) begin
      @(posedge clk);
      waited++;
    end
    check(32'(egress_sink_free) == EGRESS_LIMIT, "reservation given back after the timeout");
    lose_reads = 1'b0;

    fill_egress();
    free_full = 32'(egress_sink_free);
    check(free_full < 8, $sformatf("egress has no room for the late data, free %0d", free_full));

    // Answer the read now
    drops_before = got_drops;
    pending_reads.push_back(lost_reads.pop_front());
    pending_read_due.push_back(cycle);
    pending_read_drop.push_back(1'b1);
    while ((pending_reads.size() > 0) || (sink_words.size() > 0)) @(posedge clk);
    repeat (4) @(posedge clk);
    check(got_drops == drops_before + 1, $sformatf(
          "late read data counted once, got %0d", got_drops - drops_before));
    check(32'(egress_sink_free) == free_full, $sformatf(
          "dropped read data takes no room, free %0d", egress_sink_free));

    // Drain, and nothing of the read data may leave
    egress_ready_pct = 100;
    drain_and_check("late read dropped");
    check(32'(egress_sink_free) == EGRESS_LIMIT, "egress empty after the drop");
  endtask

  // Read data in the last cycle before the timeout still uses its reservation
  task automatic phase_read_last_cycle();
    int unsigned free_full;
    int unsigned drops_before;
    int unsigned first_quiet;
    int unsigned due;
    $display("[%0d] read data in the last cycle before the timeout", cycle);
    set_traffic(0, 100, 100, 0, 0, 0);
    repeat (20) @(posedge clk);
    check(32'(egress_sink_free) == EGRESS_LIMIT, "egress empty before the read");

    // Take the first cycle that shows the reservation as the first quiet cycle
    lose_reads = 1'b1;
    read_seen = 1'b0;
    send_long_read();
    @(negedge clk);
    while (32'(egress_sink_free) == EGRESS_LIMIT) @(negedge clk);
    first_quiet = cycle;
    check(32'(egress_sink_free) == EGRESS_LIMIT - 8, $sformatf(
          "read reserves 8 words, free %0d", egress_sink_free));
    while (!read_seen) @(negedge clk);
    lose_reads = 1'b0;

    // Fill the rest, which leaves the reservation as the only room for the data
    fill_egress();
    @(negedge clk);
    free_full = 32'(egress_sink_free);
    check(free_full < 8, $sformatf("egress has no free room for the data, free %0d", free_full));

    // Answer in quiet cycle READ_TIMEOUT_CYCLES
    drops_before = got_drops;
    due = first_quiet + READ_TIMEOUT_CYCLES - 1;
    pending_reads.push_back(lost_reads.pop_front());
    pending_read_due.push_back(due);
    pending_read_drop.push_back(1'b0);
    while (cycle + 1 < due) @(negedge clk);
    check(32'(egress_sink_free) == free_full, "reservation kept up to the last quiet cycle");
    check(!sink_egress_valid, "no read data before the last quiet cycle");
    @(negedge clk);
    #0.2;
    check(sink_egress_valid && sink_egress_reserved && (cycle == due), $sformatf(
          "read data head in the last quiet cycle, cycle %0d, due %0d", cycle, due));
    check(32'(egress_sink_free) == free_full, "reservation still held when the data arrives");

    // Nothing left to give back, so the room stays as the data took it
    while ((sink_words.size() > 0) || sink_egress_valid) @(negedge clk);
    repeat (40) @(negedge clk);
    check(32'(egress_sink_free) == free_full, "the data took its reservation and no free room");
    check(got_drops == drops_before, "data in the last quiet cycle counts no egress drop");
    egress_ready_pct = 100;
    drain_and_check("read in the last cycle");
    check(32'(egress_sink_free) == EGRESS_LIMIT, "egress empty after the read");
  endtask

  task automatic phase_messages();
    $display("[%0d] controller messages packed among buffered packets", cycle);
    set_traffic(100, 100, 100, 60, 20, 60);
    repeat (3000) @(posedge clk);
    drain_and_check("messages");
  endtask

  task automatic phase_message_held();
    logic        held_start;
    int unsigned changes;
    $display("[%0d] controller message held on the port with TREADY low", cycle);
    set_traffic(100, 100, 100, 0, 0, 100);
    repeat (20) @(posedge clk);
    check(m_axis_tvalid && (egress_msg_held == m_axis_tlast),
          "message flag on the last beat of a message on the port");
    held_start = egress_msg_held;
    changes = 0;
    repeat (200) begin
      @(posedge clk);
      if (egress_msg_held != held_start) changes++;
    end
    check(changes == 0, "message flag kept while TREADY is low");
    set_traffic(100, 100, 100, 100, 0, 0);
    drain_and_check("message held");
    check(!egress_msg_held, "no message flag on an empty port");
  endtask

  task automatic phase_reset_mid_packet();
    int unsigned wait_cycles;
    $display("[%0d] reset in mid-packet", cycle);
    set_traffic(0, 30, 70, 70, 10, 10);
    read_delay_max = 20;
    for (int i = 0; i < 50; i++) begin
      send_axi(random_kind(20));
      send_tap(random_kind(20), 1'b0);
    end
    wait_cycles = $urandom_range(200, 20);
    repeat (wait_cycles) @(posedge clk);
    while (!(s_axis_tvalid && !s_axis_tlast)) @(posedge clk);
    apply_reset($urandom_range(5, 1));
    phase_random(100, "after reset");
  endtask

  // Test sequence
  initial begin
    checks = 0;
    failures = 0;
    cycle = 0;

    // Give the reset a falling edge whatever the start state
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tlast = 1'b0;
    tap_bridge_valid = 1'b0;
    tap_bridge_data = '0;
    tap_bridge_last = 1'b0;
    tap_bridge_abandon = 1'b0;
    msg_egress_valid = 1'b0;
    msg_egress_msg = '0;
    sink_egress_valid = 1'b0;
    sink_egress_data = '0;
    sink_egress_last = 1'b0;
    sink_egress_reserved = 1'b0;
    m_axis_tready = 1'b0;
    stream_bridge_ready = 1'b0;
    inject_bridge_ready = 1'b0;
    buffer_words = 0;
    both_class_prev = 1'b0;
    lose_reads = 1'b0;
    read_delay_max = 10;
    set_traffic(0, 50, 100, 100, 0, 0);
    clear_model();

    phase_first_cycle();
    phase_malformed();
    phase_back_to_back();
    phase_tap_merge();
    phase_read_reservation();
    phase_same_cause();
    phase_read_parked();
    phase_read_timeout();
    phase_late_read_dropped();
    phase_read_last_cycle();
    phase_messages();
    phase_message_held();
    phase_random(600, "mixed");
    phase_reset_mid_packet();
    phase_first_cycle();

    if (failures == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
    end else begin
      $display("RESULT: FAIL (%0d of %0d checks failed)", failures, checks);
      $fatal(1, "port bridge test failed");
    end
    $finish;
  end

endmodule
