// Stream control testbench

module tb_stream_ctrl;
  import fz_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned LEAD_BITS = 3 * MAX_PAYLOAD_FLITS * FLIT_W;

  logic clk;
  logic rst_n;

  // Bridge side
  logic                  bridge_stream_valid;
  logic                  stream_bridge_ready;
  logic [FLIT_W-1:0]     bridge_stream_data;
  logic                  bridge_stream_head;
  logic                  bridge_stream_tail;
  logic                  bridge_inject_valid;
  logic                  inject_bridge_ready;
  logic [FLIT_W-1:0]     bridge_inject_data;
  logic                  bridge_inject_head;
  logic                  bridge_inject_tail;
  logic                  dist_inject_valid;
  logic                  inject_dist_ready;
  logic [FLIT_W-1:0]     dist_inject_data;
  logic                  dist_inject_head;
  logic                  dist_inject_tail;
  fz_flit_t              ctrl_mesh_flit;
  fz_credit_t            mesh_ctrl_credit;
  logic                  msg_egress_valid;
  logic                  egress_msg_ready;
  fz_egress_msg_t        msg_egress_msg;
  logic                  egress_msg_held;
  logic                  m_axis_tvalid;
  logic                  m_axis_tready;
  logic [FLIT_W-1:0]     m_axis_tdata;
  logic                  m_axis_tlast;
  fz_stream_errors_t     stream_regs_errors;
  fz_reg_req_t           regs_stream_req;
  fz_reg_rsp_t           stream_regs_rsp;
  logic                  sink_stats_valid;
  logic [STREAM_W-1:0]   sink_stats_stream;
  logic                  sink_stats_drop;
  logic [4:0][31:0]      sink_stats_counts;
  logic                  stream_gov_open_valid;
  logic [STREAM_W-1:0]   stream_gov_open_stream;
  fz_mcast_addr_t        stream_gov_open_addr;
  logic [WEIGHT_W-1:0]   stream_gov_open_weight;
  logic                  stream_gov_end_valid;
  logic [STREAM_W-1:0]   stream_gov_end_stream;
  logic                  gov_stream_admit_valid;
  logic [STREAM_W-1:0]   gov_stream_admit_stream;
  logic                  gov_stream_abort_valid;
  logic [STREAM_W-1:0]   gov_stream_abort_stream;
  logic                  gov_stream_release_valid;
  logic [STREAM_W-1:0]   gov_stream_release_stream;
  logic                  gov_done_valid;
  logic [STREAM_W-1:0]   gov_done_stream;
  logic                  gov_error_valid;
  logic [STREAM_W-1:0]   gov_error_stream;
  logic                  stream_gov_open_mbist;
  logic                  gov_stream_pause_valid;
  logic [STREAM_W-1:0]   gov_stream_pause_stream;
  logic                  gov_stream_resume_valid;
  logic [STREAM_W-1:0]   gov_stream_resume_stream;
  logic                  gov_paused_valid;
  logic [STREAM_W-1:0]   gov_paused_stream;
  logic [STREAMS-1:0]    msg_gov_paused_busy;
  logic [STREAM_W-1:0]   stats_stream;
  fz_stream_state_e      gov_stats_state;
  logic                  stats_gov_clear_valid;
  logic [STREAM_W-1:0]   stats_gov_clear_stream;

  fz_stream_ctrl u_dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .bridge_stream_valid      (bridge_stream_valid),
    .stream_bridge_ready      (stream_bridge_ready),
    .bridge_stream_data       (bridge_stream_data),
    .bridge_stream_head       (bridge_stream_head),
    .bridge_stream_tail       (bridge_stream_tail),
    .bridge_inject_valid      (bridge_inject_valid),
    .inject_bridge_ready      (inject_bridge_ready),
    .bridge_inject_data       (bridge_inject_data),
    .bridge_inject_head       (bridge_inject_head),
    .bridge_inject_tail       (bridge_inject_tail),
    .dist_inject_valid        (dist_inject_valid),
    .inject_dist_ready        (inject_dist_ready),
    .dist_inject_data         (dist_inject_data),
    .dist_inject_head         (dist_inject_head),
    .dist_inject_tail         (dist_inject_tail),
    .ctrl_mesh_flit           (ctrl_mesh_flit),
    .mesh_ctrl_credit         (mesh_ctrl_credit),
    .msg_egress_valid         (msg_egress_valid),
    .egress_msg_ready         (egress_msg_ready),
    .msg_egress_msg           (msg_egress_msg),
    .egress_msg_held          (egress_msg_held),
    .stream_regs_errors       (stream_regs_errors),
    .regs_stream_req          (regs_stream_req),
    .stream_regs_rsp          (stream_regs_rsp),
    .sink_stats_valid         (sink_stats_valid),
    .sink_stats_stream        (sink_stats_stream),
    .sink_stats_drop          (sink_stats_drop),
    .sink_stats_counts        (sink_stats_counts),
    .stream_gov_open_valid    (stream_gov_open_valid),
    .stream_gov_open_stream   (stream_gov_open_stream),
    .stream_gov_open_addr     (stream_gov_open_addr),
    .stream_gov_open_weight   (stream_gov_open_weight),
    .stream_gov_open_mbist    (stream_gov_open_mbist),
    .stream_gov_end_valid     (stream_gov_end_valid),
    .stream_gov_end_stream    (stream_gov_end_stream),
    .gov_stream_admit_valid   (gov_stream_admit_valid),
    .gov_stream_admit_stream  (gov_stream_admit_stream),
    .gov_stream_abort_valid   (gov_stream_abort_valid),
    .gov_stream_abort_stream  (gov_stream_abort_stream),
    .gov_stream_release_valid (gov_stream_release_valid),
    .gov_stream_release_stream(gov_stream_release_stream),
    .gov_done_valid           (gov_done_valid),
    .gov_done_stream          (gov_done_stream),
    .gov_error_valid          (gov_error_valid),
    .gov_error_stream         (gov_error_stream),
    .gov_stream_pause_valid   (gov_stream_pause_valid),
    .gov_stream_pause_stream  (gov_stream_pause_stream),
    .gov_stream_resume_valid  (gov_stream_resume_valid),
    .gov_stream_resume_stream (gov_stream_resume_stream),
    .gov_paused_valid         (gov_paused_valid),
    .gov_paused_stream        (gov_paused_stream),
    .msg_gov_paused_busy      (msg_gov_paused_busy),
    .stats_stream             (stats_stream),
    .gov_stats_state          (gov_stats_state),
    .gov_stats_held           (1'b0),
    .gov_stats_done_left      (9'd0),
    .gov_stats_admit_stamp    (32'd0),
    .gov_stats_end_stamp      (32'd0),
    .gov_stats_now            (32'd0),
    .gov_stats_weight         (16'd0),
    .gov_stats_paused_cycles  (32'd0),
    .gov_stats_flagged        (1'b0),
    .stats_gov_clear_valid    (stats_gov_clear_valid),
    .stats_gov_clear_stream   (stats_gov_clear_stream)
  );

  // Egress of the port bridge, with messages only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(EGRESS_WORDS+1)-1:0] egress_sink_free;
  logic [$clog2(EGRESS_WORDS+1)-1:0] egress_merge_room;
  logic                              egress_regs_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  fz_port_egress u_egress (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .m_axis_tvalid             (m_axis_tvalid),
    .m_axis_tready             (m_axis_tready),
    .m_axis_tdata              (m_axis_tdata),
    .m_axis_tlast              (m_axis_tlast),
    .sink_egress_valid         (1'b0),
    .sink_egress_data          ('0),
    .sink_egress_last          (1'b0),
    .sink_egress_reserved      (1'b0),
    .egress_sink_free          (egress_sink_free),
    .msg_egress_valid          (msg_egress_valid),
    .egress_msg_ready          (egress_msg_ready),
    .msg_egress_msg            (msg_egress_msg),
    .egress_msg_held           (egress_msg_held),
    .merge_egress_reserve      (1'b0),
    .merge_egress_reserve_words(4'd0),
    .egress_merge_room         (egress_merge_room),
    .egress_regs_drop          (egress_regs_drop)
  );

  // Test state
  typedef logic [31:0] packet_t[$];

  int unsigned          seed;
  int unsigned          cycle;
  int unsigned          checks;
  int unsigned          errors;

  // Ingress flit queue
  logic [33:0]          ingress_q[$];
  logic [33:0]          bridge_inject_q[$];
  packet_t              bridge_expected[$];
  logic [1:0]           bridge_expected_vc[$];
  int unsigned          bridge_seen;
  int unsigned          ingress_taken;

  // Reference model per stream
  bit                   model_open[STREAMS];
  bit                   model_closed[STREAMS];
  fz_mcast_addr_t       model_addr[STREAMS];
  logic [31:0]          model_word0[STREAMS];
  logic [31:0]          model_word1[STREAMS];
  packet_t              model_data[STREAMS][$];
  int                   model_mesh_phase[STREAMS];
  int                   tester_credits[STREAMS];
  int unsigned          data_sent[STREAMS];
  int unsigned          flits_sent[STREAMS];
  int unsigned          data_seen[STREAMS];
  int unsigned          credits_back[STREAMS];
  int unsigned          admitted_events[STREAMS];
  int unsigned          done_events[STREAMS];
  int unsigned          rejected_events[STREAMS];
  int unsigned          end_pulses[STREAMS];
  int unsigned          open_pulses[STREAMS];
  int unsigned          setup_cycle[STREAMS];
  int unsigned          data_cycle[STREAMS][$];
  int unsigned          data_bits[STREAMS][$];
  int unsigned          data_head_cycle[STREAMS][$];
  int unsigned          abort_markers[STREAMS];
  int unsigned          pause_markers[STREAMS];
  int unsigned          resume_markers[STREAMS];
  int unsigned          paused_events[STREAMS];
  int unsigned          resumed_events[STREAMS];
  int unsigned          data_at_pause[STREAMS];
  bit                   model_mbist[STREAMS];
  bit                   model_pausing[STREAMS];
  bit                   model_resumed[STREAMS];
  int unsigned          mesh_head_cycle;
  bit                   mesh_credit_hold;
  fz_stream_state_e     model_state[STREAMS];
  int unsigned          bad_command_count;
  int unsigned          no_stream_count;

  // Abort of each stream as requested, kept for a reopen that comes before the marker
  bit                   abort_requested[STREAMS];
  bit                   abort_reopened[STREAMS];
  fz_mcast_addr_t       abort_addr[STREAMS];
  logic [31:0]          abort_word0[STREAMS];

  // Tile (0,0) as its node takes the link order. A node does not check the stream of a
  // marker, so an abort ends whatever stream runs.
  localparam logic [3:0] TILE_TYPE = 4'd0;
  bit                   tile_model_on;
  bit                   tile_running;
  int                   tile_stream;
  int unsigned          tile_taken[STREAMS];
  int unsigned          tile_dropped;
  int unsigned          tile_end_done[STREAMS];
  int unsigned          tile_abort_done[STREAMS];

  // Mesh side
  logic [31:0]          mesh_packet[$];
  int unsigned          mesh_flits;
  int unsigned          mesh_credit_delay;
  int unsigned          credit_due[$];
  logic [1:0]           credit_vc[$];
  int unsigned          egress_ready_percent;

  // Governor stub requests
  int unsigned          admit_q[$];
  int unsigned          release_q[$];
  int unsigned          abort_q[$];
  int unsigned          pause_q[$];
  int unsigned          resume_q[$];
  int unsigned          paused_event_q[$];

  // Watchdog and clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // Bridge driver, one flit per cycle while the queue holds flits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_stream_valid <= 1'b0;
      bridge_stream_data <= '0;
      bridge_stream_head <= 1'b0;
      bridge_stream_tail <= 1'b0;
    end else begin
      if (bridge_stream_valid && stream_bridge_ready) begin
        void'(ingress_q.pop_front());
        ingress_taken++;
      end
      if (ingress_q.size() != 0) begin
        bridge_stream_valid <= 1'b1;
        {bridge_stream_head, bridge_stream_tail, bridge_stream_data} <= ingress_q[0];
      end else begin
        bridge_stream_valid <= 1'b0;
      end
    end
  end

  // Mesh model: credits come back after a fixed delay per flit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mesh_ctrl_credit <= '0;
      credit_due.delete();
      credit_vc.delete();
    end else begin
      fz_credit_t credit;
      credit = '0;
      // Return at most one credit per VC and cycle; later ones wait for the next cycle
      while (!mesh_credit_hold && (credit_due.size() != 0) && (credit_due[0] <= cycle)
             && !credit[credit_vc[0]]) begin
        credit[credit_vc[0]] = 1'b1;
        void'(credit_due.pop_front());
        void'(credit_vc.pop_front());
      end
      mesh_ctrl_credit <= credit;
      if (ctrl_mesh_flit.valid) begin
        credit_due.push_back(cycle + mesh_credit_delay);
        credit_vc.push_back(ctrl_mesh_flit.vc);
      end
    end
  end

  // Mesh monitor against the reference model
  always @(posedge clk) begin
    if (rst_n && ctrl_mesh_flit.valid) begin
      mesh_flits++;
      check(ctrl_mesh_flit.head == (mesh_packet.size() == 0), "mesh head framing");
      if (ctrl_mesh_flit.head) mesh_head_cycle = cycle;
      mesh_packet.push_back(ctrl_mesh_flit.data);
      if (ctrl_mesh_flit.tail) begin
        mesh_packet_done(ctrl_mesh_flit.vc);
        mesh_packet.delete();
      end
    end
  end

  task automatic mesh_packet_done(input logic [1:0] vc);
    fz_header_t header;
    int         stream;
    header = fz_header_t'(mesh_packet[0]);
    stream = int'(header.stream);
    check(header.length == 3'(mesh_packet.size() - 1), "mesh length field");
    if (header.pkt_class == CLASS_SCAN) begin
      packet_t expected;
      check(vc == VC_MCAST, "data on the multicast VC");
      check(model_mesh_phase[stream] == 1, $sformatf("data of stream %0d after setup, before end and not paused",
            stream));
      if (model_data[stream].size() == 0) begin
        check(1'b0, $sformatf("unexpected data packet for stream %0d", stream));
      end else begin
        expected = model_data[stream].pop_front();
        check(expected.size() == mesh_packet.size(), "data packet size");
        for (int word = 0; word < expected.size() && word < mesh_packet.size(); word++) begin
          check(expected[word] == mesh_packet[word],
                $sformatf("stream %0d word %0d %h expected %h", stream, word, mesh_packet[word], expected[word]));
        end
        if (tile_model_on) tile_take(header, MARKER_NONE, 1'b1);
        data_seen[stream]++;
        data_cycle[stream].push_back(cycle);
        data_bits[stream].push_back(32 * (mesh_packet.size() - 1));
        data_head_cycle[stream].push_back(mesh_head_cycle);
      end
    end else if (header.pkt_class == CLASS_STREAM) begin
      fz_stream_word0_t word0;
      check(vc == VC_MCAST, "marker on the multicast VC");
      word0 = fz_stream_word0_t'(mesh_packet[1]);
      if (word0.kind == MARKER_ABORT) begin
        check(header.addressing == abort_addr[stream],
              $sformatf("abort marker of stream %0d addressed as the use that timed out", stream));
      end else begin
        check(header.addressing == model_addr[stream], "marker addressing");
      end
      if (tile_model_on) tile_take(header, fz_marker_e'(word0.kind), 1'b0);
      case (word0.kind)
        MARKER_SETUP: begin
          check(model_mesh_phase[stream] == 0, "setup first");
          check(mesh_packet.size() == 3, "setup length");
          check({4'(MARKER_SETUP), model_word0[stream][27:0]} == mesh_packet[1], "setup word 0");
          check(model_word1[stream] == mesh_packet[2], "setup word 1");
          model_mesh_phase[stream] = 1;
          setup_cycle[stream] = cycle;
        end
        MARKER_END: begin
          check(model_mesh_phase[stream] == 1, "end after setup");
          check(model_closed[stream], "end only after CLOSE");
          check(model_data[stream].size() == 0, $sformatf("end after the last data of stream %0d", stream));
          model_mesh_phase[stream] = 2;
        end
        MARKER_PAUSE: begin
          check(model_pausing[stream], $sformatf("pause marker of stream %0d only after a pause", stream));
          check((model_mesh_phase[stream] == 1) || (model_mbist[stream] && (model_mesh_phase[stream] == 2)),
                $sformatf("pause marker of stream %0d after setup, and after end only for MBIST", stream));
          check(mesh_packet.size() == 2, "pause length");
          check({4'(MARKER_PAUSE), model_word0[stream][27:0]} == mesh_packet[1], "pause word 0");
          pause_markers[stream]++;
          data_at_pause[stream] = data_seen[stream];
          model_mesh_phase[stream] = (model_mesh_phase[stream] == 2) ? 5 : 4;
        end
        MARKER_RESUME: begin
          check(model_resumed[stream], $sformatf("resume marker of stream %0d only after a resume", stream));
          check(model_mesh_phase[stream] inside {4, 5}, $sformatf("resume of stream %0d after its pause", stream));
          check(mesh_packet.size() == 2, "resume length");
          check({4'(MARKER_RESUME), model_word0[stream][27:0]} == mesh_packet[1], "resume word 0");
          resume_markers[stream]++;
          model_resumed[stream] = 1'b0;
          model_mesh_phase[stream] = (model_mesh_phase[stream] == 5) ? 2 : 1;
        end
        MARKER_ABORT: begin
          check(abort_requested[stream], $sformatf("abort marker of stream %0d only after its request", stream));
          check(mesh_packet.size() == 2, "abort length");
          check({4'(MARKER_ABORT), abort_word0[stream][27:0]} == mesh_packet[1], "abort word 0");
          if (abort_reopened[stream]) begin
            check(model_mesh_phase[stream] == 0,
                  $sformatf("abort of the previous use of stream %0d ahead of the reopened stream", stream));
          end else begin
            check(model_mesh_phase[stream] == 2, $sformatf("abort of stream %0d after its end marker", stream));
            model_mesh_phase[stream] = 3;
          end
          abort_requested[stream] = 1'b0;
          abort_reopened[stream] = 1'b0;
          abort_markers[stream]++;
        end
        default: check(1'b0, "unknown marker");
      endcase
    end else if (header.pkt_class inside {CLASS_MC_WRITE, CLASS_UC_WRITE, CLASS_UC_READ}) begin
      bridge_packet_done(vc);
    end else begin
      check(1'b0, "unexpected class on the link");
    end
  endtask

  // Node of tile (0,0): setup starts a stream, end and abort finish whatever runs
  task automatic tile_take(input fz_header_t header, input fz_marker_e kind, input bit is_data);
    fz_mcast_addr_t addr;
    addr = fz_mcast_addr_t'(header.addressing);
    if ((addr.tx0 != '0) || (addr.ty0 != '0)) return;
    if ((addr.tile_type != 4'd15) && (addr.tile_type != TILE_TYPE)) return;
    if (is_data) begin
      if (tile_running) tile_taken[tile_stream]++;
      else tile_dropped++;
      return;
    end
    case (kind)
      MARKER_SETUP: begin
        tile_running = 1'b1;
        tile_stream = int'(header.stream);
        tile_taken[tile_stream] = 0;
        tile_end_done[tile_stream] = 0;
        tile_abort_done[tile_stream] = 0;
      end
      MARKER_END: begin
        if (tile_running) tile_end_done[tile_stream]++;
        tile_running = 1'b0;
      end
      MARKER_ABORT: begin
        if (tile_running) tile_abort_done[tile_stream]++;
        tile_running = 1'b0;
      end
      default: ;
    endcase
  endtask

  // Compare a register packet with the next one the bridge sent
  task automatic bridge_packet_done(input logic [1:0] vc);
    packet_t expected;
    if (bridge_expected.size() == 0) begin
      check(1'b0, "register packet on the link that the bridge did not send");
      return;
    end
    expected = bridge_expected.pop_front();
    check(vc == bridge_expected_vc.pop_front(), $sformatf(
          "register packet of class %0d on VC %0d", expected[0][31:29], vc));
    check(expected.size() == mesh_packet.size(), $sformatf(
          "register packet of %0d flits, expected %0d", mesh_packet.size(), expected.size()));
    for (int word = 0; word < expected.size() && word < mesh_packet.size(); word++) begin
      check(expected[word] == mesh_packet[word], $sformatf(
            "register packet word %0d %h expected %h", word, mesh_packet[word], expected[word]));
    end
    bridge_seen++;
  endtask

  // Egress port monitor, messages counted as their last beat is taken
  logic [31:0] egress_words[$];

  task automatic egress_message_done();
    fz_header_t     header;
    fz_ucast_addr_t address;
    fz_resp_e       subtype;
    logic [7:0]     aux;
    logic [31:0]    payload;
    int             stream;
    header = fz_header_t'(egress_words[0]);
    address = fz_ucast_addr_t'(header.addressing);
    subtype = fz_resp_e'(address.field[11:8]);
    aux = address.field[7:0];
    stream = int'(header.stream);
    payload = (egress_words.size() > 1) ? egress_words[1] : '0;
    check(header.pkt_class == CLASS_RESPONSE, "egress message is a response");
    check(egress_words.size() == int'(header.length) + 1, "egress message length");
    if (subtype == RESP_CREDIT) begin
      check(header.length == 3'd1, "credit payload");
      tester_credits[stream] += int'(payload);
      credits_back[stream] += payload;
      check(tester_credits[stream] <= STREAM_START_CREDITS, "credits never above four");
      check(credits_back[stream] <= data_sent[stream], "credits only for sent packets");
    end else if (subtype == RESP_EVENT) begin
      case (fz_event_e'(aux))
        EVENT_ADMITTED: begin
          check(model_state[stream] != STREAM_QUEUED, "admitted event only after admission");
          check(model_mesh_phase[stream] >= 1,
                $sformatf("admitted event of stream %0d after its setup marker left on the link", stream));
          admitted_events[stream]++;
        end
        EVENT_PAUSED: begin
          check(paused_events[stream] == resumed_events[stream], "paused event after a resumed event");
          paused_events[stream]++;
        end
        EVENT_RESUMED: begin
          check(paused_events[stream] == resumed_events[stream] + 1, "resumed event after its paused event");
          check(resume_markers[stream] == resumed_events[stream] + 1,
                $sformatf("resumed event of stream %0d after its resume marker left on the link", stream));
          resumed_events[stream]++;
        end
        EVENT_DONE: done_events[stream]++;
        EVENT_REJECTED: rejected_events[stream]++;
        default: check(1'b0, "unexpected event");
      endcase
    end else begin
      check(1'b0, "unexpected message subtype");
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tready <= 1'b0;
      egress_words.delete();
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        egress_words.push_back(m_axis_tdata);
        if (m_axis_tlast) begin
          egress_message_done();
          egress_words.delete();
        end
      end
      m_axis_tready <= ($urandom_range(99) < egress_ready_percent);
    end
  end

  // Error pulses and end notifications
  always @(posedge clk) begin
    if (rst_n) begin
      if (stream_regs_errors.bad_command) bad_command_count++;
      if (stream_regs_errors.no_stream) no_stream_count++;
      if (stream_gov_end_valid) end_pulses[stream_gov_end_stream]++;
      if (stream_gov_open_valid) begin
        open_pulses[stream_gov_open_stream]++;
        check(stream_gov_open_mbist == model_mbist[stream_gov_open_stream], "mode given to the governor at OPEN");
      end
    end
  end

  // Governor stub
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gov_stream_admit_valid <= 1'b0;
      gov_stream_admit_stream <= '0;
      gov_stream_release_valid <= 1'b0;
      gov_stream_release_stream <= '0;
      gov_stream_abort_valid <= 1'b0;
      gov_stream_abort_stream <= '0;
      gov_done_valid <= 1'b0;
      gov_done_stream <= '0;
      gov_error_valid <= 1'b0;
      gov_error_stream <= '0;
      gov_stream_pause_valid <= 1'b0;
      gov_stream_pause_stream <= '0;
      gov_stream_resume_valid <= 1'b0;
      gov_stream_resume_stream <= '0;
      gov_paused_valid <= 1'b0;
      gov_paused_stream <= '0;
    end else begin
      gov_stream_pause_valid <= (pause_q.size() != 0);
      if (pause_q.size() != 0) begin
        gov_stream_pause_stream <= STREAM_W'(pause_q[0]);
        model_pausing[pause_q[0]] = 1'b1;
        model_state[pause_q[0]] = STREAM_PAUSING;
        void'(pause_q.pop_front());
      end
      gov_stream_resume_valid <= (resume_q.size() != 0);
      if (resume_q.size() != 0) begin
        gov_stream_resume_stream <= STREAM_W'(resume_q[0]);
        model_pausing[resume_q[0]] = 1'b0;
        model_resumed[resume_q[0]] = 1'b1;
        model_state[resume_q[0]] = STREAM_ADMITTED;
        void'(resume_q.pop_front());
      end
      gov_paused_valid <= (paused_event_q.size() != 0);
      if (paused_event_q.size() != 0) begin
        gov_paused_stream <= STREAM_W'(paused_event_q[0]);
        model_state[paused_event_q[0]] = STREAM_PAUSED;
        void'(paused_event_q.pop_front());
      end
      gov_stream_admit_valid <= (admit_q.size() != 0);
      if (admit_q.size() != 0) begin
        gov_stream_admit_stream <= STREAM_W'(admit_q[0]);
        model_state[admit_q[0]] = STREAM_ADMITTED;
        void'(admit_q.pop_front());
      end
      gov_stream_release_valid <= (release_q.size() != 0);
      gov_done_valid <= (release_q.size() != 0);
      if (release_q.size() != 0) begin
        gov_stream_release_stream <= STREAM_W'(release_q[0]);
        gov_done_stream <= STREAM_W'(release_q[0]);
        model_state[release_q[0]] = STREAM_DONE;
        model_open[release_q[0]] = 1'b0;
        model_pausing[release_q[0]] = 1'b0;
        void'(release_q.pop_front());
      end
      gov_stream_abort_valid <= (abort_q.size() != 0);
      if (abort_q.size() != 0) begin
        gov_stream_abort_stream <= STREAM_W'(abort_q[0]);
        abort_requested[abort_q[0]] = 1'b1;
        abort_reopened[abort_q[0]] = 1'b0;
        abort_addr[abort_q[0]] = model_addr[abort_q[0]];
        abort_word0[abort_q[0]] = model_word0[abort_q[0]];
        void'(abort_q.pop_front());
      end
    end
  end

  assign gov_stats_state = model_state[stats_stream];

  // Bridge register packet driver, one flit per cycle while the queue holds flits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_inject_valid <= 1'b0;
      bridge_inject_data <= '0;
      bridge_inject_head <= 1'b0;
      bridge_inject_tail <= 1'b0;
    end else begin
      if (bridge_inject_valid && inject_bridge_ready) begin
        void'(bridge_inject_q.pop_front());
      end
      if (bridge_inject_q.size() != 0) begin
        bridge_inject_valid <= 1'b1;
        {bridge_inject_head, bridge_inject_tail, bridge_inject_data} <= bridge_inject_q[0];
      end else begin
        bridge_inject_valid <= 1'b0;
      end
    end
  end

  // Idle source
  assign dist_inject_valid = 1'b0;
  assign dist_inject_data = '0;
  assign dist_inject_head = 1'b0;
  assign dist_inject_tail = 1'b0;

  // Packet helpers
  function automatic logic [31:0] make_header(input fz_class_e packet_class, input int length,
                                              input logic [19:0] addressing, input int stream);
    fz_header_t header;
    header.pkt_class = packet_class;
    header.length = 3'(length);
    header.addressing = addressing;
    header.stream = STREAM_W'(stream);
    return header;
  endfunction

  function automatic fz_mcast_addr_t random_rect();
    fz_mcast_addr_t addr;
    logic [3:0] a;
    logic [3:0] b;
    a = 4'($urandom_range(TILE_GRID_DIM - 1));
    b = 4'($urandom_range(TILE_GRID_DIM - 1));
    addr.tx0 = (a < b) ? a : b;
    addr.tx1 = (a < b) ? b : a;
    a = 4'($urandom_range(TILE_GRID_DIM - 1));
    b = 4'($urandom_range(TILE_GRID_DIM - 1));
    addr.ty0 = (a < b) ? a : b;
    addr.ty1 = (a < b) ? b : a;
    addr.tile_type = 4'($urandom_range(15));
    return addr;
  endfunction

  task automatic push_packet(input logic [31:0] words[$]);
    for (int word = 0; word < words.size(); word++) begin
      ingress_q.push_back({(word == 0), (word == words.size() - 1), words[word]});
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_ingress_empty();
    while (ingress_q.size() != 0) @(posedge clk);
    wait_cycles(4);
  endtask

  function automatic fz_mcast_addr_t make_rect(input int tx0, input int ty0, input int tx1, input int ty1);
    fz_mcast_addr_t addr;
    addr.tx0 = 4'(tx0);
    addr.ty0 = 4'(ty0);
    addr.tx1 = 4'(tx1);
    addr.ty1 = 4'(ty1);
    addr.tile_type = 4'd15;
    return addr;
  endfunction

  // Model of an accepted OPEN
  task automatic model_open_stream(input int stream, input fz_mcast_addr_t addr, input logic [31:0] word0,
                                   input logic [31:0] word1, input bit mbist);
    model_open[stream] = 1'b1;
    model_closed[stream] = 1'b0;
    model_addr[stream] = addr;
    model_word0[stream] = word0;
    model_word1[stream] = word1;
    model_mbist[stream] = mbist;
    admitted_events[stream] = 0;
    model_pausing[stream] = 1'b0;
    model_resumed[stream] = 1'b0;
    pause_markers[stream] = 0;
    resume_markers[stream] = 0;
    paused_events[stream] = 0;
    resumed_events[stream] = 0;
    model_mesh_phase[stream] = 0;
    model_data[stream].delete();
    tester_credits[stream] = STREAM_START_CREDITS;
    data_sent[stream] = 0;
    flits_sent[stream] = 0;
    data_seen[stream] = 0;
    credits_back[stream] = 0;
    data_cycle[stream].delete();
    data_bits[stream].delete();
    data_head_cycle[stream].delete();
    model_state[stream] = STREAM_QUEUED;
    if (abort_requested[stream]) abort_reopened[stream] = 1'b1;
  endtask

  // OPEN packet words
  function automatic packet_t open_words(input int stream, input fz_mcast_addr_t addr, input int divisor,
                                         input fz_format_e format, input int shift_count, input int window,
                                         input bit mbist);
    fz_stream_word0_t word0;
    fz_stream_word1_t word1;
    word0 = '0;
    word0.kind = CMD_OPEN;
    word0.mode = mbist ? MODE_MBIST : MODE_SCAN;
    word0.format = format;
    word0.compare_en = 1'b1;
    word0.divisor = 5'(divisor);
    word0.weight = 8'($urandom_range(1, 255));
    word1.capture_window = 16'(window);
    word1.shift_count = 16'(shift_count);
    return '{make_header(CLASS_STREAM, 2, addr, stream), word0, word1};
  endfunction

  // Commands
  task automatic send_open(input int stream, input int divisor, input fz_format_e format,
                           input int shift_count, input int window, input bit expect_ok,
                           input bit mbist = 1'b0);
    send_open_at(stream, random_rect(), divisor, format, shift_count, window, expect_ok, mbist);
  endtask

  task automatic send_open_at(input int stream, input fz_mcast_addr_t addr, input int divisor,
                              input fz_format_e format, input int shift_count, input int window,
                              input bit expect_ok, input bit mbist = 1'b0);
    packet_t words;
    words = open_words(stream, addr, divisor, format, shift_count, window, mbist);
    if (expect_ok) model_open_stream(stream, addr, words[1], words[2], mbist);
    push_packet(words);
  endtask

  task automatic send_close(input int stream, input bit expect_ok);
    fz_stream_word0_t word0;
    logic [31:0]      words[$];
    word0 = '0;
    word0.kind = CMD_CLOSE;
    words = '{make_header(CLASS_STREAM, 1, random_rect(), stream), word0};
    if (expect_ok) begin
      model_closed[stream] = 1'b1;
    end
    push_packet(words);
  endtask

  // Data packet; the model expects it only for an open stream
  task automatic send_data(input int stream, input int length, input bit use_credit);
    logic [31:0] words[$];
    packet_t     expected;
    if (use_credit) begin
      while (tester_credits[stream] == 0) @(posedge clk);
      tester_credits[stream]--;
    end
    words.push_back(make_header(CLASS_SCAN, length, random_rect(), stream));
    expected.push_back(make_header(CLASS_SCAN, length, model_addr[stream], stream));
    for (int word = 0; word < length; word++) begin
      logic [31:0] value;
      value = $urandom();
      words.push_back(value);
      expected.push_back(value);
    end
    if (!use_credit && model_open[stream] && !model_closed[stream]) begin
      tester_credits[stream]--;
    end
    if (model_open[stream] && !model_closed[stream]) begin
      model_data[stream].push_back(expected);
      data_sent[stream]++;
      flits_sent[stream] += length + 1;
    end
    push_packet(words);
  endtask

  // Register window read
  task automatic read_stream_word(input int stream, input int word, output logic [31:0] value,
                                  output logic error);
    regs_stream_req.valid = 1'b1;
    regs_stream_req.write = 1'b0;
    regs_stream_req.addr = REG_STREAM_WINDOW + APB_ADDR_W'(64 * stream + 4 * word);
    regs_stream_req.wdata = '0;
    do @(posedge clk); while (!stream_regs_rsp.ready);
    value = stream_regs_rsp.rdata;
    error = stream_regs_rsp.error;
    regs_stream_req = '0;
  endtask

  task automatic wait_stream_end(input int stream);
    int unsigned limit;
    limit = cycle + 50000;
    while ((model_mesh_phase[stream] < 2) && (cycle < limit)) @(posedge clk);
    check(model_mesh_phase[stream] == 2, $sformatf("stream %0d reached its end marker", stream));
  endtask

  task automatic finish_stream(input int stream);
    wait_stream_end(stream);
    wait_cycles(20);
    release_q.push_back(stream);
    wait_cycles(40);
  endtask

  // Statistics words 1 and 2 against the model
  task automatic check_injection_counts(input int stream);
    logic [31:0] value;
    logic        error;
    read_stream_word(stream, 1, value, error);
    check(!error && (value == data_sent[stream]), $sformatf("packets injected of stream %0d: %0d expected %0d",
                                                           stream, value, data_sent[stream]));
    read_stream_word(stream, 2, value, error);
    check(!error && (value == flits_sent[stream]), $sformatf("flits injected of stream %0d: %0d expected %0d",
                                                            stream, value, flits_sent[stream]));
  endtask

  // Phase 1: several streams with random packets, credits and order
  task automatic phase_order();
    int streams[$];
    $display("phase 1: order, markers and credits over %0d streams", 4);
    egress_ready_percent = 50;
    mesh_credit_delay = $urandom_range(1, 6);
    for (int index = 0; index < 4; index++) begin
      streams.push_back(index * 9 + 1);
      send_open(streams[index], $urandom_range(2, 16), fz_format_e'($urandom_range(1)),
                $urandom_range(4, 40), $urandom_range(0, 12), 1'b1);
    end
    wait_ingress_empty();
    foreach (streams[index]) admit_q.push_back(streams[index]);
    for (int packet = 0; packet < 12; packet++) begin
      foreach (streams[index]) send_data(streams[index], $urandom_range(0, 7), 1'b1);
    end
    foreach (streams[index]) send_close(streams[index], 1'b1);
    foreach (streams[index]) begin
      finish_stream(streams[index]);
      check(data_seen[streams[index]] == 12, "every data packet injected");
      check(credits_back[streams[index]] == 12, "every credit returned");
      check(admitted_events[streams[index]] == 1, "one admitted event");
      check(done_events[streams[index]] == 1, "one done event");
      check(end_pulses[streams[index]] == 1, "end reported to the governor");
      check_injection_counts(streams[index]);
    end
  endtask

  // Phase 2: a packet without credit is held until a credit appears
  task automatic phase_hold();
    int          stream;
    int unsigned held_cycles;
    int unsigned taken_before;
    $display("phase 2: packet without credit held at ingress");
    egress_ready_percent = 100;
    stream = 40;
    send_open(stream, 4, FORMAT_COMPARE, 16, 4, 1'b1);
    wait_ingress_empty();
    for (int packet = 0; packet < 4; packet++) send_data(stream, 7, 1'b1);
    send_data(stream, 3, 1'b0);
    wait_cycles(60);
    taken_before = ingress_taken;
    held_cycles = 0;
    for (int step = 0; step < 200; step++) begin
      @(posedge clk);
      if (bridge_stream_valid && !stream_bridge_ready) held_cycles++;
    end
    check(held_cycles == 200, $sformatf("ingress held without credit (%0d of 200 cycles)", held_cycles));
    check(ingress_taken == taken_before, "nothing taken while held");
    check(data_seen[stream] == 0, "nothing injected before admission");
    admit_q.push_back(stream);
    wait_ingress_empty();
    send_close(stream, 1'b1);
    finish_stream(stream);
    check(data_seen[stream] == 5, "held packet injected after a credit returned");
    check(credits_back[stream] == 5, "five credits returned");
  endtask

  // Phase 3: commands and data that must be dropped
  task automatic phase_errors();
    int unsigned bad_before;
    int unsigned none_before;
    int          stream;
    $display("phase 3: bad commands and data for streams that are not open");
    egress_ready_percent = 100;
    bad_before = bad_command_count;
    none_before = no_stream_count;
    stream = 50;
    send_data(51, 5, 1'b0);
    send_data(1, 2, 1'b0);
    send_open(stream, 8, FORMAT_LOAD_ONLY, 8, 0, 1'b1);
    send_open(stream, 8, FORMAT_LOAD_ONLY, 8, 0, 1'b0);
    send_close(52, 1'b0);
    send_open(53, 1, FORMAT_COMPARE, 8, 0, 1'b0);
    begin
      logic [31:0] words[$];
      words = '{make_header(CLASS_STREAM, 1, random_rect(), 54), 32'h7000_0000};
      push_packet(words);
    end
    wait_ingress_empty();
    wait_cycles(20);
    check(no_stream_count - none_before == 2, "data for streams not open counted");
    check(bad_command_count - bad_before == 4, $sformatf("bad commands counted (%0d)", bad_command_count - bad_before));
    check(rejected_events[stream] == 1, "second OPEN rejected on egress");
    check(rejected_events[53] == 1, "OPEN with a bad divisor rejected on egress");
    check(rejected_events[52] == 0, "no rejected event for CLOSE");
    admit_q.push_back(stream);
    send_data(stream, 4, 1'b1);
    send_close(stream, 1'b1);
    send_data(stream, 4, 1'b0);
    finish_stream(stream);
    check(no_stream_count - none_before == 3, "data after CLOSE counted");
    check(data_seen[stream] == 1, "only data before CLOSE injected");
  endtask

  // Phase 4: one flit per cycle into and out of the buffer
  task automatic phase_throughput();
    int          streams[$];
    int unsigned start_cycle;
    int unsigned start_taken;
    int unsigned start_mesh;
    real         in_rate;
    real         out_rate;
    $display("phase 4: one flit per cycle in and out of the buffer");
    egress_ready_percent = 100;
    // Router (0,0) reads its input at once, which gives the four-cycle credit loop
    mesh_credit_delay = 0;
    for (int index = 0; index < 8; index++) begin
      streams.push_back(20 + index);
      send_open(streams[index], 2, FORMAT_COMPARE, 1000, 0, 1'b1);
    end
    wait_ingress_empty();
    foreach (streams[index]) admit_q.push_back(streams[index]);
    wait_cycles(20);
    fork
      begin
        for (int packet = 0; packet < 60; packet++) begin
          foreach (streams[index]) send_data(streams[index], 7, 1'b1);
        end
      end
      begin
        wait_cycles(300);
        start_cycle = cycle;
        start_taken = ingress_taken;
        start_mesh = mesh_flits;
        wait_cycles(2000);
        in_rate = real'(ingress_taken - start_taken) / real'(cycle - start_cycle);
        out_rate = real'(mesh_flits - start_mesh) / real'(cycle - start_cycle);
        $display("  ingress %0.3f flits per cycle, mesh %0.3f flits per cycle", in_rate, out_rate);
        check(in_rate >= 0.97, $sformatf("ingress rate %0.3f", in_rate));
        check(out_rate >= 0.97, $sformatf("mesh rate %0.3f", out_rate));
      end
    join
    foreach (streams[index]) send_close(streams[index], 1'b1);
    foreach (streams[index]) begin
      finish_stream(streams[index]);
      check(data_seen[streams[index]] == 60, "throughput packets all injected");
    end
  endtask

  // Phase 5: injection paced to the consumption rate with a three-packet lead
  task automatic phase_pacing();
    int          stream;
    int          divisor;
    int          shift_count;
    int          window;
    fz_format_e  format;
    real         record_bits;
    real         rate;
    real         measured;
    int unsigned bits;
    int          first;
    int          last;
    real         allowed;
    $display("phase 5: pacing");
    egress_ready_percent = 100;
    mesh_credit_delay = 3;
    stream = 60;
    divisor = $urandom_range(2, 16);
    shift_count = $urandom_range(8, 200);
    window = $urandom_range(0, 60);
    format = fz_format_e'($urandom_range(1));
    record_bits = (format == FORMAT_LOAD_ONLY) ? 8.0 : 24.0;
    rate = record_bits * shift_count / (shift_count * divisor + window);
    send_open(stream, divisor, format, shift_count, window, 1'b1);
    wait_ingress_empty();
    admit_q.push_back(stream);
    for (int packet = 0; packet < 40; packet++) send_data(stream, 7, 1'b1);
    send_close(stream, 1'b1);
    finish_stream(stream);
    check(data_seen[stream] == 40, "paced packets all injected");
    first = 8;
    last = 39;
    bits = 0;
    for (int packet = first; packet < last; packet++) bits += data_bits[stream][packet];
    measured = real'(bits) / real'(data_cycle[stream][last] - data_cycle[stream][first]);
    $display("  divisor %0d, shift count %0d, window %0d, %0d-bit records: %0.3f bits per cycle, expected %0.3f",
             divisor, shift_count, window, int'(record_bits), measured, rate);
    check((measured > rate * 0.95) && (measured < rate * 1.05),
          $sformatf("pacing rate %0.3f against %0.3f", measured, rate));
    // Lead: injected bits never run more than three packets (plus one in flight) ahead
    bits = 0;
    for (int packet = 0; packet < 40; packet++) begin
      bits += data_bits[stream][packet];
      allowed = rate * (data_cycle[stream][packet] - setup_cycle[stream]) + LEAD_BITS + 224.0;
      check(real'(bits) <= allowed, $sformatf("lead at packet %0d: %0d bits, allowed %0.1f", packet, bits, allowed));
    end
  endtask

  // Phase 6: statistics from responses, abort marker and reopen
  task automatic phase_stats();
    int          stream;
    logic [31:0] value;
    logic        error;
    int unsigned sums[5];
    int unsigned drops;
    $display("phase 6: response statistics, abort marker and reopen");
    stream = 33;
    send_open(stream, 4, FORMAT_COMPARE, 16, 2, 1'b1);
    wait_ingress_empty();
    admit_q.push_back(stream);
    send_data(stream, 6, 1'b1);
    send_close(stream, 1'b1);
    wait_stream_end(stream);
    abort_q.push_back(stream);
    wait_cycles(30);
    check(model_mesh_phase[stream] == 3, "abort marker after the end marker");
    foreach (sums[word]) sums[word] = 0;
    drops = 0;
    for (int response = 0; response < 12; response++) begin
      @(negedge clk);
      sink_stats_valid = 1'b1;
      sink_stats_stream = STREAM_W'(stream);
      sink_stats_drop = (response % 4 == 3);
      for (int word = 0; word < 5; word++) sink_stats_counts[word] = $urandom_range(1000);
      if (sink_stats_drop) begin
        drops++;
      end else begin
        for (int word = 0; word < 5; word++) sums[word] += sink_stats_counts[word];
      end
      @(negedge clk);
      sink_stats_valid = 1'b0;
      repeat (2) @(negedge clk);
    end
    wait_cycles(10);
    for (int word = 5; word <= 10; word++) begin
      int unsigned expected;
      case (word)
        5: expected = sums[0];
        6: expected = sums[1];
        7: expected = sums[2];
        8: expected = sums[3];
        9: expected = drops;
        default: expected = sums[4];
      endcase
      read_stream_word(stream, word, value, error);
      check(!error && (value == expected), $sformatf("statistics word %0d: %0d expected %0d", word, value, expected));
    end
    read_stream_word(stream, 0, value, error);
    check(!error && (value[2:0] == STREAM_ADMITTED) && value[3] && value[4], "state word");
    check_injection_counts(stream);
    release_q.push_back(stream);
    wait_cycles(40);
    send_open(stream, 4, FORMAT_COMPARE, 16, 2, 1'b1);
    wait_ingress_empty();
    wait_cycles(10);
    read_stream_word(stream, 7, value, error);
    check(!error && (value == 0), "statistics cleared at OPEN");
    check_injection_counts(stream);
    admit_q.push_back(stream);
    send_data(stream, 7, 1'b1);
    send_close(stream, 1'b1);
    finish_stream(stream);
    check(data_seen[stream] == 1, "reopened stream injects");
  endtask

  // Phase 7: a release right after the abort request, while the link is stalled
  task automatic phase_abort_release();
    int          stream;
    int          others[$];
    int unsigned rejected_before;
    int unsigned open_before;
    int unsigned limit;
    $display("phase 7: abort marker kept through an early release, stream number held until it leaves");
    egress_ready_percent = 100;
    mesh_credit_delay = 2;
    stream = 35;
    send_open(stream, 4, FORMAT_COMPARE, 16, 2, 1'b1);
    wait_ingress_empty();
    admit_q.push_back(stream);
    send_data(stream, 5, 1'b1);
    send_close(stream, 1'b1);
    wait_stream_end(stream);
    // Fill the link and the descriptor queue with three other streams
    mesh_credit_hold = 1'b1;
    for (int index = 0; index < 3; index++) begin
      others.push_back(36 + index);
      send_open(others[index], 16, FORMAT_LOAD_ONLY, 100, 0, 1'b1);
    end
    wait_ingress_empty();
    foreach (others[index]) admit_q.push_back(others[index]);
    foreach (others[index]) begin
      send_data(others[index], 7, 1'b1);
      send_data(others[index], 7, 1'b1);
    end
    wait_ingress_empty();
    wait_cycles(40);
    // Abort request, then the release of a state word write one cycle later
    abort_q.push_back(stream);
    wait_cycles(1);
    release_q.push_back(stream);
    wait_cycles(10);
    rejected_before = rejected_events[stream];
    open_before = open_pulses[stream];
    send_open(stream, 4, FORMAT_COMPARE, 16, 2, 1'b0);
    wait_ingress_empty();
    wait_cycles(20);
    check(open_pulses[stream] == open_before, "OPEN refused while the abort marker waits");
    check(rejected_events[stream] == rejected_before + 1, "refused OPEN answered with a rejected event");
    mesh_credit_hold = 1'b0;
    limit = cycle + 2000;
    while ((abort_markers[stream] == 0) && (cycle < limit)) @(posedge clk);
    check(abort_markers[stream] == 1, $sformatf("abort marker of stream %0d sent after the early release", stream));
    // The number is free once the marker has left
    send_open(stream, 4, FORMAT_COMPARE, 16, 2, 1'b1);
    wait_ingress_empty();
    check(open_pulses[stream] == open_before + 1, "OPEN accepted after the abort marker left");
    admit_q.push_back(stream);
    send_data(stream, 3, 1'b1);
    send_close(stream, 1'b1);
    finish_stream(stream);
    check(abort_markers[stream] == 1, "no abort marker for the reopened stream");
    foreach (others[index]) begin
      send_close(others[index], 1'b1);
      finish_stream(others[index]);
      check(data_seen[others[index]] == 2, "stalled streams inject every packet");
    end
  endtask

  // Node-time record schedule: slot of record r from the first record on
  function automatic longint record_slot(input longint r, input int divisor, input int shift_count,
                                         input int window);
    return r * divisor + ((shift_count != 0) ? (r / longint'(shift_count)) * window : 0);
  endfunction

  // Phase 8: injection times against the node slot rule, a slow and a fast stream together
  task automatic phase_slot_pacing();
    int         streams[2];
    int         divisor[2];
    int         shift_count[2];
    int         window[2];
    int         record_bits[2];
    int         packets[2];
    fz_format_e format[2];
    $display("phase 8: packet k injected when the node slot of packet k-2 frees, and before it is needed");
    egress_ready_percent = 100;
    mesh_credit_delay = 3;
    // Slow load-only stream and fast compare stream, as two streams sharing a hub
    streams = '{44, 45};
    divisor[0] = $urandom_range(12, 16);
    format[0] = FORMAT_LOAD_ONLY;
    divisor[1] = $urandom_range(2, 3);
    format[1] = FORMAT_COMPARE;
    packets = '{6, 40};
    for (int index = 0; index < 2; index++) begin
      shift_count[index] = $urandom_range(4, 80);
      window[index] = $urandom_range(0, 40);
      record_bits[index] = (format[index] == FORMAT_LOAD_ONLY) ? LOAD_RECORD_BITS : RECORD_BITS;
      send_open(streams[index], divisor[index], format[index], shift_count[index], window[index], 1'b1);
      $display("  stream %0d: divisor %0d, %0d-bit records, shift count %0d, window %0d", streams[index],
               divisor[index], record_bits[index], shift_count[index], window[index]);
    end
    wait_ingress_empty();
    admit_q.push_back(streams[0]);
    admit_q.push_back(streams[1]);
    fork
      for (int packet = 0; packet < packets[0]; packet++) send_data(streams[0], 7, 1'b1);
      for (int packet = 0; packet < packets[1]; packet++) send_data(streams[1], $urandom_range(5, 7), 1'b1);
    join
    send_close(streams[0], 1'b1);
    send_close(streams[1], 1'b1);
    finish_stream(streams[1]);
    finish_stream(streams[0]);
    for (int index = 0; index < 2; index++) begin
      int     stream;
      longint first;
      longint bits_before[$];
      longint total;
      longint min_early;
      longint min_margin;
      stream = streams[index];
      check(data_seen[stream] == packets[index], "slot-paced packets all injected");
      first = longint'(data_head_cycle[stream][0]);
      total = 0;
      foreach (data_bits[stream][packet]) begin
        bits_before.push_back(total);
        total += longint'(data_bits[stream][packet]);
      end
      min_early = 1 << 30;
      min_margin = 1 << 30;
      for (int packet = 2; packet < data_seen[stream]; packet++) begin
        longint freed_record;
        longint needed_record;
        longint freed;
        longint needed;
        longint injected;
        // Slot of packet k-2 frees once the record holding its last bit is shifted
        freed_record = (bits_before[packet - 1] + longint'(record_bits[index]) - 1) /
            longint'(record_bits[index]) - 1;
        // Packet k is needed at the slot of the record holding its first bit
        needed_record = bits_before[packet] / longint'(record_bits[index]);
        freed = first + record_slot(freed_record, divisor[index], shift_count[index], window[index]);
        needed = first + record_slot(needed_record, divisor[index], shift_count[index], window[index]);
        injected = longint'(data_head_cycle[stream][packet]);
        if (injected - freed < min_early) min_early = injected - freed;
        check(injected >= freed, $sformatf("stream %0d packet %0d injected at %0d, its slot frees at %0d", stream,
                                           packet, injected, freed));
        if (data_bits[stream][packet - 1] == 7 * FLIT_W) begin
          if (needed - injected < min_margin) min_margin = needed - injected;
          // The first payload word follows the header by one cycle and is fetched in the next
          check(injected + 2 <= needed, $sformatf("stream %0d packet %0d injected at %0d, needed at %0d",
                                                  stream, packet, injected, needed));
        end
      end
      $display("  stream %0d: %0d packets, earliest injection %0d cycles after the slot frees, head %0d cycles before the need",
               stream, data_seen[stream], min_early, min_margin);
    end
  endtask

  // Phase 9: register packets from the bridge merged with a running stream
  task automatic phase_bridge();
    int          stream;
    int          limit;
    int unsigned seen_before;
    fz_class_e   packet_class;
    $display("phase 9: bridge register packets on the link while a stream sends");
    egress_ready_percent = 100;
    mesh_credit_delay = 2;
    stream = 14;
    seen_before = bridge_seen;
    send_open(stream, 2, FORMAT_COMPARE, 1000, 0, 1'b1);
    wait_ingress_empty();
    admit_q.push_back(stream);
    wait_cycles(20);

    // Queue every register packet at once to keep the bridge valid while the stream sends
    for (int packet = 0; packet < 24; packet++) begin
      packet_t words;
      int      length;
      packet_class = fz_class_e'((packet % 3) + 2);
      length = $urandom_range(0, 7);
      words.push_back(make_header(packet_class, length, 20'($urandom()), 0));
      for (int word = 0; word < length; word++) words.push_back($urandom());
      bridge_expected.push_back(words);
      bridge_expected_vc.push_back((packet_class == CLASS_MC_WRITE) ? VC_MCAST : VC_UNICAST);
      foreach (words[word]) begin
        bridge_inject_q.push_back({word == 0, word == (words.size() - 1), words[word]});
      end
    end
    for (int packet = 0; packet < 30; packet++) send_data(stream, 7, 1'b1);

    // Wait for the last register packet
    limit = cycle + 20000;
    while ((bridge_expected.size() != 0) && (cycle < limit)) @(posedge clk);
    check(bridge_inject_q.size() == 0, "bridge flits all taken");
    check(bridge_expected.size() == 0, $sformatf(
          "%0d register packets missing on the link", bridge_expected.size()));
    check(bridge_seen - seen_before == 24, "every register packet on the link once");
    send_close(stream, 1'b1);
    finish_stream(stream);
    check(data_seen[stream] == 30, "stream packets all injected beside the register packets");
  endtask

  task automatic wait_until_paused_busy(input int stream, input bit value, input int limit);
    int unsigned deadline;
    deadline = cycle + limit;
    while ((msg_gov_paused_busy[stream] != value) && (cycle < deadline)) @(posedge clk);
  endtask

  // Phase 10: pause and resume markers, their events and the ADMITTED order
  task automatic phase_pause();
    int          stream;
    int          others[$];
    int unsigned limit;
    int unsigned rejected_before;
    $display("phase 10: pause and resume markers, paused and resumed events, admitted after setup");
    egress_ready_percent = 100;
    mesh_credit_delay = 2;

    // A slow scan stream paused after its first packet, then resumed
    stream = 44;
    send_open(stream, 16, FORMAT_LOAD_ONLY, 100, 0, 1'b1);
    wait_ingress_empty();
    admit_q.push_back(stream);
    for (int packet = 0; packet < 4; packet++) send_data(stream, 7, 1'b1);
    limit = cycle + 5000;
    while ((data_seen[stream] == 0) && (cycle < limit)) @(posedge clk);
    pause_q.push_back(stream);
    wait_cycles(400);
    check(pause_markers[stream] == 1, $sformatf("one pause marker for stream %0d", stream));
    check(data_at_pause[stream] < 4, $sformatf("pause marker after %0d of 4 packets", data_at_pause[stream]));
    check(data_seen[stream] == data_at_pause[stream], "nothing injected after the pause marker");
    // The paused event waits for egress, and the resume waits for the event
    egress_ready_percent = 0;
    wait_cycles(4);
    paused_event_q.push_back(stream);
    wait_until_paused_busy(stream, 1'b1, 20);
    check(msg_gov_paused_busy[stream], "paused event pending holds the resume");
    wait_cycles(50);
    check(msg_gov_paused_busy[stream] && (paused_events[stream] == 0), "paused event still waits for egress");
    egress_ready_percent = 100;
    wait_until_paused_busy(stream, 1'b0, 50);
    check(!msg_gov_paused_busy[stream] && (paused_events[stream] == 1), "paused event left on egress");
    resume_q.push_back(stream);
    send_close(stream, 1'b1);
    limit = cycle + 2000;
    while ((resume_markers[stream] == 0) && (cycle < limit)) @(posedge clk);
    finish_stream(stream);
    $display("  stream %0d: %0d data before the pause marker, %0d in all, phase %0d", stream,
             data_at_pause[stream], data_seen[stream], model_mesh_phase[stream]);
    check(resume_markers[stream] == 1, "one resume marker");
    check(resumed_events[stream] == 1, "one resumed event");
    check(data_seen[stream] == 4, "every packet injected after the resume");
    check(admitted_events[stream] == 1, "one admitted event");

    // A scan stream whose end marker is out gets no pause marker
    stream = 45;
    send_open(stream, 4, FORMAT_COMPARE, 16, 0, 1'b1);
    wait_ingress_empty();
    admit_q.push_back(stream);
    send_data(stream, 5, 1'b1);
    send_close(stream, 1'b1);
    wait_stream_end(stream);
    pause_q.push_back(stream);
    wait_cycles(200);
    check(pause_markers[stream] == 0, "no pause marker after the end marker of a scan stream");
    release_q.push_back(stream);
    wait_cycles(40);

    // An MBIST stream pauses after its end marker and resumes
    stream = 46;
    send_open(stream, 2, FORMAT_COMPARE, 0, 0, 1'b1, 1'b1);
    wait_ingress_empty();
    admit_q.push_back(stream);
    send_close(stream, 1'b1);
    wait_stream_end(stream);
    pause_q.push_back(stream);
    wait_cycles(100);
    check(pause_markers[stream] == 1, "MBIST stream paused after its end marker");
    paused_event_q.push_back(stream);
    wait_cycles(20);
    resume_q.push_back(stream);
    wait_cycles(100);
    check(resume_markers[stream] == 1 && resumed_events[stream] == 1, "MBIST stream resumed");
    release_q.push_back(stream);
    wait_cycles(40);

    // Pause chosen before the setup marker could leave: setup, then pause
    mesh_credit_hold = 1'b1;
    for (int index = 0; index < 3; index++) begin
      others.push_back(47 + index);
      send_open(others[index], 16, FORMAT_LOAD_ONLY, 100, 0, 1'b1);
    end
    stream = 58;
    send_open(stream, 8, FORMAT_COMPARE, 16, 0, 1'b1);
    wait_ingress_empty();
    foreach (others[index]) admit_q.push_back(others[index]);
    foreach (others[index]) begin
      send_data(others[index], 7, 1'b1);
      send_data(others[index], 7, 1'b1);
    end
    wait_ingress_empty();
    wait_cycles(40);
    admit_q.push_back(stream);
    wait_cycles(2);
    pause_q.push_back(stream);
    wait_cycles(200);
    check(admitted_events[stream] == 0, "no admitted event while the setup marker waits for the link");
    mesh_credit_hold = 1'b0;
    limit = cycle + 2000;
    while ((pause_markers[stream] == 0) && (cycle < limit)) @(posedge clk);
    check(pause_markers[stream] == 1, "pause marker follows the setup marker");
    wait_cycles(40);
    check(admitted_events[stream] == 1, "admitted event after the setup marker left");
    release_q.push_back(stream);
    wait_cycles(20);
    foreach (others[index]) begin
      send_close(others[index], 1'b1);
      finish_stream(others[index]);
    end

    // Rejected OPENs waiting for egress each get an event
    stream = 59;
    send_open(stream, 4, FORMAT_COMPARE, 16, 0, 1'b1);
    wait_ingress_empty();
    rejected_before = rejected_events[stream];
    egress_ready_percent = 0;
    for (int index = 0; index < 3; index++) send_open(stream, 4, FORMAT_COMPARE, 16, 0, 1'b0);
    wait_ingress_empty();
    wait_cycles(20);
    egress_ready_percent = 100;
    wait_cycles(40);
    check(rejected_events[stream] == rejected_before + 3,
          $sformatf("three rejected OPENs give three events (%0d)", rejected_events[stream] - rejected_before));
    admit_q.push_back(stream);
    send_close(stream, 1'b1);
    finish_stream(stream);
  endtask

  // Phase 11: data packets right behind their OPEN, one to seven payload words
  task automatic phase_open_data();
    int stream;
    int flits_before;
    $display("phase 11: data right behind OPEN, every payload size");
    egress_ready_percent = 100;
    mesh_credit_delay = 2;
    for (int words = 1; words <= MAX_PAYLOAD_FLITS; words++) begin
      stream = 1 + words;
      flits_before = ingress_taken;

      // Queue OPEN and four packets back to back, before admission
      send_open(stream, 13, fz_format_e'(words % 2), 41, 20, 1'b1);
      for (int packet = 0; packet < STREAM_START_CREDITS; packet++) send_data(stream, words, 1'b1);
      wait_ingress_empty();
      check(ingress_taken - flits_before == 3 + STREAM_START_CREDITS * (words + 1),
            $sformatf("OPEN and %0d packets of %0d words taken", STREAM_START_CREDITS, words));

      // Admit, then keep sending against credits
      admit_q.push_back(stream);
      for (int packet = 0; packet < 6; packet++) begin
        send_data(stream, (packet % 2 == 0) ? words : 1 + (words % 3), 1'b1);
      end
      send_close(stream, 1'b1);
      finish_stream(stream);
      $display("  %0d-word packets: %0d of %0d injected", words, data_seen[stream], data_sent[stream]);
      check(data_seen[stream] == STREAM_START_CREDITS + 6, $sformatf("every %0d-word packet injected", words));
      check(credits_back[stream] == STREAM_START_CREDITS + 6, "every credit returned");
      check(model_data[stream].size() == 0, "no data packet left over");
      check_injection_counts(stream);
    end
  endtask

  // Phase 12: the abort of a released stream reaches tile (0,0) ahead of the setup marker of a
  // stream admitted there later, with the link and descriptor queue held by three other streams
  task automatic phase_abort_order();
    int          old_stream;
    int          new_stream;
    int          others[$];
    int unsigned aborts_before;
    int unsigned open_before;
    int unsigned limit;
    packet_t     words;
    string       label;
    $display("phase 12: abort of a released stream ahead of the setup of a newer stream on its tile");
    egress_ready_percent = 100;
    tile_model_on = 1'b1;
    for (int variant = 0; variant < 3; variant++) begin
      old_stream = 40;
      new_stream = (variant == 2) ? old_stream : 2;
      case (variant)
        0: label = "release by a state word write";
        1: label = "release by the last done response";
        default: label = "stream number reused";
      endcase
      $display("  %s, stream %0d after stream %0d", label, new_stream, old_stream);
      mesh_credit_delay = 2;
      tile_running = 1'b0;
      aborts_before = abort_markers[old_stream];

      // Stream A on tiles (0,0) to (1,1) sends its end marker
      send_open_at(old_stream, make_rect(0, 0, 1, 1), 4, FORMAT_COMPARE, 16, 2, 1'b1);
      if (new_stream != old_stream) begin
        send_open_at(new_stream, make_rect(0, 0, 0, 0), 4, FORMAT_COMPARE, 16, 2, 1'b1);
      end
      wait_ingress_empty();
      admit_q.push_back(old_stream);
      send_data(old_stream, 7, 1'b1);
      send_close(old_stream, 1'b1);
      wait_stream_end(old_stream);

      // Streams C1 to C3 on other tiles fill the link and the descriptor queue
      mesh_credit_hold = 1'b1;
      others.delete();
      for (int index = 0; index < 3; index++) begin
        others.push_back(41 + index);
        send_open_at(others[index], make_rect(8 + 2 * index, 8, 9 + 2 * index, 9), 16, FORMAT_LOAD_ONLY, 100, 0,
                     1'b1);
      end
      wait_ingress_empty();
      foreach (others[index]) admit_q.push_back(others[index]);
      foreach (others[index]) begin
        send_data(others[index], 7, 1'b1);
        send_data(others[index], 7, 1'b1);
      end
      wait_ingress_empty();
      wait_cycles(40);

      // A times out and is released before its abort marker can be picked
      abort_q.push_back(old_stream);
      wait_cycles((variant == 1) ? 30 : 1);
      release_q.push_back(old_stream);
      wait_cycles(4);

      if (new_stream != old_stream) begin
        // Stream B is admitted onto tile (0,0), then the link moves again
        admit_q.push_back(new_stream);
        wait_cycles((variant == 1) ? 20 : 3);
        mesh_credit_hold = 1'b0;
      end else begin
        // A slow link keeps the picked abort marker queued while the number is opened again
        mesh_credit_delay = 150;
        mesh_credit_hold = 1'b0;
        words = open_words(new_stream, make_rect(0, 0, 0, 0), 4, FORMAT_COMPARE, 16, 2, 1'b0);
        open_before = open_pulses[new_stream];
        limit = cycle + 5000;
        while ((open_pulses[new_stream] == open_before) && (cycle < limit)) begin
          push_packet(words);
          wait_ingress_empty();
          wait_cycles(2);
        end
        check(open_pulses[new_stream] == open_before + 1, $sformatf("stream %0d opened again", new_stream));
        $display("  OPEN accepted with %0d abort markers on the link", abort_markers[old_stream] - aborts_before);
        model_open_stream(new_stream, make_rect(0, 0, 0, 0), words[1], words[2], 1'b0);
        mesh_credit_delay = 2;
        admit_q.push_back(new_stream);
      end

      // B shifts every record
      for (int packet = 0; packet < 3; packet++) send_data(new_stream, 7, 1'b1);
      send_close(new_stream, 1'b1);
      finish_stream(new_stream);
      check(abort_markers[old_stream] == aborts_before + 1, $sformatf("one abort marker of stream %0d", old_stream));
      check(data_seen[new_stream] == 3, $sformatf("every packet of stream %0d injected", new_stream));
      check(tile_abort_done[new_stream] == 0, $sformatf("stream %0d not ended by an abort at tile (0,0)", new_stream));
      check(tile_end_done[new_stream] == 1, $sformatf("stream %0d ended by its end marker at tile (0,0)", new_stream));
      check(tile_taken[new_stream] == data_sent[new_stream],
            $sformatf("tile (0,0) took %0d of %0d packets of stream %0d", tile_taken[new_stream],
                      data_sent[new_stream], new_stream));
      foreach (others[index]) begin
        send_close(others[index], 1'b1);
        finish_stream(others[index]);
        check(data_seen[others[index]] == 2, "held streams inject every packet");
      end
    end
    tile_model_on = 1'b0;
  endtask

  // Phase 13: paused and done events held on the test port with TREADY low
  int unsigned port_watch_stream;
  bit          port_watch_on;
  int unsigned port_watch_cycles;
  int unsigned port_watch_misses;

  // Count the cycles in which the paused event of the watched stream is on the port
  // without the resume being held
  always @(posedge clk) begin
    fz_header_t header;
    header = fz_header_t'(m_axis_tdata);
    if (rst_n && port_watch_on && m_axis_tvalid
        && (header == make_header(CLASS_RESPONSE, 0, {8'd0, RESP_EVENT, EVENT_PAUSED}, port_watch_stream))) begin
      port_watch_cycles++;
      if (!msg_gov_paused_busy[port_watch_stream]) port_watch_misses++;
    end
  end

  task automatic wait_egress_idle(input int limit);
    int unsigned deadline;
    int unsigned idle;
    deadline = cycle + limit;
    idle = 0;
    while ((idle < 20) && (cycle < deadline)) begin
      @(posedge clk);
      idle = (m_axis_tvalid || msg_egress_valid) ? 0 : idle + 1;
    end
    check(idle >= 20, "egress empty");
  endtask

  task automatic phase_port_hold();
    int          stream;
    int unsigned limit;
    int unsigned rejected_before;
    int unsigned open_before;
    int unsigned done_before;
    fz_header_t  header;
    $display("phase 13: paused and done events held on the test port with TREADY low");
    egress_ready_percent = 100;
    mesh_credit_delay = 2;

    // Start a scan stream and pause it once its admitted event is taken
    stream = 10;
    send_open(stream, 3, FORMAT_LOAD_ONLY, 100, 0, 1'b1);
    wait_ingress_empty();
    admit_q.push_back(stream);
    for (int packet = 0; packet < 4; packet++) send_data(stream, 7, 1'b1);
    limit = cycle + 5000;
    while (((admitted_events[stream] == 0) || (data_seen[stream] == 0)) && (cycle < limit)) @(posedge clk);
    check(admitted_events[stream] == 1, "admitted event taken at the port");
    pause_q.push_back(stream);
    limit = cycle + 2000;
    while ((pause_markers[stream] == 0) && (cycle < limit)) @(posedge clk);
    check(pause_markers[stream] == 1, "pause marker sent");
    wait_cycles(200);
    wait_egress_idle(2000);

    // Hold TREADY low, then let the governor pause the stream
    egress_ready_percent = 0;
    wait_cycles(2);
    port_watch_stream = stream;
    port_watch_cycles = 0;
    port_watch_misses = 0;
    port_watch_on = 1'b1;
    paused_event_q.push_back(stream);
    limit = cycle + 50;
    while (!m_axis_tvalid && (cycle < limit)) @(posedge clk);
    header = fz_header_t'(m_axis_tdata);
    check(m_axis_tvalid && (header.stream == STREAM_W'(stream)),
          $sformatf("paused event of stream %0d on the port, header %08h", stream, m_axis_tdata));
    wait_cycles(500);
    check(m_axis_tvalid && (paused_events[stream] == 0), "paused event still on the port");
    check((port_watch_cycles >= 500) && (port_watch_misses == 0),
          $sformatf("resume held while the paused event is on the port: %0d of %0d cycles not held",
                    port_watch_misses, port_watch_cycles));

    // Take the beat: the resume is free a few cycles later
    egress_ready_percent = 100;
    limit = cycle + 50;
    while ((paused_events[stream] == 0) && (cycle < limit)) @(posedge clk);
    check(paused_events[stream] == 1, "paused event taken");
    wait_until_paused_busy(stream, 1'b0, 4);
    check(!msg_gov_paused_busy[stream], "resume free after the paused event is taken");
    check(port_watch_misses == 0, "resume held until the paused event is taken");
    port_watch_on = 1'b0;
    resume_q.push_back(stream);
    send_close(stream, 1'b1);
    limit = cycle + 2000;
    while ((resumed_events[stream] == 0) && (cycle < limit)) @(posedge clk);
    check((resume_markers[stream] == 1) && (resumed_events[stream] == 1), "stream resumed");
    wait_stream_end(stream);
    check(data_seen[stream] == 4, "every packet injected after the resume");
    wait_egress_idle(2000);

    // Release with TREADY low: the done event on the port keeps the number taken
    egress_ready_percent = 0;
    wait_cycles(2);
    release_q.push_back(stream);
    limit = cycle + 50;
    while (!m_axis_tvalid && (cycle < limit)) @(posedge clk);
    header = fz_header_t'(m_axis_tdata);
    check(m_axis_tvalid && (header == make_header(CLASS_RESPONSE, 0, {8'd0, RESP_EVENT, EVENT_DONE}, stream)),
          $sformatf("done event of stream %0d on the port, header %08h", stream, m_axis_tdata));
    rejected_before = rejected_events[stream];
    open_before = open_pulses[stream];
    done_before = done_events[stream];
    send_open(stream, 4, FORMAT_COMPARE, 16, 0, 1'b0);
    wait_ingress_empty();
    wait_cycles(100);
    check(m_axis_tvalid && (done_events[stream] == done_before), "done event still on the port");
    check(open_pulses[stream] == open_before, "OPEN refused while the done event is on the port");
    egress_ready_percent = 100;
    wait_cycles(40);
    check(done_events[stream] == done_before + 1, "done event taken");
    check(rejected_events[stream] == rejected_before + 1, "refused OPEN answered with a rejected event");

    // Reuse the number once the done event is taken
    send_open(stream, 4, FORMAT_COMPARE, 16, 0, 1'b1);
    wait_ingress_empty();
    check(open_pulses[stream] == open_before + 1, "OPEN accepted after the done event is taken");
    admit_q.push_back(stream);
    send_data(stream, 3, 1'b1);
    send_close(stream, 1'b1);
    finish_stream(stream);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_stream_ctrl: seed %0d", seed);
    end else begin
      $display("tb_stream_ctrl: seed from the simulator");
    end
    rst_n = 1'b0;
    regs_stream_req = '0;
    sink_stats_valid = 1'b0;
    sink_stats_stream = '0;
    sink_stats_drop = 1'b0;
    sink_stats_counts = '0;
    mesh_credit_delay = 2;
    mesh_credit_hold = 1'b0;
    tile_model_on = 1'b0;
    egress_ready_percent = 100;
    port_watch_on = 1'b0;
    for (int stream = 0; stream < STREAMS; stream++) model_state[stream] = STREAM_FREE;
    // A command offered in the first cycle after reset is taken
    send_open(63, 4, FORMAT_COMPARE, 8, 0, 1'b1);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(bridge_stream_valid && stream_bridge_ready, "ingress ready in the first cycle it is offered after reset");
    wait_ingress_empty();
    check(open_pulses[63] == 1, "OPEN in the first cycle after reset reaches the governor");
    admit_q.push_back(63);
    send_close(63, 1'b1);
    finish_stream(63);

    phase_order();
    phase_hold();
    phase_errors();
    phase_throughput();
    phase_pacing();
    phase_stats();
    phase_abort_release();
    phase_slot_pacing();
    phase_bridge();
    phase_pause();
    phase_open_data();
    phase_abort_order();
    phase_port_hold();

    wait_cycles(50);
    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
    end else begin
      $display("RESULT: FAIL (%0d of %0d checks failed)", errors, checks);
      $fatal(1, "tb_stream_ctrl failed");
    end
    $finish;
  end

endmodule
