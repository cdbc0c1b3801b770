// Port bridge checker

`ifndef SYNTHESIS

// A checker reads only some fields of the ports it watches
/* verilator lint_off UNUSEDSIGNAL */

module fz_port_bridge_checker
  import fz_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        s_axis_tvalid,
    input logic                                        s_axis_tready,
    input logic           [                FLIT_W-1:0] s_axis_tdata,
    input logic                                        s_axis_tlast,
    input logic                                        m_axis_tvalid,
    input logic                                        m_axis_tready,
    input logic           [                FLIT_W-1:0] m_axis_tdata,
    input logic                                        m_axis_tlast,
    input logic                                        tap_bridge_valid,
    input logic                                        bridge_tap_ready,
    input logic           [                FLIT_W-1:0] tap_bridge_data,
    input logic                                        tap_bridge_last,
    input logic                                        tap_bridge_abandon,
    input logic                                        bridge_stream_valid,
    input logic                                        stream_bridge_ready,
    input logic           [                FLIT_W-1:0] bridge_stream_data,
    input logic                                        bridge_stream_head,
    input logic                                        bridge_stream_tail,
    input logic                                        bridge_inject_valid,
    input logic                                        inject_bridge_ready,
    input logic           [                FLIT_W-1:0] bridge_inject_data,
    input logic                                        bridge_inject_head,
    input logic                                        bridge_inject_tail,
    input logic                                        sink_egress_valid,
    input logic           [                FLIT_W-1:0] sink_egress_data,
    input logic                                        sink_egress_last,
    input logic                                        sink_egress_reserved,
    input logic           [$clog2(EGRESS_WORDS+1)-1:0] egress_sink_free,
    input logic                                        msg_egress_valid,
    input logic                                        egress_msg_ready,
    input fz_egress_msg_t                              msg_egress_msg
);

  localparam int unsigned COUNT_W = $clog2(EGRESS_WORDS + 1);

  logic             stream_open_q;
  logic       [2:0] stream_words_q;
  logic       [2:0] stream_length_q;
  logic             inject_open_q;
  logic       [2:0] inject_words_q;
  logic       [2:0] inject_length_q;
  logic             egress_open_q;
  logic       [2:0] egress_words_q;
  logic       [2:0] egress_length_q;
  logic             sink_open_q;
  fz_header_t       stream_header;
  fz_header_t       inject_header;
  fz_header_t       egress_header;
  fz_header_t       sink_header;

  assign stream_header = fz_header_t'(bridge_stream_data);
  assign inject_header = fz_header_t'(bridge_inject_data);
  assign egress_header = fz_header_t'(m_axis_tdata);
  assign sink_header   = fz_header_t'(sink_egress_data);

  // Track packet framing on each output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_open_q <= 1'b0;
      stream_words_q <= '0;
      stream_length_q <= '0;
      inject_open_q <= 1'b0;
      inject_words_q <= '0;
      inject_length_q <= '0;
      egress_open_q <= 1'b0;
      egress_words_q <= '0;
      egress_length_q <= '0;
      sink_open_q <= 1'b0;
    end else begin
      if (bridge_stream_valid && stream_bridge_ready) begin
        stream_open_q  <= !bridge_stream_tail;
        stream_words_q <= bridge_stream_head ? 3'd1 : stream_words_q + 1'b1;
        if (bridge_stream_head) begin
          stream_length_q <= stream_header.length;
        end
      end
      if (bridge_inject_valid && inject_bridge_ready) begin
        inject_open_q  <= !bridge_inject_tail;
        inject_words_q <= bridge_inject_head ? 3'd1 : inject_words_q + 1'b1;
        if (bridge_inject_head) begin
          inject_length_q <= inject_header.length;
        end
      end
      if (m_axis_tvalid && m_axis_tready) begin
        egress_open_q  <= !m_axis_tlast;
        egress_words_q <= egress_open_q ? egress_words_q + 1'b1 : 3'd1;
        if (!egress_open_q) begin
          egress_length_q <= egress_header.length;
        end
      end
      if (sink_egress_valid) begin
        sink_open_q <= !sink_egress_last;
      end
    end
  end

  // Ports in reset accept and offer nothing
  // Skip the first clock edge: a start with the reset already low gives the flops
  // no reset event before it. Testbench code, so the start value is declared.
  logic started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_s_axis_reset :
  assert property (@(posedge clk) !rst_n && started_q |-> !s_axis_tready);
  a_m_axis_reset :
  assert property (@(posedge clk) !rst_n && started_q |-> !m_axis_tvalid);
  a_tap_reset :
  assert property (@(posedge clk) !rst_n && started_q |-> !bridge_tap_ready);

  // Sources hold what they offer
  a_s_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ));
  a_tap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tap_bridge_valid && !bridge_tap_ready && !tap_bridge_abandon |=>
      tap_bridge_valid && $stable(
      tap_bridge_data
  ) && $stable(
      tap_bridge_last
  ));
  a_msg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_egress_valid && !egress_msg_ready |=> msg_egress_valid && $stable(
      msg_egress_msg
  ));
  a_msg_ready :
  assert property (@(posedge clk) disable iff (!rst_n) egress_msg_ready |-> msg_egress_valid);

  // Outputs hold what they offer
  a_m_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bridge_stream_valid && !stream_bridge_ready |=> bridge_stream_valid &&
      $stable(
      bridge_stream_data
  ) && $stable(
      bridge_stream_head
  ) && $stable(
      bridge_stream_tail
  ));
  a_inject_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bridge_inject_valid && !inject_bridge_ready |=> bridge_inject_valid &&
      $stable(
      bridge_inject_data
  ) && $stable(
      bridge_inject_head
  ) && $stable(
      bridge_inject_tail
  ));

  // Whole packets with the length the header gives
  a_stream_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    bridge_stream_valid |-> (bridge_stream_head == !stream_open_q));
  a_stream_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    bridge_stream_valid |-> bridge_stream_tail ==
      (bridge_stream_head ? (stream_header.length == '0) : (stream_words_q == stream_length_q)));
  a_stream_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    bridge_stream_valid && bridge_stream_head |->
      stream_header.pkt_class inside {CLASS_STREAM, CLASS_SCAN});
  a_inject_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    bridge_inject_valid |-> (bridge_inject_head == !inject_open_q));
  a_inject_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    bridge_inject_valid |-> bridge_inject_tail ==
      (bridge_inject_head ? (inject_header.length == '0) : (inject_words_q == inject_length_q)));
  a_inject_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    bridge_inject_valid && bridge_inject_head |->
      inject_header.pkt_class inside {CLASS_MC_WRITE, CLASS_UC_WRITE, CLASS_UC_READ});
  a_egress_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> m_axis_tlast ==
      (!egress_open_q ? (egress_header.length == '0) : (egress_words_q == egress_length_q)));

  // The sink starts a packet only where it fits
  a_sink_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    sink_egress_valid && !sink_open_q && !sink_egress_reserved |->
      (COUNT_W'(sink_header.length) + 1'b1) <= egress_sink_free);

endmodule

bind fz_port_bridge fz_port_bridge_checker u_checker (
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
    .msg_egress_msg      (msg_egress_msg)
);

/* verilator lint_on UNUSEDSIGNAL */

`endif
