// Governor formal harness

module fz_governor_formal
  import fz_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input fz_ctrl_cfg_t            regs_ctrl_cfg,
  input logic                    dist_gov_repair_done,
  input logic                    stream_gov_open_valid,
  input logic [STREAM_W-1:0]     stream_gov_open_stream,
  input fz_mcast_addr_t          stream_gov_open_addr,
  input logic [WEIGHT_W-1:0]     stream_gov_open_weight,
  input logic                    stream_gov_open_mbist,
  input logic                    stream_gov_end_valid,
  input logic [STREAM_W-1:0]     stream_gov_end_stream,
  input logic                    sink_gov_done_valid,
  input logic [STREAM_W-1:0]     sink_gov_done_stream,
  input logic                    sink_gov_paused_valid,
  input logic [STREAM_W-1:0]     sink_gov_paused_stream,
  input logic [STREAMS-1:0]      msg_gov_paused_busy,
  input logic                    sink_gov_loaded_valid,
  input logic [TILE_INDEX_W-1:0] sink_gov_loaded_tile,
  input logic [3:0]              sink_gov_loaded_type,
  input fz_reg_req_t             regs_gov_req,
  input logic                    stats_gov_clear_valid,
  input logic [STREAM_W-1:0]     stats_gov_clear_stream
);

  fz_stream_state_e open_state;
  logic             open_held;
  fz_reg_rsp_t      gov_regs_rsp;
  fz_ctrl_status_t  ctrl_regs_status;
  logic             started_q;
  logic             repair_done_q;
  fz_reg_req_t      request_q;
  logic             request_waiting_q;

  fz_governor u_governor (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_ctrl_cfg            (regs_ctrl_cfg),
    .dist_gov_repair_done     (dist_gov_repair_done),
    .stream_gov_open_valid    (stream_gov_open_valid),
    .stream_gov_open_stream   (stream_gov_open_stream),
    .stream_gov_open_addr     (stream_gov_open_addr),
    .stream_gov_open_weight   (stream_gov_open_weight),
    .stream_gov_open_mbist    (stream_gov_open_mbist),
    .stream_gov_end_valid     (stream_gov_end_valid),
    .stream_gov_end_stream    (stream_gov_end_stream),
    .gov_stream_admit_valid   (),
    .gov_stream_admit_stream  (),
    .gov_stream_abort_valid   (),
    .gov_stream_abort_stream  (),
    .gov_stream_release_valid (),
    .gov_stream_release_stream(),
    .gov_done_valid           (),
    .gov_done_stream          (),
    .gov_error_valid          (),
    .gov_error_stream         (),
    .gov_stream_pause_valid   (),
    .gov_stream_pause_stream  (),
    .gov_stream_resume_valid  (),
    .gov_stream_resume_stream (),
    .gov_paused_valid         (),
    .gov_paused_stream        (),
    .msg_gov_paused_busy      (msg_gov_paused_busy),
    .sink_gov_done_valid      (sink_gov_done_valid),
    .sink_gov_done_stream     (sink_gov_done_stream),
    .sink_gov_paused_valid    (sink_gov_paused_valid),
    .sink_gov_paused_stream   (sink_gov_paused_stream),
    .sink_gov_loaded_valid    (sink_gov_loaded_valid),
    .sink_gov_loaded_tile     (sink_gov_loaded_tile),
    .sink_gov_loaded_type     (sink_gov_loaded_type),
    .regs_gov_req             (regs_gov_req),
    .gov_regs_rsp             (gov_regs_rsp),
    .stats_stream             (stream_gov_open_stream),
    .gov_stats_state          (open_state),
    .gov_stats_held           (open_held),
    .gov_stats_done_left      (),
    .gov_stats_admit_stamp    (),
    .gov_stats_end_stamp      (),
    .gov_stats_now            (),
    .gov_stats_weight         (),
    .gov_stats_paused_cycles  (),
    .gov_stats_flagged        (),
    .stats_gov_clear_valid    (stats_gov_clear_valid),
    .stats_gov_clear_stream   (stats_gov_clear_stream),
    .ctrl_regs_status         (ctrl_regs_status)
  );

  // Track reset, repair-done and the pending register request
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    repair_done_q <= rst_n && dist_gov_repair_done;
    request_q <= regs_gov_req;
    request_waiting_q <= rst_n && regs_gov_req.valid && !gov_regs_rsp.ready;
  end

  initial started_q = 1'b0;

  always @* begin
    // Hold reset in the first cycle only
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end

    // Open only a stream that is free
    if (stream_gov_open_valid && rst_n) begin
      assume ((open_state == STREAM_FREE) || (open_state == STREAM_DONE)
              || ((open_state == STREAM_ERROR) && !open_held));
    end

    // Keep repair-done once raised
    if (repair_done_q && rst_n) begin
      assume (dist_gov_repair_done);
    end

    // Hold a register request until it is answered
    if (request_waiting_q && rst_n) begin
      assume (regs_gov_req == request_q);
    end
  end

endmodule
