// Controller register file

module fz_regs
  import fz_pkg::*;
(
    input logic clk,
    // The bound checker's disable iff samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 slave. A request is decoded in its setup phase and acted on in its
    // access phase, so penable is not needed. Protection attributes are not
    // checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // TAP register access
    input  fz_reg_req_t tap_regs_req,
    output fz_reg_rsp_t regs_tap_rsp,

    // Controller configuration and status
    output fz_ctrl_cfg_t    regs_ctrl_cfg,
    input  fz_ctrl_status_t ctrl_regs_status,

    // Error events
    input fz_bridge_errors_t bridge_regs_errors,
    input fz_stream_errors_t stream_regs_errors,
    input logic              sink_regs_drop,
    input logic              prog_regs_timeout,

    // Unit windows
    output fz_reg_req_t regs_gov_req,
    input  fz_reg_rsp_t gov_regs_rsp,
    output fz_reg_req_t regs_stream_req,
    input  fz_reg_rsp_t stream_regs_rsp,
    output fz_reg_req_t regs_repair_req,
    output logic        regs_repair_reader,
    input  fz_reg_rsp_t repair_regs_rsp
);

  // Identification
  localparam logic [15:0] ID_BLOCK = 16'h465a;
  localparam logic [7:0] ID_VERSION = 8'h01;
  localparam logic [31:0] ID_VALUE = {ID_BLOCK, ID_VERSION, 7'b0, IS_SMALL};

  // Register fields
  localparam int unsigned CONTROL_IRQ_ENABLE_BIT = 0;
  localparam int unsigned STATUS_REPAIR_DONE_BIT = 0;
  localparam int unsigned STATUS_BUDGET_PENDING_BIT = 1;
  localparam int unsigned STATUS_ADMISSION_HELD_BIT = 2;
  localparam int unsigned STATUS_STREAM_FLAGGED_BIT = 3;
  localparam int unsigned STATUS_STREAM_ERROR_BIT = 4;
  localparam int unsigned STATUS_BOOT_BAD_SESSION_BIT = 5;
  localparam int unsigned STATUS_BOOT_TRUNCATED_BIT = 6;
  localparam int unsigned STATUS_MERGE_FLAGGED_BIT = 7;
  localparam int unsigned STATUS_PROG_BUSY_BIT = 8;
  localparam int unsigned IRQ_STREAM_ERROR_BIT = 0;
  localparam int unsigned IRQ_STREAM_FLAGGED_BIT = 1;
  localparam int unsigned IRQ_INGRESS_ERROR_BIT = 2;
  localparam int unsigned IRQ_EGRESS_DROP_BIT = 3;
  localparam int unsigned IRQ_REPAIR_DONE_BIT = 4;
  localparam int unsigned IRQ_BUDGET_REACHED_BIT = 5;
  localparam int unsigned IRQ_CAUSES = 6;

  // Reset values
  localparam logic [BUDGET_W-1:0] BUDGET_RESET = 16'hffff;
  localparam logic [7:0] AGE_LIMIT_RESET = 8'd16;
  localparam logic [31:0] STREAM_TIMEOUT_RESET = 32'h0010_0000;
  localparam logic [3:0] FUSE_READ_LATENCY_RESET = 4'd2;
  localparam logic [15:0] FUSE_PULSE_WIDTH_RESET = 16'd1066;
  localparam logic [3:0] FUSE_RETRY_LIMIT_RESET = 4'd3;

  localparam logic [APB_ADDR_W-1:0] TILE_WINDOW_BYTES = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] STREAM_WINDOW_BYTES = APB_ADDR_W'(STREAMS * STREAM_WINDOW_STRIDE);

  localparam int unsigned ERROR_COUNTERS = 10;
  localparam int unsigned REQUESTERS = 2;
  localparam int unsigned REQUESTER_APB = 0;
  localparam int unsigned REQUESTER_TAP = 1;

  // Local registers, one select bit each
  localparam int unsigned LOCAL_ID = 0;
  localparam int unsigned LOCAL_CONTROL = 1;
  localparam int unsigned LOCAL_STATUS = 2;
  localparam int unsigned LOCAL_IRQ_STATUS = 3;
  localparam int unsigned LOCAL_BUDGET = 4;
  localparam int unsigned LOCAL_LIVE_BUDGET = 5;
  localparam int unsigned LOCAL_ADMITTED_WEIGHT = 6;
  localparam int unsigned LOCAL_PAUSING_WEIGHT = 7;
  localparam int unsigned LOCAL_AGE_LIMIT = 8;
  localparam int unsigned LOCAL_STREAM_TIMEOUT = 9;
  localparam int unsigned LOCAL_CYCLE_LO = 10;
  localparam int unsigned LOCAL_CYCLE_HI = 11;
  localparam int unsigned LOCAL_WEIGHT_ACC_LO = 12;
  localparam int unsigned LOCAL_WEIGHT_ACC_HI = 13;
  localparam int unsigned LOCAL_FUSE_READ_LATENCY = 14;
  localparam int unsigned LOCAL_FUSE_PULSE_WIDTH = 15;
  localparam int unsigned LOCAL_FUSE_RETRY_LIMIT = 16;
  localparam int unsigned LOCAL_ERROR_FIRST = 17;
  localparam int unsigned LOCAL_REGS = LOCAL_ERROR_FIRST + ERROR_COUNTERS;

  localparam logic [LOCAL_REGS-1:0] LOCAL_WRITABLE =
      (LOCAL_REGS'(1) << LOCAL_CONTROL) |
      (LOCAL_REGS'(1) << LOCAL_IRQ_STATUS) |
      (LOCAL_REGS'(1) << LOCAL_BUDGET) |
      (LOCAL_REGS'(1) << LOCAL_AGE_LIMIT) |
      (LOCAL_REGS'(1) << LOCAL_STREAM_TIMEOUT) |
      (LOCAL_REGS'(1) << LOCAL_FUSE_READ_LATENCY) |
      (LOCAL_REGS'(1) << LOCAL_FUSE_PULSE_WIDTH) |
      (LOCAL_REGS'(1) << LOCAL_FUSE_RETRY_LIMIT) |
      (LOCAL_REGS'({ERROR_COUNTERS{1'b1}}) << LOCAL_ERROR_FIRST);

  typedef enum logic [2:0] {
    TARGET_LOCAL  = 3'd0,
    TARGET_REPAIR = 3'd1,
    TARGET_TILE   = 3'd2,
    TARGET_STREAM = 3'd3,
    TARGET_NONE   = 3'd4
  } target_e;

  // Requests of both sides, decoded side by side
  logic        [APB_ADDR_W-1:0] request_addr          [    REQUESTERS];
  logic                         request_write         [    REQUESTERS];
  logic        [          31:0] request_wdata         [    REQUESTERS];
  logic                         request_full_strobe   [    REQUESTERS];
  target_e                      request_target        [    REQUESTERS];
  logic        [LOCAL_REGS-1:0] request_select        [    REQUESTERS];
  logic                         request_local_error   [    REQUESTERS];
  logic        [          31:0] request_rdata         [    REQUESTERS];
  logic        [          31:0] local_value           [    LOCAL_REGS];

  // Access engine
  logic                         apb_served_q;
  logic                         tap_served_q;
  logic                         window_busy_q;
  logic                         window_owner_q;
  logic                         window_repair_q;
  logic                         window_tile_q;
  logic                         window_stream_q;
  logic                         window_reader_q;

  logic                         apb_request;
  logic                         tap_request;
  logic                         serve;
  logic                         serve_owner;
  logic                         serve_write;
  logic        [          31:0] serve_wdata;
  logic                         serve_full_strobe;
  target_e                      serve_target;
  logic        [LOCAL_REGS-1:0] serve_select;
  logic                         serve_local_error;
  logic                         local_write;
  logic                         window_start;
  fz_reg_rsp_t                  window_rsp;
  logic                         window_done;

  logic                         apb_ready_q;
  logic        [          31:0] apb_rdata_q;
  logic                         apb_error_q;
  fz_reg_rsp_t                  tap_rsp_q;
  fz_reg_req_t                  window_req_q;

  // Access phase strobes
  logic        [LOCAL_REGS-1:0] write_select_q;
  logic        [          31:0] write_data_q;
  logic        [REQUESTERS-1:0] cycle_latch_q;
  logic        [REQUESTERS-1:0] weight_latch_q;

  // Registers
  logic                         irq_enable_q;
  logic        [  BUDGET_W-1:0] budget_q;
  logic        [           7:0] age_limit_q;
  logic        [          31:0] stream_timeout_q;
  logic        [           3:0] fuse_read_latency_q;
  logic        [          15:0] fuse_pulse_width_q;
  logic        [           3:0] fuse_retry_limit_q;
  logic        [IRQ_CAUSES-1:0] irq_status_q;
  logic        [IRQ_CAUSES-1:0] irq_status_written;
  logic        [IRQ_CAUSES-1:0] irq_set;
  logic        [IRQ_CAUSES-1:0] irq_set_prev_q;
  logic                         irq_q;
  logic                         stream_error_prev_q;
  logic                         stream_flagged_prev_q;
  logic                         repair_done_prev_q;
  logic                         budget_pending_prev_q;

  logic        [          31:0] cycle_lo_q;
  logic        [          31:0] cycle_hi_q;
  logic        [          31:0] cycle_hi_prev_q;
  logic                         cycle_lo_full_q;
  logic        [          32:0] weight_lo_sum;
  logic        [          31:0] weight_lo_q;
  logic        [          31:0] weight_hi_q;
  logic        [          31:0] weight_hi_prev_q;
  logic        [          31:0] cycle_hi_shadow_q     [    REQUESTERS];
  logic        [          31:0] weight_hi_shadow_q    [    REQUESTERS];

  logic        [          31:0] error_count_q         [ERROR_COUNTERS];
  logic        [           1:0] error_step            [ERROR_COUNTERS];
  logic        [           1:0] error_step_prev_q     [ERROR_COUNTERS];
  logic        [           2:0] error_low             [ERROR_COUNTERS];
  logic                         error_high_full       [ERROR_COUNTERS];
  logic        [          29:0] error_high_flip       [ERROR_COUNTERS];
  logic        [          31:0] error_counted         [ERROR_COUNTERS];
  logic        [           2:0] error_restart         [ERROR_COUNTERS];

  logic        [          31:0] status_word;

  // Find the target of an address
  function automatic target_e decode_target(input logic [APB_ADDR_W-1:0] addr);
    if (addr[1:0] != 2'b00) begin
      return TARGET_NONE;
    end else if ((addr >= REG_REPAIR_WINDOW) && (addr < REG_TILE_WINDOW)) begin
      return TARGET_REPAIR;
    end else if ((addr >= REG_TILE_WINDOW) && (addr < (REG_TILE_WINDOW + TILE_WINDOW_BYTES))) begin
      return TARGET_TILE;
    end else if ((addr >= REG_STREAM_WINDOW) && (addr < (REG_STREAM_WINDOW + STREAM_WINDOW_BYTES))) begin
      return TARGET_STREAM;
    end else if (addr < REG_REPAIR_WINDOW) begin
      return TARGET_LOCAL;
    end
    return TARGET_NONE;
  endfunction

  // Select the local register of an address, none for an unmapped one
  function automatic logic [LOCAL_REGS-1:0] decode_local(input logic [APB_ADDR_W-1:0] addr);
    logic [LOCAL_REGS-1:0] select;
    select = '0;
    select[LOCAL_ID] = (addr == REG_ID);
    select[LOCAL_CONTROL] = (addr == REG_CONTROL);
    select[LOCAL_STATUS] = (addr == REG_STATUS);
    select[LOCAL_IRQ_STATUS] = (addr == REG_IRQ_STATUS);
    select[LOCAL_BUDGET] = (addr == REG_BUDGET);
    select[LOCAL_LIVE_BUDGET] = (addr == REG_LIVE_BUDGET);
    select[LOCAL_ADMITTED_WEIGHT] = (addr == REG_ADMITTED_WEIGHT);
    select[LOCAL_PAUSING_WEIGHT] = (addr == REG_PAUSING_WEIGHT);
    select[LOCAL_AGE_LIMIT] = (addr == REG_AGE_LIMIT);
    select[LOCAL_STREAM_TIMEOUT] = (addr == REG_STREAM_TIMEOUT);
    select[LOCAL_CYCLE_LO] = (addr == REG_CYCLE_LO);
    select[LOCAL_CYCLE_HI] = (addr == REG_CYCLE_HI);
    select[LOCAL_WEIGHT_ACC_LO] = (addr == REG_WEIGHT_ACC_LO);
    select[LOCAL_WEIGHT_ACC_HI] = (addr == REG_WEIGHT_ACC_HI);
    select[LOCAL_FUSE_READ_LATENCY] = (addr == REG_FUSE_READ_LATENCY);
    select[LOCAL_FUSE_PULSE_WIDTH] = (addr == REG_FUSE_PULSE_WIDTH);
    select[LOCAL_FUSE_RETRY_LIMIT] = (addr == REG_FUSE_RETRY_LIMIT);
    for (int i = 0; i < ERROR_COUNTERS; i++) begin
      select[LOCAL_ERROR_FIRST+i] = (addr == (REG_ERR_BAD_LENGTH + APB_ADDR_W'(4 * i)));
    end
    return select;
  endfunction

  // Decode both requests
  assign request_addr[REQUESTER_APB] = paddr;
  assign request_write[REQUESTER_APB] = pwrite;
  assign request_wdata[REQUESTER_APB] = pwdata;
  assign request_full_strobe[REQUESTER_APB] = (pstrb == 4'b1111);
  assign request_addr[REQUESTER_TAP] = tap_regs_req.addr;
  assign request_write[REQUESTER_TAP] = tap_regs_req.write;
  assign request_wdata[REQUESTER_TAP] = tap_regs_req.wdata;
  assign request_full_strobe[REQUESTER_TAP] = 1'b1;

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      request_target[r] = decode_target(request_addr[r]);
      request_select[r] = decode_local(request_addr[r]);
      request_local_error[r] = (request_select[r] == '0) ||
          (request_write[r] && (((request_select[r] & LOCAL_WRITABLE) == '0) ||
          !request_full_strobe[r]));
    end
  end

  // Serve APB ahead of the TAP
  assign apb_request = psel && !apb_served_q;
  assign tap_request = tap_regs_req.valid && !tap_served_q;
  assign serve = !window_busy_q && (apb_request || tap_request);
  assign serve_owner = apb_request ? 1'(REQUESTER_APB) : 1'(REQUESTER_TAP);

  assign serve_write = request_write[serve_owner];
  assign serve_wdata = request_wdata[serve_owner];
  assign serve_full_strobe = request_full_strobe[serve_owner];
  assign serve_target = request_target[serve_owner];
  assign serve_select = request_select[serve_owner];
  assign serve_local_error = request_local_error[serve_owner];

  // Status word
  always_comb begin
    status_word = '0;
    status_word[STATUS_REPAIR_DONE_BIT] = ctrl_regs_status.repair_done;
    status_word[STATUS_BUDGET_PENDING_BIT] = ctrl_regs_status.budget_pending;
    status_word[STATUS_ADMISSION_HELD_BIT] = ctrl_regs_status.admission_held;
    status_word[STATUS_STREAM_FLAGGED_BIT] = ctrl_regs_status.stream_flagged;
    status_word[STATUS_STREAM_ERROR_BIT] = ctrl_regs_status.stream_error;
    status_word[STATUS_BOOT_BAD_SESSION_BIT] = ctrl_regs_status.boot_bad_session;
    status_word[STATUS_BOOT_TRUNCATED_BIT] = ctrl_regs_status.boot_truncated;
    status_word[STATUS_MERGE_FLAGGED_BIT] = ctrl_regs_status.merge_flagged;
    status_word[STATUS_PROG_BUSY_BIT] = ctrl_regs_status.prog_busy;
  end

  // Interrupt status after a pending write, as the next cycle will hold it
  assign irq_status_written = (irq_status_q & ~write_data_q[IRQ_CAUSES-1:0]) | irq_set_prev_q;

  // Local register values. A write lands at the end of its access phase, when
  // the other requester may already read. Those reads take the written value,
  // so the order of service stays visible.
  always_comb begin
    for (int i = 0; i < LOCAL_REGS; i++) begin
      local_value[i] = '0;
    end
    local_value[LOCAL_ID] = ID_VALUE;
    local_value[LOCAL_CONTROL][CONTROL_IRQ_ENABLE_BIT] =
        write_select_q[LOCAL_CONTROL] ? write_data_q[CONTROL_IRQ_ENABLE_BIT] : irq_enable_q;
    local_value[LOCAL_STATUS] = status_word;
    local_value[LOCAL_IRQ_STATUS] =
        32'(write_select_q[LOCAL_IRQ_STATUS] ? irq_status_written : irq_status_q);
    local_value[LOCAL_BUDGET] =
        32'(write_select_q[LOCAL_BUDGET] ? write_data_q[BUDGET_W-1:0] : budget_q);
    local_value[LOCAL_LIVE_BUDGET] = 32'(ctrl_regs_status.live_budget);
    local_value[LOCAL_ADMITTED_WEIGHT] = 32'(ctrl_regs_status.admitted_weight);
    local_value[LOCAL_PAUSING_WEIGHT] = 32'(ctrl_regs_status.pausing_weight);
    local_value[LOCAL_AGE_LIMIT] =
        32'(write_select_q[LOCAL_AGE_LIMIT] ? write_data_q[7:0] : age_limit_q);
    local_value[LOCAL_STREAM_TIMEOUT] =
        write_select_q[LOCAL_STREAM_TIMEOUT] ? write_data_q : stream_timeout_q;
    local_value[LOCAL_CYCLE_LO] = cycle_lo_q;
    local_value[LOCAL_WEIGHT_ACC_LO] = weight_lo_q;
    local_value[LOCAL_FUSE_READ_LATENCY] =
        32'(write_select_q[LOCAL_FUSE_READ_LATENCY] ? write_data_q[3:0] : fuse_read_latency_q);
    local_value[LOCAL_FUSE_PULSE_WIDTH] =
        32'(write_select_q[LOCAL_FUSE_PULSE_WIDTH] ? write_data_q[15:0] : fuse_pulse_width_q);
    local_value[LOCAL_FUSE_RETRY_LIMIT] =
        32'(write_select_q[LOCAL_FUSE_RETRY_LIMIT] ? write_data_q[3:0] : fuse_retry_limit_q);
    for (int i = 0; i < ERROR_COUNTERS; i++) begin
      local_value[LOCAL_ERROR_FIRST+i] =
          write_select_q[LOCAL_ERROR_FIRST+i] ? 32'(error_step_prev_q[i]) : error_count_q[i];
    end
  end

  // Read for each requester, the high word latches being its own
  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      request_rdata[r] = '0;
      for (int i = 0; i < LOCAL_REGS; i++) begin
        if (request_select[r][i]) begin
          request_rdata[r] = request_rdata[r] | local_value[i];
        end
      end
      if (request_select[r][LOCAL_CYCLE_HI]) begin
        request_rdata[r] = request_rdata[r] | cycle_hi_shadow_q[r];
      end
      if (request_select[r][LOCAL_WEIGHT_ACC_HI]) begin
        request_rdata[r] = request_rdata[r] | weight_hi_shadow_q[r];
      end
    end
  end

  assign local_write = serve && (serve_target == TARGET_LOCAL) && serve_write && !serve_local_error;

  // A partial write cannot be forwarded, so it is refused before the window
  assign window_start = serve && (serve_target inside {TARGET_REPAIR, TARGET_TILE, TARGET_STREAM}) &&
                        !(serve_write && !serve_full_strobe);

  // Take the answer of the window in flight, one select flop per window
  always_comb begin
    window_rsp = '0;
    if (window_repair_q) begin
      window_rsp = window_rsp | repair_regs_rsp;
    end
    if (window_tile_q) begin
      window_rsp = window_rsp | gov_regs_rsp;
    end
    if (window_stream_q) begin
      window_rsp = window_rsp | stream_regs_rsp;
    end
  end

  assign window_done = window_busy_q && window_rsp.ready;

  // Track each requester and the window in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_served_q <= 1'b0;
      tap_served_q <= 1'b0;
      window_busy_q <= 1'b0;
      window_owner_q <= 1'b0;
      window_repair_q <= 1'b0;
      window_tile_q <= 1'b0;
      window_stream_q <= 1'b0;
      window_reader_q <= 1'b0;
      window_req_q <= '0;
    end else begin
      if (serve && (serve_owner == 1'(REQUESTER_APB))) begin
        apb_served_q <= 1'b1;
      end else if (apb_ready_q) begin
        apb_served_q <= 1'b0;
      end
      if (serve && (serve_owner == 1'(REQUESTER_TAP))) begin
        tap_served_q <= 1'b1;
      end else if (tap_rsp_q.ready) begin
        tap_served_q <= 1'b0;
      end

      if (window_start) begin
        window_busy_q <= 1'b1;
        window_owner_q <= serve_owner;
        window_repair_q <= (serve_target == TARGET_REPAIR);
        window_tile_q <= (serve_target == TARGET_TILE);
        window_stream_q <= (serve_target == TARGET_STREAM);
        window_reader_q <= (request_addr[serve_owner] >= REG_BOOT_STATUS);
        window_req_q.valid <= 1'b1;
        window_req_q.write <= serve_write;
        window_req_q.addr <= request_addr[serve_owner];
        window_req_q.wdata <= serve_wdata;
      end else if (window_done) begin
        window_busy_q <= 1'b0;
        window_req_q.valid <= 1'b0;
      end
    end
  end

  always_comb begin
    regs_repair_req = window_req_q;
    regs_gov_req = window_req_q;
    regs_stream_req = window_req_q;
    regs_repair_req.valid = window_req_q.valid && window_repair_q;
    regs_gov_req.valid = window_req_q.valid && window_tile_q;
    regs_stream_req.valid = window_req_q.valid && window_stream_q;
  end

  // Split the repair window here, where the address is still registered
  assign regs_repair_reader = window_reader_q;

  // Answer each requester one cycle after its access ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
      apb_error_q <= 1'b0;
      apb_rdata_q <= '0;
      tap_rsp_q   <= '0;
    end else begin
      apb_ready_q <= 1'b0;
      tap_rsp_q.ready <= 1'b0;

      if (serve && !window_start) begin
        if (serve_owner == 1'(REQUESTER_APB)) begin
          apb_ready_q <= 1'b1;
          apb_error_q <= request_local_error[REQUESTER_APB] ||
              (request_target[REQUESTER_APB] != TARGET_LOCAL);
          apb_rdata_q <= request_rdata[REQUESTER_APB];
        end else begin
          tap_rsp_q.ready <= 1'b1;
          tap_rsp_q.error <= request_local_error[REQUESTER_TAP] ||
              (request_target[REQUESTER_TAP] != TARGET_LOCAL);
          tap_rsp_q.rdata <= request_rdata[REQUESTER_TAP];
        end
      end

      if (window_done) begin
        if (window_owner_q == 1'(REQUESTER_APB)) begin
          apb_ready_q <= 1'b1;
          apb_error_q <= window_rsp.error;
          apb_rdata_q <= window_rsp.rdata;
        end else begin
          tap_rsp_q.ready <= 1'b1;
          tap_rsp_q.error <= window_rsp.error;
          tap_rsp_q.rdata <= window_rsp.rdata;
        end
      end
    end
  end

  assign prdata = apb_rdata_q;
  assign pready = apb_ready_q;
  assign pslverr = apb_ready_q && apb_error_q;
  assign regs_tap_rsp = tap_rsp_q;

  // Register the decoded write and the low word reads for the access phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_select_q <= '0;
      write_data_q   <= '0;
      cycle_latch_q  <= '0;
      weight_latch_q <= '0;
    end else begin
      write_select_q <= local_write ? (serve_select & LOCAL_WRITABLE) : '0;
      if (local_write) begin
        write_data_q <= serve_wdata;
      end
      for (int r = 0; r < REQUESTERS; r++) begin
        cycle_latch_q[r] <= serve && (serve_owner == 1'(r)) && !serve_write &&
            serve_select[LOCAL_CYCLE_LO];
        weight_latch_q[r] <= serve && (serve_owner == 1'(r)) && !serve_write &&
            serve_select[LOCAL_WEIGHT_ACC_LO];
      end
    end
  end

  // Configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= 1'b0;
      budget_q <= BUDGET_RESET;
      age_limit_q <= AGE_LIMIT_RESET;
      stream_timeout_q <= STREAM_TIMEOUT_RESET;
      fuse_read_latency_q <= FUSE_READ_LATENCY_RESET;
      fuse_pulse_width_q <= FUSE_PULSE_WIDTH_RESET;
      fuse_retry_limit_q <= FUSE_RETRY_LIMIT_RESET;
    end else begin
      if (write_select_q[LOCAL_CONTROL]) begin
        irq_enable_q <= write_data_q[CONTROL_IRQ_ENABLE_BIT];
      end
      if (write_select_q[LOCAL_BUDGET]) begin
        budget_q <= write_data_q[BUDGET_W-1:0];
      end
      if (write_select_q[LOCAL_AGE_LIMIT]) begin
        age_limit_q <= write_data_q[7:0];
      end
      if (write_select_q[LOCAL_STREAM_TIMEOUT]) begin
        stream_timeout_q <= write_data_q;
      end
      if (write_select_q[LOCAL_FUSE_READ_LATENCY]) begin
        fuse_read_latency_q <= write_data_q[3:0];
      end
      if (write_select_q[LOCAL_FUSE_PULSE_WIDTH]) begin
        fuse_pulse_width_q <= write_data_q[15:0];
      end
      if (write_select_q[LOCAL_FUSE_RETRY_LIMIT]) begin
        fuse_retry_limit_q <= write_data_q[3:0];
      end
    end
  end

  assign regs_ctrl_cfg.irq_enable = irq_enable_q;
  assign regs_ctrl_cfg.budget = budget_q;
  assign regs_ctrl_cfg.age_limit = age_limit_q;
  assign regs_ctrl_cfg.stream_timeout = stream_timeout_q;
  assign regs_ctrl_cfg.fuse_read_latency = fuse_read_latency_q;
  assign regs_ctrl_cfg.fuse_pulse_width = fuse_pulse_width_q;
  assign regs_ctrl_cfg.fuse_retry_limit = fuse_retry_limit_q;

  // Interrupt causes, set wins over a clear in the same cycle
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_STREAM_ERROR_BIT] = ctrl_regs_status.stream_error && !stream_error_prev_q;
    irq_set[IRQ_STREAM_FLAGGED_BIT] = ctrl_regs_status.stream_flagged && !stream_flagged_prev_q;
    irq_set[IRQ_INGRESS_ERROR_BIT] = (bridge_regs_errors != '0) || (stream_regs_errors != '0);
    irq_set[IRQ_EGRESS_DROP_BIT] = sink_regs_drop;
    irq_set[IRQ_REPAIR_DONE_BIT] = ctrl_regs_status.repair_done && !repair_done_prev_q;
    irq_set[IRQ_BUDGET_REACHED_BIT] = !ctrl_regs_status.budget_pending && budget_pending_prev_q;
  end

  // The clearing write acts a cycle after its setup phase. The causes of the
  // setup cycle are set again with it, as a clear in that cycle would keep them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_error_prev_q <= 1'b0;
      stream_flagged_prev_q <= 1'b0;
      repair_done_prev_q <= 1'b0;
      budget_pending_prev_q <= 1'b0;
      irq_set_prev_q <= '0;
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      stream_error_prev_q <= ctrl_regs_status.stream_error;
      stream_flagged_prev_q <= ctrl_regs_status.stream_flagged;
      repair_done_prev_q <= ctrl_regs_status.repair_done;
      budget_pending_prev_q <= ctrl_regs_status.budget_pending;
      irq_set_prev_q <= irq_set;
      if (write_select_q[LOCAL_IRQ_STATUS]) begin
        irq_status_q <= irq_status_written | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      irq_q <= irq_enable_q && (irq_status_q != '0);
    end
  end

  assign irq = irq_q;

  // Cycle counter, whose high word steps as the low word wraps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_lo_q <= '0;
      cycle_hi_q <= '0;
      cycle_lo_full_q <= 1'b0;
    end else begin
      cycle_lo_q <= cycle_lo_q + 1'b1;
      cycle_lo_full_q <= (cycle_lo_q == 32'hffff_fffe);
      if (cycle_lo_full_q) begin
        cycle_hi_q <= cycle_hi_q + 1'b1;
      end
    end
  end

  // Admitted weight accumulator
  assign weight_lo_sum = {1'b0, weight_lo_q} + 33'(ctrl_regs_status.admitted_weight);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_lo_q <= '0;
      weight_hi_q <= '0;
    end else begin
      weight_lo_q <= weight_lo_sum[31:0];
      if (weight_lo_sum[32]) begin
        weight_hi_q <= weight_hi_q + 1'b1;
      end
    end
  end

  // Latch the high words when the low word is read. The latch acts in the
  // access phase, so it takes the high word of the setup cycle, a cycle old.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_hi_prev_q  <= '0;
      weight_hi_prev_q <= '0;
      for (int i = 0; i < REQUESTERS; i++) begin
        cycle_hi_shadow_q[i]  <= '0;
        weight_hi_shadow_q[i] <= '0;
      end
    end else begin
      cycle_hi_prev_q  <= cycle_hi_q;
      weight_hi_prev_q <= weight_hi_q;
      for (int i = 0; i < REQUESTERS; i++) begin
        if (cycle_latch_q[i]) begin
          cycle_hi_shadow_q[i] <= cycle_hi_prev_q;
        end
        if (weight_latch_q[i]) begin
          weight_hi_shadow_q[i] <= weight_hi_prev_q;
        end
      end
    end
  end

  // Error counters add the events of both ingress sources, saturate, and a
  // write clears them
  always_comb begin
    error_step[0] = 2'(bridge_regs_errors.axi.bad_length) + 2'(bridge_regs_errors.tap.bad_length);
    error_step[1] = 2'(bridge_regs_errors.axi.bad_class) + 2'(bridge_regs_errors.tap.bad_class);
    error_step[2] = 2'(bridge_regs_errors.axi.bad_coord) + 2'(bridge_regs_errors.tap.bad_coord);
    error_step[3] = 2'(bridge_regs_errors.axi.bad_rect) + 2'(bridge_regs_errors.tap.bad_rect);
    error_step[4] = 2'(stream_regs_errors.bad_command);
    error_step[5] = 2'(stream_regs_errors.no_stream);
    error_step[6] = 2'(bridge_regs_errors.axi.bad_tag) + 2'(bridge_regs_errors.tap.bad_tag);
    error_step[7] = 2'(bridge_regs_errors.axi.tap_abandon) + 2'(bridge_regs_errors.tap.tap_abandon);
    error_step[8] = 2'(sink_regs_drop);
    error_step[9] = 2'(prog_regs_timeout);
  end

  // Count with saturation, and restart a cleared counter from the events of
  // the setup and access cycles of its clearing write. The events come late
  // from the other units, so they are added to the low two bits only. The
  // carry out of those then flips the high bits that the count alone marks:
  // every bit whose lower high bits are all ones, none at saturation.
  always_comb begin
    for (int i = 0; i < ERROR_COUNTERS; i++) begin
      error_low[i] = 3'(error_count_q[i][1:0]) + 3'(error_step[i]);
      error_high_full[i] = (error_count_q[i][31:2] == '1);
      for (int bit_index = 0; bit_index < 30; bit_index++) begin
        error_high_flip[i][bit_index] = !error_high_full[i] &&
            ((error_count_q[i][2+:30] | (30'h3fff_ffff << bit_index)) == '1);
      end
      error_counted[i][31:2] = error_count_q[i][31:2] ^ (error_low[i][2] ? error_high_flip[i] : '0);
      error_counted[i][1:0] = (error_low[i][2] && error_high_full[i]) ? 2'b11 : error_low[i][1:0];
      error_restart[i] = 3'(error_step_prev_q[i]) + 3'(error_step[i]);
    end
  end

  // Select the restart last, so that the registered clear stays off the adder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ERROR_COUNTERS; i++) begin
        error_step_prev_q[i] <= '0;
        error_count_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < ERROR_COUNTERS; i++) begin
        error_step_prev_q[i] <= error_step[i];
        error_count_q[i] <= write_select_q[LOCAL_ERROR_FIRST+i] ? 32'(error_restart[i]) :
            error_counted[i];
      end
    end
  end

endmodule
