// Port bridge cover points

module fz_port_bridge_cover
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              s_axis_tvalid,
    input logic              s_axis_tready,
    input logic [FLIT_W-1:0] s_axis_tdata,
    input logic              s_axis_tlast,

    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [FLIT_W-1:0] m_axis_tdata,
    input logic              m_axis_tlast,

    input logic tap_bridge_valid,
    input logic bridge_tap_ready,
    input logic tap_bridge_last,

    input fz_bridge_errors_t bridge_regs_errors
);

  logic reset_done;

  // Count nothing before the first reset ends, because every flop starts from a random value
  initial reset_done = 1'b0;
  always @(posedge rst_n) begin
    if ($time > 0) begin
      reset_done <= 1'b1;
    end
  end

  logic           ingress_packet_q;
  logic           egress_packet_q;
  logic           tap_packet_q;
  logic           ingress_take;
  logic           egress_take;
  logic           tap_take;
  logic           ingress_head;
  logic           egress_head;
  fz_header_t     ingress_header;
  fz_header_t     egress_header;
  fz_ucast_addr_t egress_address;
  fz_resp_field_t egress_field;

  assign ingress_take = s_axis_tvalid && s_axis_tready;
  assign egress_take = m_axis_tvalid && m_axis_tready;
  assign tap_take = tap_bridge_valid && bridge_tap_ready;
  assign ingress_head = ingress_take && !ingress_packet_q;
  assign egress_head = egress_take && !egress_packet_q;
  assign ingress_header = fz_header_t'(s_axis_tdata);
  assign egress_header = fz_header_t'(m_axis_tdata);
  assign egress_address = fz_ucast_addr_t'(egress_header.addressing);
  assign egress_field = fz_resp_field_t'(egress_address.field);

  // Track packets on each port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_packet_q <= 1'b0;
      egress_packet_q  <= 1'b0;
      tap_packet_q     <= 1'b0;
    end else begin
      if (ingress_take) begin
        ingress_packet_q <= !s_axis_tlast;
      end
      if (egress_take) begin
        egress_packet_q <= !m_axis_tlast;
      end
      if (tap_take) begin
        tap_packet_q <= !tap_bridge_last;
      end
    end
  end

  // Packet classes at ingress
  cover_ingress_class_stream: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    ingress_head && ingress_header.pkt_class == CLASS_STREAM);
  cover_ingress_class_scan: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    ingress_head && ingress_header.pkt_class == CLASS_SCAN);
  cover_ingress_class_mc_write: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    ingress_head && ingress_header.pkt_class == CLASS_MC_WRITE);
  cover_ingress_class_uc_write: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    ingress_head && ingress_header.pkt_class == CLASS_UC_WRITE);
  cover_ingress_class_uc_read: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    ingress_head && ingress_header.pkt_class == CLASS_UC_READ);
  cover_ingress_class_repair: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    ingress_head && ingress_header.pkt_class == CLASS_REPAIR);
  cover_ingress_class_response: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    ingress_head && ingress_header.pkt_class == CLASS_RESPONSE);
  cover_ingress_class_spare: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    ingress_head && ingress_header.pkt_class == CLASS_SPARE);

  // Packet classes and response subtypes at egress
  cover_egress_class_response: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    egress_head && egress_header.pkt_class == CLASS_RESPONSE);
  cover_egress_fail: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    egress_head && egress_field.subtype == RESP_FAIL);
  cover_egress_read_data: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    egress_head && egress_field.subtype == RESP_READ_DATA);
  cover_egress_write_ack: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    egress_head && egress_field.subtype == RESP_WRITE_ACK);
  cover_egress_credit: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    egress_head && egress_field.subtype == RESP_CREDIT);
  cover_egress_event: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    egress_head && egress_field.subtype == RESP_EVENT);

  // Ingress error causes of the bridge
  cover_error_bad_length: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    bridge_regs_errors.axi.bad_length);
  cover_error_bad_class: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    bridge_regs_errors.axi.bad_class);
  cover_error_bad_coord: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    bridge_regs_errors.axi.bad_coord);
  cover_error_bad_rect: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    bridge_regs_errors.axi.bad_rect);
  cover_error_bad_tag: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    bridge_regs_errors.axi.bad_tag);
  cover_error_tap_abandon: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    bridge_regs_errors.tap.tap_abandon);

  // Core reset inside a packet
  cover_reset_ingress_packet: cover property (@(negedge rst_n) reset_done && ingress_packet_q);
  cover_reset_egress_packet: cover property (@(negedge rst_n) reset_done && egress_packet_q);
  cover_reset_tap_packet: cover property (@(negedge rst_n) reset_done && tap_packet_q);

endmodule

bind fz_port_bridge fz_port_bridge_cover u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_tvalid     (s_axis_tvalid),
    .s_axis_tready     (s_axis_tready),
    .s_axis_tdata      (s_axis_tdata),
    .s_axis_tlast      (s_axis_tlast),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tlast      (m_axis_tlast),
    .tap_bridge_valid  (tap_bridge_valid),
    .bridge_tap_ready  (bridge_tap_ready),
    .tap_bridge_last   (tap_bridge_last),
    .bridge_regs_errors(bridge_regs_errors)
);
