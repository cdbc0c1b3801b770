// Stream control checker

`ifndef SYNTHESIS

module fz_stream_ctrl_checker
  import fz_pkg::*;
(
  input logic                             clk,
  input logic                             rst_n,
  input logic                             bridge_stream_valid,
  input logic                             stream_bridge_ready,
  input logic [FLIT_W-1:0]                bridge_stream_data,
  input logic                             bridge_inject_valid,
  input logic                             inject_bridge_ready,
  input logic [FLIT_W-1:0]                bridge_inject_data,
  input logic                             dist_inject_valid,
  input logic                             inject_dist_ready,
  input logic [FLIT_W-1:0]                dist_inject_data,
  input fz_flit_t                         ctrl_mesh_flit,
  input logic                             msg_egress_valid,
  input logic                             egress_msg_ready,
  input fz_egress_msg_t                   msg_egress_msg,
  input logic                             ingress_buffer_valid,
  input logic                             buffer_ingress_ready,
  input logic                             buffer_read_phase,
  input logic                             inject_buffer_read,
  input logic [3:0]                       inject_queue_count,
  input logic [NUM_VCS-1:0][CREDIT_W-1:0] link_credits,
  input logic                             sink_stats_valid,
  input logic [2:0]                       stats_event_count,
  input logic                             sched_inject_valid,
  input logic                             inject_sched_ready,
  input logic                             ingress_slots_alloc_valid,
  input logic [STREAM_W-1:0]              ingress_slots_alloc_stream,
  input logic [STREAMS-1:0]               table_allocated,
  input logic [STREAMS-1:0]               slots_room,
  input logic [STREAMS-1:0]               slots_ready,
  input logic [STREAMS-1:0][2:0]          slots_used,
  input logic                             ingress_open_valid,
  input logic [STREAM_W-1:0]              ingress_open_stream,
  input logic [STREAMS-1:0]               sched_slots_grant,
  input logic                             inject_slots_free_valid,
  input logic [STREAM_W-1:0]              inject_slots_free_stream,
  input logic                             sched_pick,
  input logic [STREAM_W-1:0]              sched_pick_stream,
  input logic                             sched_pick_data,
  input fz_marker_e                       sched_pick_marker,
  input logic [STREAMS-1:0]               sched_pausing,
  input logic [STREAMS-1:0]               sched_pause_sent,
  input logic [STREAMS-1:0]               sched_end_sent_flags,
  input logic [STREAMS-1:0]               sched_abort_request,
  input logic                             sched_abort_taken,
  input logic [STREAM_W-1:0]              sched_abort_taken_stream,
  input logic [STREAMS-1:0]               table_mbist
);

  logic               mesh_in_packet_q;
  logic [3:0]         mcast_credit_q;
  logic [STREAMS-1:0] opened_since_abort_q;

  // Requester handshakes hold until taken
  a_stream_hold: assert property (@(posedge clk) disable iff (!rst_n)
    bridge_stream_valid && !stream_bridge_ready |=> bridge_stream_valid && $stable(bridge_stream_data));
  a_inject_hold: assert property (@(posedge clk) disable iff (!rst_n)
    bridge_inject_valid && !inject_bridge_ready |=> bridge_inject_valid && $stable(bridge_inject_data));
  a_dist_hold: assert property (@(posedge clk) disable iff (!rst_n)
    dist_inject_valid && !inject_dist_ready |=> dist_inject_valid && $stable(dist_inject_data));
  a_msg_hold: assert property (@(posedge clk) disable iff (!rst_n)
    msg_egress_valid && !egress_msg_ready |=> msg_egress_valid && $stable(msg_egress_msg));
  a_desc_hold: assert property (@(posedge clk) disable iff (!rst_n)
    sched_inject_valid && !inject_sched_ready |=> sched_inject_valid);

  // Nothing is taken in reset
  // Skip the first clock edge: a start with the reset already low gives the flops
  // no reset event before it. Testbench code, so the start value is declared.
  logic started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_stream_reset: assert property (@(posedge clk) !rst_n && started_q |-> !stream_bridge_ready);
  a_mesh_reset: assert property (@(posedge clk) !rst_n && started_q |-> !ctrl_mesh_flit.valid);

  // The banks keep up: the pair queue never refuses a pair
  a_pair_room: assert property (@(posedge clk) disable iff (!rst_n)
    ingress_buffer_valid |-> buffer_ingress_ready);

  // Reads only in read cycles
  a_read_phase: assert property (@(posedge clk) disable iff (!rst_n)
    inject_buffer_read |-> buffer_read_phase);

  // Output queue and statistics queue bounds
  a_queue_bound: assert property (@(posedge clk) disable iff (!rst_n) inject_queue_count <= 4'd8);
  a_stats_room: assert property (@(posedge clk) disable iff (!rst_n)
    sink_stats_valid |-> stats_event_count < 3'd4);

  // A slot is taken only for an open stream with room
  a_alloc_open: assert property (@(posedge clk) disable iff (!rst_n)
    ingress_slots_alloc_valid |-> table_allocated[ingress_slots_alloc_stream]
                                  && slots_room[ingress_slots_alloc_stream]);

  // No slot is taken while the open result clears the stream's slots
  a_alloc_after_open: assert property (@(posedge clk) disable iff (!rst_n)
    ingress_slots_alloc_valid && ingress_open_valid
    |-> (ingress_slots_alloc_stream != ingress_open_stream));

  // Slots are granted only when written and freed only when taken
  a_grant_ready: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(sched_slots_grant) && ((sched_slots_grant & ~slots_ready) == '0));
  a_free_used: assert property (@(posedge clk) disable iff (!rst_n)
    inject_slots_free_valid |-> (slots_used[inject_slots_free_stream] != 3'd0));

  // Link credits stay within the depth of each VC
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_credit
    a_credit_bound: assert property (@(posedge clk) disable iff (!rst_n)
      link_credits[vc] <= CREDIT_W'(vc_depth(vc)));
  end

  // Multicast heads leave with room for the whole packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mesh_in_packet_q <= 1'b0;
      mcast_credit_q <= '0;
    end else begin
      mcast_credit_q <= link_credits[VC_MCAST];
      if (ctrl_mesh_flit.valid) begin
        mesh_in_packet_q <= !ctrl_mesh_flit.tail;
      end
    end
  end

  a_mcast_room: assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_mesh_flit.valid && ctrl_mesh_flit.head && (ctrl_mesh_flit.vc == VC_MCAST)
    |-> 32'(mcast_credit_q) >= 32'(ctrl_mesh_flit.data[28:26]) + 32'd1);

  // Packets are not interleaved on the link
  a_mesh_framing: assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_mesh_flit.valid |-> (ctrl_mesh_flit.head == !mesh_in_packet_q));

  // Nothing of a pausing stream after its pause marker, and no pause marker after a scan end
  a_pause_last: assert property (@(posedge clk) disable iff (!rst_n)
    sched_pick && sched_pausing[sched_pick_stream]
    |-> !sched_pick_data && (sched_pick_marker != MARKER_END));
  a_pause_once: assert property (@(posedge clk) disable iff (!rst_n)
    sched_pick && (sched_pick_marker == MARKER_PAUSE) |-> !sched_pause_sent[sched_pick_stream]);
  a_pause_after_scan_end: assert property (@(posedge clk) disable iff (!rst_n)
    sched_pick && (sched_pick_marker == MARKER_PAUSE)
    |-> table_mbist[sched_pick_stream] || !sched_end_sent_flags[sched_pick_stream]);

  // No setup marker or data packet while an abort marker can be picked
  a_abort_first: assert property (@(posedge clk) disable iff (!rst_n)
    sched_pick && (sched_pick_data || (sched_pick_marker == MARKER_SETUP))
    |-> (sched_abort_request == '0));

  // Track OPENs between the pick of an abort marker and the build of its header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_since_abort_q <= '0;
    end else begin
      if (sched_pick && (sched_pick_marker == MARKER_ABORT)) begin
        opened_since_abort_q[sched_pick_stream] <= 1'b0;
      end
      if (ingress_open_valid) begin
        opened_since_abort_q[ingress_open_stream] <= 1'b1;
      end
    end
  end

  // An abort header is built from the table of the use that timed out
  a_abort_number_held: assert property (@(posedge clk) disable iff (!rst_n)
    sched_abort_taken |-> !opened_since_abort_q[sched_abort_taken_stream]);

endmodule

bind fz_stream_ctrl fz_stream_ctrl_checker u_checker (
  .clk                       (clk),
  .rst_n                     (rst_n),
  .bridge_stream_valid       (bridge_stream_valid),
  .stream_bridge_ready       (stream_bridge_ready),
  .bridge_stream_data        (bridge_stream_data),
  .bridge_inject_valid       (bridge_inject_valid),
  .inject_bridge_ready       (inject_bridge_ready),
  .bridge_inject_data        (bridge_inject_data),
  .dist_inject_valid         (dist_inject_valid),
  .inject_dist_ready         (inject_dist_ready),
  .dist_inject_data          (dist_inject_data),
  .ctrl_mesh_flit            (ctrl_mesh_flit),
  .msg_egress_valid          (msg_egress_valid),
  .egress_msg_ready          (egress_msg_ready),
  .msg_egress_msg            (msg_egress_msg),
  .ingress_buffer_valid      (ingress_buffer_valid),
  .buffer_ingress_ready      (buffer_ingress_ready),
  .buffer_read_phase         (buffer_read_phase),
  .inject_buffer_read        (inject_buffer_read),
  .inject_queue_count        (inject_queue_count),
  .link_credits              (link_credits),
  .sink_stats_valid          (sink_stats_valid),
  .stats_event_count         (stats_event_count),
  .sched_inject_valid        (sched_inject_valid),
  .inject_sched_ready        (inject_sched_ready),
  .ingress_slots_alloc_valid (ingress_slots_alloc_valid),
  .ingress_slots_alloc_stream(ingress_slots_alloc_stream),
  .table_allocated           (table_allocated),
  .slots_room                (slots_room),
  .slots_ready               (slots_ready),
  .slots_used                (slots_used),
  .ingress_open_valid        (ingress_open_valid),
  .ingress_open_stream       (ingress_open_stream),
  .sched_slots_grant         (sched_slots_grant),
  .inject_slots_free_valid   (inject_slots_free_valid),
  .inject_slots_free_stream  (inject_slots_free_stream),
  .sched_pick                (u_sched.pick),
  .sched_pick_stream         (u_sched.grant_stream),
  .sched_pick_data           (u_sched.desc.is_data),
  .sched_pick_marker         (u_sched.desc.marker),
  .sched_pausing             (u_sched.pausing_q),
  .sched_pause_sent          (u_sched.pause_sent_q),
  .sched_end_sent_flags      (u_sched.end_sent_q),
  .sched_abort_request       (u_sched.abort_request),
  .sched_abort_taken         (u_sched.abort_taken),
  .sched_abort_taken_stream  (u_sched.queue_desc.stream),
  .table_mbist               (table_mbist)
);

`endif
