// Controller

module fz_ctrl
  import fz_pkg::*;
#(
  parameter fz_boot_table_t BOOT_TABLE = BUILD_BOOT_TABLE
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       tck,
  input  logic                       trst_n,

  // Power-up memory test strap
  input  logic                       boot_test,

  // Test port ingress
  input  logic                       s_axis_tvalid,
  output logic                       s_axis_tready,
  input  logic [FLIT_W-1:0]          s_axis_tdata,
  input  logic                       s_axis_tlast,

  // Test port egress
  output logic                       m_axis_tvalid,
  input  logic                       m_axis_tready,
  output logic [FLIT_W-1:0]          m_axis_tdata,
  output logic                       m_axis_tlast,

  // Register port
  input  logic                       psel,
  input  logic                       penable,
  input  logic                       pwrite,
  input  logic [APB_ADDR_W-1:0]      paddr,
  input  logic [31:0]                pwdata,
  input  logic [3:0]                 pstrb,
  input  logic [2:0]                 pprot,
  output logic [31:0]                prdata,
  output logic                       pready,
  output logic                       pslverr,
  output logic                       irq,

  // TAP
  input  logic                       tms,
  input  logic                       tdi,
  output logic                       tdo,
  output logic                       tdo_en,

  // Fuse macro
  output logic                       fuse_read_en,
  output logic [FUSE_ADDR_W-1:0]     fuse_read_addr,
  input  logic [31:0]                fuse_read_data,
  output logic                       fuse_prog_pulse,
  output logic [FUSE_BIT_ADDR_W-1:0] fuse_prog_addr,

  // Router (0,0) West port
  output fz_flit_t                   ctrl_mesh_flit,
  input  fz_credit_t                 mesh_ctrl_credit,
  input  fz_flit_t                   mesh_ctrl_flit,
  output fz_credit_t                 ctrl_mesh_credit
);

  localparam int unsigned FREE_W = $clog2(EGRESS_WORDS + 1);

  logic                        ctrl_rst_n;
  logic                        ctrl_trst_n;

  // Port bridge links
  logic                        tap_bridge_valid;
  logic                        bridge_tap_ready;
  logic [FLIT_W-1:0]           tap_bridge_data;
  logic                        tap_bridge_last;
  logic                        tap_bridge_abandon;
  logic                        bridge_stream_valid;
  logic                        stream_bridge_ready;
  logic [FLIT_W-1:0]           bridge_stream_data;
  logic                        bridge_stream_head;
  logic                        bridge_stream_tail;
  logic                        bridge_inject_valid;
  logic                        inject_bridge_ready;
  logic [FLIT_W-1:0]           bridge_inject_data;
  logic                        bridge_inject_head;
  logic                        bridge_inject_tail;
  logic                        sink_egress_valid;
  logic [FLIT_W-1:0]           sink_egress_data;
  logic                        sink_egress_last;
  logic                        sink_egress_reserved;
  logic [FREE_W-1:0]           egress_sink_free;
  logic                        msg_egress_valid;
  logic                        egress_msg_ready;
  fz_egress_msg_t              msg_egress_msg;
  logic                        egress_msg_held;
  fz_bridge_errors_t           bridge_regs_errors;

  // Register file links
  fz_reg_req_t                 tap_regs_req;
  fz_reg_rsp_t                 regs_tap_rsp;
  fz_ctrl_cfg_t                regs_ctrl_cfg;
  fz_ctrl_status_t             ctrl_regs_status;
  fz_stream_errors_t           stream_regs_errors;
  logic                        sink_regs_drop;
  logic                        bridge_regs_drop;
  logic                        egress_regs_drop;
  fz_reg_req_t                 regs_gov_req;
  fz_reg_rsp_t                 gov_regs_rsp;
  fz_reg_req_t                 regs_stream_req;
  fz_reg_rsp_t                 stream_regs_rsp;
  fz_reg_req_t                 regs_repair_req;
  logic                        regs_repair_reader;
  fz_reg_rsp_t                 repair_regs_rsp;

  // Core unit links
  logic                        dist_inject_valid;
  logic                        inject_dist_ready;
  logic [FLIT_W-1:0]           dist_inject_data;
  logic                        dist_inject_head;
  logic                        dist_inject_tail;
  logic                        dist_reader_ready;
  logic                        dist_repair_done;
  logic                        sink_gov_done_valid;
  logic [STREAM_W-1:0]         sink_gov_done_stream;
  logic                        sink_loaded_valid;
  logic [TILE_INDEX_W-1:0]     sink_loaded_tile;
  logic [3:0]                  sink_loaded_type;
  logic                        sink_stats_valid;
  logic [STREAM_W-1:0]         sink_stats_stream;
  logic                        sink_stats_drop;
  logic [DONE_PAYLOAD-1:0][31:0] sink_stats_counts;
  logic                        stream_gov_open_valid;
  logic [STREAM_W-1:0]         stream_gov_open_stream;
  fz_mcast_addr_t              stream_gov_open_addr;
  logic [WEIGHT_W-1:0]         stream_gov_open_weight;
  logic                        stream_gov_end_valid;
  logic [STREAM_W-1:0]         stream_gov_end_stream;
  logic                        gov_stream_admit_valid;
  logic [STREAM_W-1:0]         gov_stream_admit_stream;
  logic                        gov_stream_abort_valid;
  logic [STREAM_W-1:0]         gov_stream_abort_stream;
  logic                        gov_stream_release_valid;
  logic [STREAM_W-1:0]         gov_stream_release_stream;
  logic                        gov_done_valid;
  logic [STREAM_W-1:0]         gov_done_stream;
  logic                        gov_error_valid;
  logic [STREAM_W-1:0]         gov_error_stream;
  logic [STREAM_W-1:0]         stats_stream;
  fz_stream_state_e            gov_stats_state;
  logic                        gov_stats_held;
  logic [8:0]                  gov_stats_done_left;
  logic [31:0]                 gov_stats_admit_stamp;
  logic [31:0]                 gov_stats_end_stamp;
  logic [31:0]                 gov_stats_now;
  logic [BUDGET_W-1:0]         gov_stats_weight;
  logic                        stats_gov_clear_valid;
  logic [STREAM_W-1:0]         stats_gov_clear_stream;

  // Repair path links
  fz_ctrl_status_t             gov_regs_status;
  fz_reg_req_t                 regs_prog_req;
  fz_reg_rsp_t                 prog_regs_rsp;
  fz_reg_req_t                 regs_reader_req;
  fz_reg_rsp_t                 reader_regs_rsp;
  logic                        reader_window;
  logic                        reader_fuse_read_en;
  logic [FUSE_ADDR_W-1:0]      reader_fuse_read_addr;
  logic                        reader_busy;
  logic                        reader_dist_valid;
  logic [TILE_INDEX_W-1:0]     reader_dist_tile;
  logic [FLIT_W-1:0]           reader_dist_data;
  logic                        reader_dist_end;
  logic                        reader_prog_valid;
  logic [FUSE_ADDR_W:0]        reader_prog_next_free;
  logic                        reader_prog_blocked;
  logic                        reader_bad_session;
  logic                        reader_truncated;
  logic                        reader_merge_flagged;
  logic                        prog_fuse_read_en;
  logic [FUSE_ADDR_W-1:0]      prog_fuse_read_addr;
  logic                        prog_busy;
  logic                        prog_comp_start;
  logic                        comp_prog_busy;
  logic                        comp_prog_word_valid;
  logic                        prog_comp_word_ready;
  logic [31:0]                 comp_prog_word;
  logic                        comp_prog_end_valid;
  logic                        prog_comp_end_ready;
  logic [NUM_TILES-1:0]        comp_prog_mask;
  logic [15:0]                 comp_prog_token_bits;
  logic [31:0]                 comp_prog_bytes;
  logic [31:0]                 comp_prog_cycles;
  logic                        comp_prog_timeout;
  logic                        prog_regs_timeout;
  logic                        comp_inject_valid;
  logic [FLIT_W-1:0]           comp_inject_data;
  logic                        comp_inject_head;
  logic                        comp_inject_tail;
  logic                        repair_inject_valid;
  logic                        inject_repair_ready;
  logic [FLIT_W-1:0]           repair_inject_data;
  logic                        repair_inject_head;
  logic                        repair_inject_tail;
  logic                        sink_gov_paused_valid;
  logic [STREAM_W-1:0]         sink_gov_paused_stream;
  fz_flit_t                    sink_comp_flit;
  logic                        stream_gov_open_mbist;
  logic                        gov_stream_pause_valid;
  logic [STREAM_W-1:0]         gov_stream_pause_stream;
  logic                        gov_stream_resume_valid;
  logic [STREAM_W-1:0]         gov_stream_resume_stream;
  logic                        gov_paused_valid;
  logic [STREAM_W-1:0]         gov_paused_stream;
  logic [STREAMS-1:0]          msg_gov_paused_busy;
  logic [31:0]                 gov_stats_paused_cycles;
  logic                        gov_stats_flagged;

  // Retime the core and TAP resets at the block boundary
  fz_reset_sync #(
    .STAGES(BLOCK_RESET_STAGES)
  ) u_core_reset_retime (
    .clk        (clk),
    .async_rst_n(rst_n),
    .sync_rst_n (ctrl_rst_n)
  );

  fz_reset_sync #(
    .STAGES(BLOCK_RESET_STAGES)
  ) u_tap_reset_retime (
    .clk        (tck),
    .async_rst_n(trst_n),
    .sync_rst_n (ctrl_trst_n)
  );

  // Refuse a boot table that a band or a node could not run
  if (!boot_table_valid(BOOT_TABLE)) begin : g_bad_boot_table
    $error("fz_ctrl: a boot table field is out of range or one band outweighs BOOT_BUDGET");
  end

  // Split the repair window between the programmer and the fuse reader
  assign reader_window = regs_repair_reader;

  always_comb begin
    regs_prog_req = regs_repair_req;
    regs_prog_req.valid = regs_repair_req.valid && !reader_window;
    regs_reader_req = regs_repair_req;
    regs_reader_req.valid = regs_repair_req.valid && reader_window;
    repair_regs_rsp = reader_window ? reader_regs_rsp : prog_regs_rsp;
  end

  // The reader owns the fuse read port during the boot walk, the programmer after it
  assign fuse_read_en = reader_busy ? reader_fuse_read_en : prog_fuse_read_en;
  assign fuse_read_addr = reader_busy ? reader_fuse_read_addr : prog_fuse_read_addr;

  // Repair packets come from the distributor until repair-done, signature reads after it
  assign repair_inject_valid = dist_repair_done ? comp_inject_valid : dist_inject_valid;
  assign repair_inject_data = dist_repair_done ? comp_inject_data : dist_inject_data;
  assign repair_inject_head = dist_repair_done ? comp_inject_head : dist_inject_head;
  assign repair_inject_tail = dist_repair_done ? comp_inject_tail : dist_inject_tail;
  assign inject_dist_ready = !dist_repair_done && inject_repair_ready;

  // Status of the governor with the repair path's flags
  always_comb begin
    ctrl_regs_status = gov_regs_status;
    ctrl_regs_status.boot_bad_session = reader_bad_session;
    ctrl_regs_status.boot_truncated = reader_truncated;
    ctrl_regs_status.merge_flagged = reader_merge_flagged;
    ctrl_regs_status.prog_busy = prog_busy;
  end

  // Test access port
  fz_tap u_tap (
    .tck               (tck),
    .trst_n            (ctrl_trst_n),
    .tms               (tms),
    .tdi               (tdi),
    .tdo               (tdo),
    .tdo_en            (tdo_en),
    .clk               (clk),
    .rst_n             (ctrl_rst_n),
    .block_rst_n       (rst_n),
    .tap_bridge_valid  (tap_bridge_valid),
    .bridge_tap_ready  (bridge_tap_ready),
    .tap_bridge_data   (tap_bridge_data),
    .tap_bridge_last   (tap_bridge_last),
    .tap_bridge_abandon(tap_bridge_abandon),
    .tap_regs_req      (tap_regs_req),
    .regs_tap_rsp      (regs_tap_rsp)
  );

  // Repair compressor
  fz_compressor u_compressor (
    .clk                 (clk),
    .rst_n               (ctrl_rst_n),
    .prog_comp_start     (prog_comp_start),
    .comp_prog_busy      (comp_prog_busy),
    .comp_inject_valid   (comp_inject_valid),
    .inject_comp_ready   (dist_repair_done && inject_repair_ready),
    .comp_inject_data    (comp_inject_data),
    .comp_inject_head    (comp_inject_head),
    .comp_inject_tail    (comp_inject_tail),
    .sink_comp_flit      (sink_comp_flit),
    .comp_prog_word_valid(comp_prog_word_valid),
    .prog_comp_word_ready(prog_comp_word_ready),
    .comp_prog_word      (comp_prog_word),
    .comp_prog_end_valid (comp_prog_end_valid),
    .prog_comp_end_ready (prog_comp_end_ready),
    .comp_prog_mask      (comp_prog_mask),
    .comp_prog_token_bits(comp_prog_token_bits),
    .comp_prog_bytes     (comp_prog_bytes),
    .comp_prog_cycles    (comp_prog_cycles),
    .comp_prog_timeout   (comp_prog_timeout)
  );

  // Fuse programmer
  fz_fuse_prog u_fuse_prog (
    .clk                  (clk),
    .rst_n                (ctrl_rst_n),
    .regs_ctrl_cfg        (regs_ctrl_cfg),
    .regs_prog_req        (regs_prog_req),
    .prog_regs_rsp        (prog_regs_rsp),
    .reader_prog_valid    (reader_prog_valid),
    .reader_prog_next_free(reader_prog_next_free),
    .reader_prog_blocked  (reader_prog_blocked),
    .prog_comp_start      (prog_comp_start),
    .comp_prog_busy       (comp_prog_busy),
    .comp_prog_word_valid (comp_prog_word_valid),
    .prog_comp_word_ready (prog_comp_word_ready),
    .comp_prog_word       (comp_prog_word),
    .comp_prog_end_valid  (comp_prog_end_valid),
    .prog_comp_end_ready  (prog_comp_end_ready),
    .comp_prog_mask       (comp_prog_mask),
    .comp_prog_token_bits (comp_prog_token_bits),
    .comp_prog_bytes      (comp_prog_bytes),
    .comp_prog_cycles     (comp_prog_cycles),
    .comp_prog_timeout    (comp_prog_timeout),
    .prog_regs_timeout    (prog_regs_timeout),
    .prog_fuse_read_en    (prog_fuse_read_en),
    .prog_fuse_read_addr  (prog_fuse_read_addr),
    .fuse_read_data       (fuse_read_data),
    .fuse_prog_pulse      (fuse_prog_pulse),
    .fuse_prog_addr       (fuse_prog_addr),
    .prog_busy            (prog_busy)
  );

  // Fuse reader, decompressor and session merge
  fz_fuse_reader u_fuse_reader (
    .clk                  (clk),
    .rst_n                (ctrl_rst_n),
    .reader_fuse_read_en  (reader_fuse_read_en),
    .reader_fuse_read_addr(reader_fuse_read_addr),
    .fuse_read_data       (fuse_read_data),
    .reader_busy          (reader_busy),
    .reader_dist_valid    (reader_dist_valid),
    .dist_reader_ready    (dist_reader_ready),
    .reader_dist_tile     (reader_dist_tile),
    .reader_dist_data     (reader_dist_data),
    .reader_dist_end      (reader_dist_end),
    .reader_prog_valid    (reader_prog_valid),
    .reader_prog_next_free(reader_prog_next_free),
    .reader_prog_blocked  (reader_prog_blocked),
    .regs_reader_req      (regs_reader_req),
    .reader_regs_rsp      (reader_regs_rsp),
    .reader_bad_session   (reader_bad_session),
    .reader_truncated     (reader_truncated),
    .reader_merge_flagged (reader_merge_flagged)
  );

  // Port bridge
  fz_port_bridge u_bridge (
    .clk                 (clk),
    .rst_n               (ctrl_rst_n),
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

  // Count drops of the sink and of late read data together
  assign egress_regs_drop = sink_regs_drop || bridge_regs_drop;

  // Register file
  fz_regs u_regs (
    .clk               (clk),
    .rst_n             (ctrl_rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pprot             (pprot),
    .prdata            (prdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .irq               (irq),
    .tap_regs_req      (tap_regs_req),
    .regs_tap_rsp      (regs_tap_rsp),
    .regs_ctrl_cfg     (regs_ctrl_cfg),
    .ctrl_regs_status  (ctrl_regs_status),
    .bridge_regs_errors(bridge_regs_errors),
    .stream_regs_errors(stream_regs_errors),
    .sink_regs_drop    (egress_regs_drop),
    .prog_regs_timeout (prog_regs_timeout),
    .regs_gov_req      (regs_gov_req),
    .gov_regs_rsp      (gov_regs_rsp),
    .regs_stream_req   (regs_stream_req),
    .stream_regs_rsp   (stream_regs_rsp),
    .regs_repair_req   (regs_repair_req),
    .regs_repair_reader(regs_repair_reader),
    .repair_regs_rsp   (repair_regs_rsp)
  );

  // Stream control and injection
  fz_stream_ctrl u_stream (
    .clk                      (clk),
    .rst_n                    (ctrl_rst_n),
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
    .dist_inject_valid        (repair_inject_valid),
    .inject_dist_ready        (inject_repair_ready),
    .dist_inject_data         (repair_inject_data),
    .dist_inject_head         (repair_inject_head),
    .dist_inject_tail         (repair_inject_tail),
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
    .gov_stats_held           (gov_stats_held),
    .gov_stats_done_left      (gov_stats_done_left),
    .gov_stats_admit_stamp    (gov_stats_admit_stamp),
    .gov_stats_end_stamp      (gov_stats_end_stamp),
    .gov_stats_now            (gov_stats_now),
    .gov_stats_weight         (gov_stats_weight),
    .gov_stats_paused_cycles  (gov_stats_paused_cycles),
    .gov_stats_flagged        (gov_stats_flagged),
    .stats_gov_clear_valid    (stats_gov_clear_valid),
    .stats_gov_clear_stream   (stats_gov_clear_stream)
  );

  // Power governor
  fz_governor u_governor (
    .clk                      (clk),
    .rst_n                    (ctrl_rst_n),
    .regs_ctrl_cfg            (regs_ctrl_cfg),
    .dist_gov_repair_done     (dist_repair_done),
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
    .sink_gov_done_valid      (sink_gov_done_valid),
    .sink_gov_done_stream     (sink_gov_done_stream),
    .sink_gov_paused_valid    (sink_gov_paused_valid),
    .sink_gov_paused_stream   (sink_gov_paused_stream),
    .sink_gov_loaded_valid    (sink_loaded_valid),
    .sink_gov_loaded_tile     (sink_loaded_tile),
    .sink_gov_loaded_type     (sink_loaded_type),
    .regs_gov_req             (regs_gov_req),
    .gov_regs_rsp             (gov_regs_rsp),
    .stats_stream             (stats_stream),
    .gov_stats_state          (gov_stats_state),
    .gov_stats_held           (gov_stats_held),
    .gov_stats_done_left      (gov_stats_done_left),
    .gov_stats_admit_stamp    (gov_stats_admit_stamp),
    .gov_stats_end_stamp      (gov_stats_end_stamp),
    .gov_stats_now            (gov_stats_now),
    .gov_stats_weight         (gov_stats_weight),
    .gov_stats_paused_cycles  (gov_stats_paused_cycles),
    .gov_stats_flagged        (gov_stats_flagged),
    .stats_gov_clear_valid    (stats_gov_clear_valid),
    .stats_gov_clear_stream   (stats_gov_clear_stream),
    .ctrl_regs_status         (gov_regs_status)
  );

  // Response sink
  fz_resp_sink u_sink (
    .clk                 (clk),
    .rst_n               (ctrl_rst_n),
    .mesh_ctrl_flit      (mesh_ctrl_flit),
    .ctrl_mesh_credit    (ctrl_mesh_credit),
    .sink_egress_valid   (sink_egress_valid),
    .sink_egress_data    (sink_egress_data),
    .sink_egress_last    (sink_egress_last),
    .sink_egress_reserved(sink_egress_reserved),
    .egress_sink_free    (egress_sink_free),
    .sink_regs_drop      (sink_regs_drop),
    .sink_gov_done_valid (sink_gov_done_valid),
    .sink_gov_done_stream(sink_gov_done_stream),
    .sink_loaded_valid   (sink_loaded_valid),
    .sink_loaded_tile    (sink_loaded_tile),
    .sink_loaded_type    (sink_loaded_type),
    .sink_stats_valid    (sink_stats_valid),
    .sink_stats_stream   (sink_stats_stream),
    .sink_stats_drop     (sink_stats_drop),
    .sink_stats_counts   (sink_stats_counts),
    .sink_gov_paused_valid (sink_gov_paused_valid),
    .sink_gov_paused_stream(sink_gov_paused_stream),
    .sink_comp_flit        (sink_comp_flit)
  );

  // Repair distributor
  fz_repair_dist u_repair_dist (
    .clk              (clk),
    .rst_n            (ctrl_rst_n),
    .reader_dist_valid(reader_dist_valid),
    .dist_reader_ready(dist_reader_ready),
    .reader_dist_tile (reader_dist_tile),
    .reader_dist_data (reader_dist_data),
    .reader_dist_end  (reader_dist_end),
    .dist_inject_valid(dist_inject_valid),
    .inject_dist_ready(inject_dist_ready),
    .dist_inject_data (dist_inject_data),
    .dist_inject_head (dist_inject_head),
    .dist_inject_tail (dist_inject_tail),
    .sink_loaded_valid(sink_loaded_valid),
    .dist_repair_done (dist_repair_done)
  );

endmodule
