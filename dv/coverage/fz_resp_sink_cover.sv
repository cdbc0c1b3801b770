// Response sink cover points

module fz_resp_sink_cover
  import fz_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input fz_flit_t flit_q,
    input logic     sink_regs_drop
);

  logic reset_done;

  // Count nothing before the first reset ends, because every flop starts from a random value
  initial reset_done = 1'b0;
  always @(posedge rst_n) begin
    if ($time > 0) begin
      reset_done <= 1'b1;
    end
  end

  fz_header_t     header;
  fz_ucast_addr_t source;
  fz_resp_field_t field;
  logic           response_head;

  assign header = fz_header_t'(flit_q.data);
  assign source = fz_ucast_addr_t'(header.addressing);
  assign field = fz_resp_field_t'(source.field);
  assign response_head = flit_q.valid && flit_q.head && (header.pkt_class == CLASS_RESPONSE);

  // Response subtypes from the mesh
  cover_response_fail: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    response_head && field.subtype == RESP_FAIL);
  cover_response_read_data: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    response_head && field.subtype == RESP_READ_DATA);
  cover_response_write_ack: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    response_head && field.subtype == RESP_WRITE_ACK);
  cover_response_done: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    response_head && field.subtype == RESP_DONE);
  cover_response_repair_loaded: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    response_head && field.subtype == RESP_REPAIR_LOADED);
  cover_response_paused: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    response_head && field.subtype == RESP_PAUSED);

  // Egress drop
  cover_egress_drop: cover property (@(posedge clk) disable iff (!rst_n || !reset_done) sink_regs_drop);

endmodule

bind fz_resp_sink fz_resp_sink_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .flit_q        (flit_q),
    .sink_regs_drop(sink_regs_drop)
);
