// Test node

module fz_node
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tile coordinates, tied to constants by the cluster tile
    input logic [COORD_W-1:0] tile_x,
    input logic [COORD_W-1:0] tile_y,

    // Boot table's program for the tile's type, tied to constants by the cluster tile
    input fz_boot_program_t boot_program,

    // Hub side
    input  fz_flit_t hub_node_flit,
    output logic     node_hub_ready,
    output fz_flit_t node_hub_flit,
    input  logic     hub_node_ready,

    // Tile side
    output fz_tile_ctl_t node_tile_ctl,
    input  fz_tile_sts_t tile_node_sts
);

  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SLOT_CONTROL = 2;

  logic                                                    gated_clk;
  logic                                                    clock_enable;
  logic                                                    capture_ack_sync;

  // Slots
  logic [        SLOTS-1:0]                                ingress_slot_full;
  logic [        SLOTS-1:0][MAX_PKT_FLITS-1:0][FLIT_W-1:0] ingress_slot_words;
  logic [        SLOTS-1:0]                                consumer_slot_release;
  logic                                                    ingress_order_valid;
  logic [       SLOT_W-1:0]                                ingress_order_slot;
  logic                                                    ingress_busy;

  // Shifter
  logic                                                    shifter_order_pop;
  logic [        SLOTS-1:0]                                shifter_slot_release;
  logic [SCAN_CHANNELS-1:0]                                shifter_tile_scan_in;
  logic                                                    shifter_tile_scan_enable;
  logic                                                    shifter_tile_shift_strobe;
  logic [SCAN_CHANNELS-1:0]                                shifter_compare_expected;
  logic [SCAN_CHANNELS-1:0]                                shifter_compare_mask;
  logic [             31:0]                                shifter_compare_pattern;
  logic [             15:0]                                shifter_compare_cycle;
  logic                                                    shifter_compare_enable;
  logic                                                    shifter_stream_setup;
  logic                                                    shifter_window_active;
  logic                                                    shifter_window_active_next;
  logic                                                    shifter_done_request;
  logic [ DONE_PAYLOAD-1:0][FLIT_W-1:0]                    shifter_done_words;
  logic                                                    shifter_paused_request;
  logic [     STREAM_W-1:0]                                shifter_stream_number;
  logic [             31:0]                                shifter_shift_slots;
  logic [             31:0]                                shifter_lost_strobes;
  logic [             31:0]                                shifter_capture_errors;
  logic [             31:0]                                shifter_patterns;
  logic                                                    shifter_capture_error_sticky;
  logic                                                    shifter_stream_active;
  logic                                                    shifter_stream_paused;
  logic                                                    shifter_busy;

  // Capture
  logic                                                    phase_capture_match_next;
  logic                                                    capture_tile_req;
  logic                                                    capture_shifter_error;
  logic                                                    capture_shifter_release_error;
  logic                                                    capture_shifter_open;
  logic                                                    capture_busy;
  logic                                                    shifter_mbist_active;

  // Compare
  logic                                                    compare_shifter_hold;
  logic                                                    compare_shifter_idle;
  logic                                                    compare_resp_valid;
  logic [             31:0]                                compare_resp_pattern;
  logic [             15:0]                                compare_resp_cycle;
  logic [SCAN_CHANNELS-1:0]                                compare_resp_bits;
  logic [             31:0]                                compare_fails;
  logic [             31:0]                                compare_overflows;
  logic                                                    compare_fail_sticky;

  // Registers
  logic                                                    regs_slot_release;
  logic                                                    regs_resp_request;
  logic                                                    regs_resp_read;
  logic [     STREAM_W-1:0]                                regs_resp_tag;
  logic [              7:0]                                regs_resp_addr;
  logic [              2:0]                                regs_resp_length;
  logic [             31:0]                                regs_resp_read_data;
  logic [             15:0]                                regs_capture_offset;
  logic [              3:0]                                regs_capture_period;
  logic [             15:0]                                regs_capture_timeout;
  logic [             15:0]                                regs_capture_timeout_last;
  logic [             15:0]                                regs_fail_limit;
  logic                                                    regs_harvested;
  logic                                                    regs_busy;

  // Repair loader
  logic [        SLOTS-1:0]                                repair_slot_release;
  logic                                                    repair_tile_si;
  logic                                                    repair_tile_shift;
  logic                                                    repair_tile_update;
  logic                                                    repair_resp_request;
  logic                                                    repair_loaded;
  logic                                                    repair_busy;

  // MBIST engine
  logic                                                    shifter_mbist_start;
  logic                                                    shifter_mbist_pause;
  logic                                                    shifter_mbist_resume;
  logic                                                    shifter_mbist_abort;
  logic                                                    mbist_shifter_paused;
  logic                                                    mbist_shifter_done;
  logic [             31:0]                                mbist_tested_count;
  logic [             31:0]                                mbist_failed_count;
  logic [             31:0]                                mbist_unrepairable_count;
  logic                                                    regs_mbist_write;
  logic [              7:0]                                regs_mbist_addr;
  logic [             31:0]                                regs_mbist_wdata;
  logic [             31:0]                                mbist_regs_read_data;
  logic                                                    mbist_repair_readback;
  logic                                                    repair_mbist_readback_done;
  logic [REPAIR_FIELD_BITS-1:0]                            repair_mbist_field;
  logic [ MEM_SELECT_W-1:0]                                mbist_tile_mem_select;
  logic [   MEM_ADDR_W-1:0]                                mbist_tile_mem_addr;
  logic [   MEM_DATA_W-1:0]                                mbist_tile_mem_wdata;
  logic                                                    mbist_tile_mem_read;
  logic                                                    mbist_tile_mem_write;
  logic                                                    mbist_busy;

  // Response packetizer
  logic                                                    resp_compare_pop;
  logic                                                    resp_shifter_done_taken;
  logic                                                    resp_shifter_paused_taken;
  logic                                                    resp_regs_taken;
  logic [              7:0]                                resp_regs_read_addr;
  logic                                                    resp_repair_taken;
  logic                                                    resp_busy;

  // Gate the node clock while idle, never in reset. Ingress and the acknowledge synchronizer
  // stay on the free-running clock.
  assign clock_enable = ingress_busy || shifter_busy || regs_busy || repair_busy || resp_busy ||
                        compare_resp_valid || mbist_busy || capture_busy;

  fz_clk_gate u_clk_gate (
      .clk        (clk),
      .enable     (clock_enable),
      .test_enable(!rst_n),
      .gated_clk  (gated_clk)
  );

  fz_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_ack_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(tile_node_sts.capture_ack),
      .sync_out(capture_ack_sync)
  );

  // Packet slots
  always_comb begin
    consumer_slot_release = shifter_slot_release | repair_slot_release;
    consumer_slot_release[SLOT_CONTROL] = consumer_slot_release[SLOT_CONTROL] | regs_slot_release;
  end

  fz_node_ingress #(
      .SLOTS(SLOTS)
  ) u_ingress (
      .clk                  (clk),
      .rst_n                (rst_n),
      .hub_node_flit        (hub_node_flit),
      .node_hub_ready       (node_hub_ready),
      .ingress_slot_full    (ingress_slot_full),
      .ingress_slot_words   (ingress_slot_words),
      .consumer_slot_release(consumer_slot_release),
      .ingress_order_valid  (ingress_order_valid),
      .ingress_order_slot   (ingress_order_slot),
      .shifter_order_pop    (shifter_order_pop),
      .ingress_busy         (ingress_busy)
  );

  // Scan shifter and capture
  fz_node_shifter #(
      .SLOTS(SLOTS)
  ) u_shifter (
      .clk                         (gated_clk),
      .rst_n                       (rst_n),
      .ingress_slot_full           (ingress_slot_full),
      .ingress_slot_words          (ingress_slot_words),
      .ingress_order_valid         (ingress_order_valid),
      .ingress_order_slot          (ingress_order_slot),
      .shifter_order_pop           (shifter_order_pop),
      .shifter_slot_release        (shifter_slot_release),
      .shifter_tile_scan_in        (shifter_tile_scan_in),
      .shifter_tile_scan_enable    (shifter_tile_scan_enable),
      .shifter_tile_shift_strobe   (shifter_tile_shift_strobe),
      .shifter_compare_expected    (shifter_compare_expected),
      .shifter_compare_mask        (shifter_compare_mask),
      .shifter_compare_pattern     (shifter_compare_pattern),
      .shifter_compare_cycle       (shifter_compare_cycle),
      .shifter_compare_enable      (shifter_compare_enable),
      .shifter_stream_setup        (shifter_stream_setup),
      .compare_shifter_hold        (compare_shifter_hold),
      .compare_shifter_idle        (compare_shifter_idle),
      .compare_fails               (compare_fails),
      .compare_overflows           (compare_overflows),
      .shifter_window_active       (shifter_window_active),
      .shifter_window_active_next  (shifter_window_active_next),
      .capture_shifter_error       (capture_shifter_error),
      .capture_shifter_release_error(capture_shifter_release_error),
      .capture_shifter_open        (capture_shifter_open),
      .regs_harvested              (regs_harvested),
      .shifter_mbist_start         (shifter_mbist_start),
      .shifter_mbist_pause         (shifter_mbist_pause),
      .shifter_mbist_resume        (shifter_mbist_resume),
      .shifter_mbist_abort         (shifter_mbist_abort),
      .mbist_shifter_paused        (mbist_shifter_paused),
      .mbist_shifter_done          (mbist_shifter_done),
      .mbist_tested_count          (mbist_tested_count),
      .mbist_failed_count          (mbist_failed_count),
      .mbist_unrepairable_count    (mbist_unrepairable_count),
      .shifter_done_request        (shifter_done_request),
      .resp_shifter_done_taken     (resp_shifter_done_taken),
      .shifter_done_words          (shifter_done_words),
      .shifter_paused_request      (shifter_paused_request),
      .resp_shifter_paused_taken   (resp_shifter_paused_taken),
      .shifter_stream_number       (shifter_stream_number),
      .shifter_shift_slots         (shifter_shift_slots),
      .shifter_lost_strobes        (shifter_lost_strobes),
      .shifter_capture_errors      (shifter_capture_errors),
      .shifter_patterns            (shifter_patterns),
      .shifter_capture_error_sticky(shifter_capture_error_sticky),
      .shifter_stream_active       (shifter_stream_active),
      .shifter_stream_paused       (shifter_stream_paused),
      .shifter_mbist_active        (shifter_mbist_active),
      .shifter_busy                (shifter_busy)
  );

  // The capture phase counter stays on the free-running clock, so every node
  // counts the same cycles from the common reset release.
  fz_node_phase u_phase (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_capture_offset     (regs_capture_offset),
      .regs_capture_period     (regs_capture_period),
      .phase_capture_match_next(phase_capture_match_next)
  );

  fz_node_capture u_capture (
      .clk                          (gated_clk),
      .rst_n                        (rst_n),
      .shifter_window_active        (shifter_window_active),
      .shifter_window_active_next   (shifter_window_active_next),
      .regs_capture_timeout         (regs_capture_timeout),
      .regs_capture_timeout_last    (regs_capture_timeout_last),
      .phase_capture_match_next     (phase_capture_match_next),
      .tile_capture_ack_sync        (capture_ack_sync),
      .capture_tile_req             (capture_tile_req),
      .capture_shifter_error        (capture_shifter_error),
      .capture_shifter_release_error(capture_shifter_release_error),
      .capture_shifter_open         (capture_shifter_open),
      .capture_busy                 (capture_busy)
  );

  // Compare and fail log
  fz_node_compare u_compare (
      .clk                      (gated_clk),
      .rst_n                    (rst_n),
      .shifter_tile_shift_strobe(shifter_tile_shift_strobe),
      .tile_scan_out            (tile_node_sts.scan_out),
      .shifter_compare_expected (shifter_compare_expected),
      .shifter_compare_mask     (shifter_compare_mask),
      .shifter_compare_pattern  (shifter_compare_pattern),
      .shifter_compare_cycle    (shifter_compare_cycle),
      .shifter_compare_enable   (shifter_compare_enable),
      .shifter_stream_setup     (shifter_stream_setup),
      .regs_fail_limit          (regs_fail_limit),
      .compare_shifter_hold     (compare_shifter_hold),
      .compare_shifter_idle     (compare_shifter_idle),
      .compare_resp_valid       (compare_resp_valid),
      .resp_compare_pop         (resp_compare_pop),
      .compare_resp_pattern     (compare_resp_pattern),
      .compare_resp_cycle       (compare_resp_cycle),
      .compare_resp_bits        (compare_resp_bits),
      .compare_fails            (compare_fails),
      .compare_overflows        (compare_overflows),
      .compare_fail_sticky      (compare_fail_sticky)
  );

  // Registers
  fz_node_regs u_regs (
      .clk                         (gated_clk),
      .rst_n                       (rst_n),
      .control_slot_full           (ingress_slot_full[SLOT_CONTROL]),
      .control_slot_words          (ingress_slot_words[SLOT_CONTROL]),
      .regs_slot_release           (regs_slot_release),
      .regs_resp_request           (regs_resp_request),
      .regs_resp_read              (regs_resp_read),
      .regs_resp_tag               (regs_resp_tag),
      .regs_resp_addr              (regs_resp_addr),
      .regs_resp_length            (regs_resp_length),
      .resp_regs_taken             (resp_regs_taken),
      .resp_regs_read_addr         (resp_regs_read_addr),
      .regs_resp_read_data         (regs_resp_read_data),
      .regs_capture_offset         (regs_capture_offset),
      .regs_capture_period         (regs_capture_period),
      .regs_capture_timeout        (regs_capture_timeout),
      .regs_capture_timeout_last   (regs_capture_timeout_last),
      .regs_fail_limit             (regs_fail_limit),
      .regs_harvested              (regs_harvested),
      .tile_type                   (tile_node_sts.tile_type),
      .compare_fail_sticky         (compare_fail_sticky),
      .shifter_stream_active       (shifter_stream_active),
      .shifter_stream_paused       (shifter_stream_paused),
      .shifter_capture_error_sticky(shifter_capture_error_sticky),
      .repair_loaded               (repair_loaded),
      .shifter_shift_slots         (shifter_shift_slots),
      .shifter_lost_strobes        (shifter_lost_strobes),
      .compare_fails               (compare_fails),
      .compare_overflows           (compare_overflows),
      .shifter_capture_errors      (shifter_capture_errors),
      .shifter_patterns            (shifter_patterns),
      .regs_mbist_write            (regs_mbist_write),
      .regs_mbist_addr             (regs_mbist_addr),
      .regs_mbist_wdata            (regs_mbist_wdata),
      .mbist_regs_read_data        (mbist_regs_read_data),
      .regs_busy                   (regs_busy)
  );

  // MBIST engine and redundancy analysis
  fz_node_mbist u_mbist (
      .clk                       (gated_clk),
      .rst_n                     (rst_n),
      .regs_mbist_write          (regs_mbist_write),
      .regs_mbist_addr           (regs_mbist_addr),
      .regs_mbist_wdata          (regs_mbist_wdata),
      .resp_mbist_read_addr      (resp_regs_read_addr),
      .mbist_regs_read_data      (mbist_regs_read_data),
      .shifter_mbist_start       (shifter_mbist_start),
      .shifter_mbist_pause       (shifter_mbist_pause),
      .shifter_mbist_resume      (shifter_mbist_resume),
      .shifter_mbist_abort       (shifter_mbist_abort),
      .mbist_shifter_paused      (mbist_shifter_paused),
      .mbist_shifter_done        (mbist_shifter_done),
      .mbist_tested_count        (mbist_tested_count),
      .mbist_failed_count        (mbist_failed_count),
      .mbist_unrepairable_count  (mbist_unrepairable_count),
      .mbist_repair_readback     (mbist_repair_readback),
      .repair_mbist_readback_done(repair_mbist_readback_done),
      .repair_mbist_field        (repair_mbist_field),
      .mbist_tile_mem_select     (mbist_tile_mem_select),
      .mbist_tile_mem_addr       (mbist_tile_mem_addr),
      .mbist_tile_mem_wdata      (mbist_tile_mem_wdata),
      .mbist_tile_mem_read       (mbist_tile_mem_read),
      .mbist_tile_mem_write      (mbist_tile_mem_write),
      .tile_mem_rdata            (tile_node_sts.mem_rdata),
      .mbist_busy                (mbist_busy)
  );

  // Repair chain loader
  fz_node_repair #(
      .SLOTS(SLOTS)
  ) u_repair (
      .clk                (gated_clk),
      .rst_n              (rst_n),
      .ingress_slot_full  (ingress_slot_full),
      .ingress_slot_words (ingress_slot_words),
      .repair_slot_release(repair_slot_release),
      .repair_tile_si     (repair_tile_si),
      .repair_tile_shift  (repair_tile_shift),
      .repair_tile_update (repair_tile_update),
      .repair_resp_request(repair_resp_request),
      .resp_repair_taken  (resp_repair_taken),
      .tile_repair_so     (tile_node_sts.repair_so),
      .mbist_repair_readback(mbist_repair_readback),
      .repair_mbist_readback_done(repair_mbist_readback_done),
      .repair_mbist_field (repair_mbist_field),
      .shifter_repair_hold(shifter_mbist_active),
      .repair_loaded      (repair_loaded),
      .repair_busy        (repair_busy)
  );

  // Responses
  fz_node_resp u_resp (
      .clk                    (gated_clk),
      .rst_n                  (rst_n),
      .tile_x                 (tile_x),
      .tile_y                 (tile_y),
      .node_hub_flit          (node_hub_flit),
      .hub_node_ready         (hub_node_ready),
      .compare_resp_valid     (compare_resp_valid),
      .resp_compare_pop       (resp_compare_pop),
      .compare_resp_pattern   (compare_resp_pattern),
      .compare_resp_cycle     (compare_resp_cycle),
      .compare_resp_bits      (compare_resp_bits),
      .shifter_done_request   (shifter_done_request),
      .resp_shifter_done_taken(resp_shifter_done_taken),
      .shifter_done_words     (shifter_done_words),
      .shifter_paused_request (shifter_paused_request),
      .resp_shifter_paused_taken(resp_shifter_paused_taken),
      .shifter_stream_number  (shifter_stream_number),
      .regs_resp_request      (regs_resp_request),
      .regs_resp_read         (regs_resp_read),
      .regs_resp_tag          (regs_resp_tag),
      .regs_resp_addr         (regs_resp_addr),
      .regs_resp_length       (regs_resp_length),
      .resp_regs_taken        (resp_regs_taken),
      .resp_regs_read_addr    (resp_regs_read_addr),
      .regs_resp_read_data    (regs_resp_read_data),
      .repair_resp_request    (repair_resp_request),
      .resp_repair_taken      (resp_repair_taken),
      .tile_type              (tile_node_sts.tile_type),
      .resp_busy              (resp_busy)
  );

  // Tile port
  always_comb begin
    node_tile_ctl = '0;
    node_tile_ctl.mem_select = mbist_tile_mem_select;
    node_tile_ctl.mem_addr = mbist_tile_mem_addr;
    node_tile_ctl.mem_wdata = mbist_tile_mem_wdata;
    node_tile_ctl.mem_read = mbist_tile_mem_read;
    node_tile_ctl.mem_write = mbist_tile_mem_write;
    node_tile_ctl.scan_in = shifter_tile_scan_in;
    node_tile_ctl.scan_enable = shifter_tile_scan_enable;
    node_tile_ctl.shift_strobe = shifter_tile_shift_strobe;
    node_tile_ctl.capture_req = capture_tile_req;
    node_tile_ctl.repair_si = repair_tile_si;
    node_tile_ctl.repair_shift = repair_tile_shift;
    node_tile_ctl.repair_update = repair_tile_update;
  end

endmodule
