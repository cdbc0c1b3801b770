// Test node checker binding

bind fz_node fz_node_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .node_hub_ready  (node_hub_ready),
    .node_hub_flit   (node_hub_flit),
    .hub_node_ready  (hub_node_ready),
    .node_tile_ctl   (node_tile_ctl),
    .clock_enable    (clock_enable),
    .capture_ack_sync(capture_ack_sync),
    .capture_offset  (regs_capture_offset),
    .capture_period  (regs_capture_period),
    .accept_enable   (u_ingress.accept_enable_q),
    .in_packet       (u_ingress.in_packet_q),
    .order_push      (u_ingress.order_push),
    .order_push_ready(u_ingress.order_push_ready),
    .slot_strobe     (u_shifter.slot_strobe),
    .slot_lost       (u_shifter.slot_lost),
    .slot_hold       (u_shifter.slot_hold),
    .record_available(u_shifter.record_available),
    .stream_setup    (u_shifter.setup_apply),
    .window_active   (shifter_window_active),
    .shift_slots     (shifter_shift_slots),
    .lost_strobes    (shifter_lost_strobes),
    .timeout_now     (u_capture.timeout_now),
    .fail_push       (u_compare.fail_push),
    .fail_fifo_ready (u_compare.fifo_in_ready)
);
