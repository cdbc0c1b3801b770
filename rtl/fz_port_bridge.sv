// Port bridge

module fz_port_bridge
  import fz_pkg::*;
(
    input logic clk,
    // The bound checker's disable iff samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Test port ingress
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic [FLIT_W-1:0] s_axis_tdata,
    input  logic              s_axis_tlast,

    // Test port egress
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [FLIT_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast,

    // TAP injection
    input  logic              tap_bridge_valid,
    output logic              bridge_tap_ready,
    input  logic [FLIT_W-1:0] tap_bridge_data,
    input  logic              tap_bridge_last,
    input  logic              tap_bridge_abandon,

    // Stream control
    output logic              bridge_stream_valid,
    input  logic              stream_bridge_ready,
    output logic [FLIT_W-1:0] bridge_stream_data,
    output logic              bridge_stream_head,
    output logic              bridge_stream_tail,

    // Mesh injector
    output logic              bridge_inject_valid,
    input  logic              inject_bridge_ready,
    output logic [FLIT_W-1:0] bridge_inject_data,
    output logic              bridge_inject_head,
    output logic              bridge_inject_tail,

    // Response sink
    input  logic                              sink_egress_valid,
    input  logic [                FLIT_W-1:0] sink_egress_data,
    input  logic                              sink_egress_last,
    input  logic                              sink_egress_reserved,
    output logic [$clog2(EGRESS_WORDS+1)-1:0] egress_sink_free,

    // Controller messages
    input  logic           msg_egress_valid,
    output logic           egress_msg_ready,
    input  fz_egress_msg_t msg_egress_msg,
    output logic           egress_msg_held,

    output fz_bridge_errors_t bridge_regs_errors,
    output logic              bridge_regs_drop
);

  localparam int unsigned AXI_WORDS = 2 * MAX_PKT_FLITS;
  localparam int unsigned TAP_WORDS = MAX_PKT_FLITS;

  logic                                            axi_merge_valid;
  logic                                            merge_axi_ready;
  logic               [                FLIT_W-1:0] axi_merge_data;
  logic                                            axi_merge_head;
  logic                                            axi_merge_tail;
  logic                                            axi_merge_stream;
  fz_ingress_errors_t                              axi_merge_errors;

  logic                                            tap_merge_valid;
  logic                                            merge_tap_ready;
  logic               [                FLIT_W-1:0] tap_merge_data;
  logic                                            tap_merge_head;
  logic                                            tap_merge_tail;
  logic                                            tap_merge_stream;
  fz_ingress_errors_t                              tap_merge_errors;

  logic               [$clog2(EGRESS_WORDS+1)-1:0] egress_merge_room;
  logic                                            merge_egress_reserve;
  logic               [                       3:0] merge_egress_reserve_words;

  // Test port ingress check
  fz_port_ingress #(
      .WORDS(AXI_WORDS)
  ) u_axi_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (s_axis_tvalid),
      .in_ready      (s_axis_tready),
      .in_data       (s_axis_tdata),
      .in_last       (s_axis_tlast),
      .in_abandon    (1'b0),
      .out_valid     (axi_merge_valid),
      .out_ready     (merge_axi_ready),
      .out_data      (axi_merge_data),
      .out_head      (axi_merge_head),
      .out_tail      (axi_merge_tail),
      .out_stream    (axi_merge_stream),
      .ingress_errors(axi_merge_errors)
  );

  // TAP ingress check
  fz_port_ingress #(
      .WORDS(TAP_WORDS)
  ) u_tap_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (tap_bridge_valid),
      .in_ready      (bridge_tap_ready),
      .in_data       (tap_bridge_data),
      .in_last       (tap_bridge_last),
      .in_abandon    (tap_bridge_abandon),
      .out_valid     (tap_merge_valid),
      .out_ready     (merge_tap_ready),
      .out_data      (tap_merge_data),
      .out_head      (tap_merge_head),
      .out_tail      (tap_merge_tail),
      .out_stream    (tap_merge_stream),
      .ingress_errors(tap_merge_errors)
  );

  // Merge and dispatch
  fz_port_merge u_merge (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .axi_merge_valid           (axi_merge_valid),
      .merge_axi_ready           (merge_axi_ready),
      .axi_merge_data            (axi_merge_data),
      .axi_merge_head            (axi_merge_head),
      .axi_merge_tail            (axi_merge_tail),
      .axi_merge_stream          (axi_merge_stream),
      .tap_merge_valid           (tap_merge_valid),
      .merge_tap_ready           (merge_tap_ready),
      .tap_merge_data            (tap_merge_data),
      .tap_merge_head            (tap_merge_head),
      .tap_merge_tail            (tap_merge_tail),
      .tap_merge_stream          (tap_merge_stream),
      .egress_merge_room         (egress_merge_room),
      .merge_egress_reserve      (merge_egress_reserve),
      .merge_egress_reserve_words(merge_egress_reserve_words),
      .bridge_stream_valid       (bridge_stream_valid),
      .stream_bridge_ready       (stream_bridge_ready),
      .bridge_stream_data        (bridge_stream_data),
      .bridge_stream_head        (bridge_stream_head),
      .bridge_stream_tail        (bridge_stream_tail),
      .bridge_inject_valid       (bridge_inject_valid),
      .inject_bridge_ready       (inject_bridge_ready),
      .bridge_inject_data        (bridge_inject_data),
      .bridge_inject_head        (bridge_inject_head),
      .bridge_inject_tail        (bridge_inject_tail)
  );

  // Both sources report their own drop causes, and the register file adds them
  assign bridge_regs_errors.axi = axi_merge_errors;
  assign bridge_regs_errors.tap = tap_merge_errors;

  // Egress buffer and packer
  fz_port_egress u_egress (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .m_axis_tvalid             (m_axis_tvalid),
      .m_axis_tready             (m_axis_tready),
      .m_axis_tdata              (m_axis_tdata),
      .m_axis_tlast              (m_axis_tlast),
      .sink_egress_valid         (sink_egress_valid),
      .sink_egress_data          (sink_egress_data),
      .sink_egress_last          (sink_egress_last),
      .sink_egress_reserved      (sink_egress_reserved),
      .egress_sink_free          (egress_sink_free),
      .msg_egress_valid          (msg_egress_valid),
      .egress_msg_ready          (egress_msg_ready),
      .msg_egress_msg            (msg_egress_msg),
      .egress_msg_held           (egress_msg_held),
      .merge_egress_reserve      (merge_egress_reserve),
      .merge_egress_reserve_words(merge_egress_reserve_words),
      .egress_merge_room         (egress_merge_room),
      .egress_regs_drop          (bridge_regs_drop)
  );

endmodule
