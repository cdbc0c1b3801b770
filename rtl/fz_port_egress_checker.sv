// Egress buffer checker

`ifndef SYNTHESIS

// A checker reads only some fields of the ports it watches
/* verilator lint_off UNUSEDSIGNAL */

module fz_port_egress_checker
  import fz_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic [$clog2(EGRESS_WORDS+1)-1:0] stored_q,
    input logic [$clog2(EGRESS_WORDS+1)-1:0] allocated_q,
    input logic [$clog2(EGRESS_WORDS+1)-1:0] free_q,
    input logic [$clog2(EGRESS_WORDS+1)-1:0] reserved_q,
    input logic [$clog2(EGRESS_WORDS+1)-1:0] packets_q,
    input logic                              sink_egress_valid,
    input logic                              sink_egress_reserved,
    input logic                              sink_at_head_q,
    input logic [$clog2(EGRESS_WORDS+1)-1:0] sink_words,
    input logic                              merge_egress_reserve,
    input logic [                       3:0] merge_egress_reserve_words,
    input logic [$clog2(EGRESS_WORDS+1)-1:0] egress_merge_room,
    input logic                              buffer_read,
    input logic                              sink_keep,
    input logic                              sink_head_drop,
    input logic                              read_expired,
    input logic [$clog2(EGRESS_WORDS+1)-1:0] outstanding_q,
    input logic                              egress_regs_drop,
    input logic                              m_axis_tvalid,
    input logic                              m_axis_tready,
    input logic                              m_axis_tlast,
    input logic                              egress_msg_held
);

  localparam int unsigned COUNT_W = $clog2(EGRESS_WORDS + 1);

  // Counts stay inside the buffer
  a_allocated_max :
  assert property (@(posedge clk) disable iff (!rst_n) allocated_q <= COUNT_W'(EGRESS_WORDS));
  a_stored_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (stored_q + reserved_q) <= allocated_q);
  a_free_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_q == COUNT_W'(EGRESS_WORDS) - allocated_q);
  a_packets_stored :
  assert property (@(posedge clk) disable iff (!rst_n) packets_q <= stored_q);

  // Never push into a full buffer
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    sink_egress_valid && sink_keep |-> (stored_q != COUNT_W'(EGRESS_WORDS)));

  // A read response arrives against its reservation until a reservation
  // has been given back
  logic expired_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired_seen_q <= 1'b0;
    end else if (read_expired) begin
      expired_seen_q <= 1'b1;
    end
  end

  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    sink_egress_valid && sink_at_head_q && sink_egress_reserved && !expired_seen_q |->
      reserved_q >= sink_words);
  a_drop_after_expiry :
  assert property (@(posedge clk) disable iff (!rst_n) sink_head_drop |-> expired_seen_q);

  // Count one drop for every reserved packet refused at its head, and no other
  a_late_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    sink_egress_valid && sink_at_head_q && sink_egress_reserved && !sink_keep |=>
      egress_regs_drop);
  a_late_drop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    egress_regs_drop |->
      $past(sink_egress_valid && sink_at_head_q && sink_egress_reserved && !sink_keep));
  late_drop_seen :
  cover property (@(posedge clk) disable iff (!rst_n) egress_regs_drop);

  // Every outstanding read holds at least two words
  a_outstanding_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    !expired_seen_q |-> (2 * outstanding_q) <= reserved_q);
  a_expire_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) read_expired |-> (outstanding_q != '0));
  read_expired_seen :
  cover property (@(posedge clk) disable iff (!rst_n) read_expired);

  // Reserve only within the room offered
  a_reserve_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_egress_reserve |-> COUNT_W'(merge_egress_reserve_words) <= egress_merge_room);

  // Reads only from a stored word
  a_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read |-> (stored_q != '0));

  // A held message is the last beat on the port and stays until taken
  a_msg_held_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    egress_msg_held |-> m_axis_tvalid && m_axis_tlast);
  a_msg_held_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    egress_msg_held && !m_axis_tready |=> egress_msg_held);
  msg_held_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) egress_msg_held && !m_axis_tready);

endmodule

bind fz_port_egress fz_port_egress_checker u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .stored_q                  (stored_q),
    .allocated_q               (allocated_q),
    .free_q                    (free_q),
    .reserved_q                (reserved_q),
    .packets_q                 (packets_q),
    .sink_egress_valid         (sink_egress_valid),
    .sink_egress_reserved      (sink_egress_reserved),
    .sink_at_head_q            (sink_at_head_q),
    .sink_words                (sink_words),
    .merge_egress_reserve      (merge_egress_reserve),
    .merge_egress_reserve_words(merge_egress_reserve_words),
    .egress_merge_room         (egress_merge_room),
    .buffer_read               (buffer_read),
    .sink_keep                 (sink_keep),
    .sink_head_drop            (sink_head_drop),
    .read_expired              (read_expired),
    .outstanding_q             (outstanding_q),
    .egress_regs_drop          (egress_regs_drop),
    .m_axis_tvalid             (m_axis_tvalid),
    .m_axis_tready             (m_axis_tready),
    .m_axis_tlast              (m_axis_tlast),
    .egress_msg_held           (egress_msg_held)
);

/* verilator lint_on UNUSEDSIGNAL */

`endif
