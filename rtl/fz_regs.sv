// Controller register file

module fz_regs
  import fz_pkg::*;
(
    input logic clk,
    // The bound checker's disable iff samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 slave. A request is served from its setup phase, so penable is not
    // needed, and protection attributes are not checked.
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

    // Unit windows
    output fz_reg_req_t regs_gov_req,
    input  fz_reg_rsp_t gov_regs_rsp,
    output fz_reg_req_t regs_stream_req,
    input  fz_reg_rsp_t stream_regs_rsp,
    output fz_reg_req_t regs_repair_req,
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

  localparam int unsigned ERROR_COUNTERS = 9;
  localparam int unsigned ERROR_INDEX_W = $clog2(ERROR_COUNTERS);
  localparam int unsigned REQUESTERS = 2;
  localparam int unsigned REQUESTER_APB = 0;
  localparam int unsigned REQUESTER_TAP = 1;

  typedef enum logic [2:0] {
    TARGET_LOCAL  = 3'd0,
    TARGET_REPAIR = 3'd1,
    TARGET_TILE   = 3'd2,
    TARGET_STREAM = 3'd3,
    TARGET_NONE   = 3'd4
  } target_e;

  // Access engine
  logic                             apb_served_q;
  logic                             tap_served_q;
  logic                             window_busy_q;
  logic                             window_owner_q;
  target_e                          window_target_q;

  logic                             apb_request;
  logic                             tap_request;
  logic                             serve;
  logic                             serve_owner;
  logic                             serve_write;
  logic        [    APB_ADDR_W-1:0] serve_addr;
  logic        [              31:0] serve_wdata;
  logic                             serve_full_strobe;
  target_e                          serve_target;
  logic                             local_known;
  logic                             local_writable;
  logic        [              31:0] local_rdata;
  logic                             local_error;
  logic                             local_write;
  logic                             window_start;
  fz_reg_rsp_t                      window_rsp;
  logic                             window_done;

  logic                             apb_ready_q;
  logic        [              31:0] apb_rdata_q;
  logic                             apb_error_q;
  fz_reg_rsp_t                      tap_rsp_q;
  fz_reg_req_t                      window_req_q;

  // Registers
  logic                             irq_enable_q;
  logic        [      BUDGET_W-1:0] budget_q;
  logic        [               7:0] age_limit_q;
  logic        [              31:0] stream_timeout_q;
  logic        [               3:0] fuse_read_latency_q;
  logic        [              15:0] fuse_pulse_width_q;
  logic        [               3:0] fuse_retry_limit_q;
  logic        [    IRQ_CAUSES-1:0] irq_status_q;
  logic        [    IRQ_CAUSES-1:0] irq_set;
  logic                             irq_q;
  logic                             stream_error_prev_q;
  logic                             stream_flagged_prev_q;
  logic                             repair_done_prev_q;
  logic                             budget_pending_prev_q;

  logic        [              31:0] cycle_lo_q;
  logic        [              31:0] cycle_hi_q;
  logic                             cycle_lo_full_q;
  logic        [              32:0] weight_lo_sum;
  logic        [              31:0] weight_lo_q;
  logic        [              31:0] weight_hi_q;
  logic        [              31:0] cycle_hi_shadow_q     [    REQUESTERS];
  logic        [              31:0] weight_hi_shadow_q    [    REQUESTERS];

  logic        [              31:0] error_count_q         [ERROR_COUNTERS];
  logic        [               1:0] error_step            [ERROR_COUNTERS];
  logic        [ERROR_COUNTERS-1:0] error_clear;

  logic        [              31:0] status_word;
  logic        [              31:0] irq_status_word;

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

  function automatic logic [ERROR_INDEX_W-1:0] error_index(input logic [APB_ADDR_W-1:0] addr);
    return ERROR_INDEX_W'((addr - REG_ERR_BAD_LENGTH) >> 2);
  endfunction

  // Serve APB ahead of the TAP
  assign apb_request = psel && !apb_served_q;
  assign tap_request = tap_regs_req.valid && !tap_served_q;
  assign serve = !window_busy_q && (apb_request || tap_request);
  assign serve_owner = apb_request ? 1'(REQUESTER_APB) : 1'(REQUESTER_TAP);

  always_comb begin
    if (apb_request) begin
      serve_write = pwrite;
      serve_addr = paddr;
      serve_wdata = pwdata;
      serve_full_strobe = (pstrb == 4'b1111);
    end else begin
      serve_write = tap_regs_req.write;
      serve_addr = tap_regs_req.addr;
      serve_wdata = tap_regs_req.wdata;
      serve_full_strobe = 1'b1;
    end
  end

  assign serve_target = decode_target(serve_addr);

  // Status and interrupt words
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
    irq_status_word = 32'(irq_status_q);
  end

  // Read and check a local register
  always_comb begin
    local_known = 1'b1;
    local_writable = 1'b0;
    local_rdata = '0;

    if ((serve_addr >= REG_ERR_BAD_LENGTH) && (serve_addr <= REG_ERR_EGRESS_DROP)) begin
      local_writable = 1'b1;
      for (int i = 0; i < ERROR_COUNTERS; i++) begin
        if (error_index(serve_addr) == ERROR_INDEX_W'(i)) begin
          local_rdata = error_count_q[i];
        end
      end
    end else begin
      case (serve_addr)
        REG_ID: local_rdata = ID_VALUE;
        REG_CONTROL: begin
          local_writable = 1'b1;
          local_rdata[CONTROL_IRQ_ENABLE_BIT] = irq_enable_q;
        end
        REG_STATUS: local_rdata = status_word;
        REG_IRQ_STATUS: begin
          local_writable = 1'b1;
          local_rdata = irq_status_word;
        end
        REG_BUDGET: begin
          local_writable = 1'b1;
          local_rdata = 32'(budget_q);
        end
        REG_LIVE_BUDGET: local_rdata = 32'(ctrl_regs_status.live_budget);
        REG_ADMITTED_WEIGHT: local_rdata = 32'(ctrl_regs_status.admitted_weight);
        REG_PAUSING_WEIGHT: local_rdata = 32'(ctrl_regs_status.pausing_weight);
        REG_AGE_LIMIT: begin
          local_writable = 1'b1;
          local_rdata = 32'(age_limit_q);
        end
        REG_STREAM_TIMEOUT: begin
          local_writable = 1'b1;
          local_rdata = stream_timeout_q;
        end
        REG_CYCLE_LO: local_rdata = cycle_lo_q;
        REG_CYCLE_HI: local_rdata = cycle_hi_shadow_q[serve_owner];
        REG_WEIGHT_ACC_LO: local_rdata = weight_lo_q;
        REG_WEIGHT_ACC_HI: local_rdata = weight_hi_shadow_q[serve_owner];
        REG_FUSE_READ_LATENCY: begin
          local_writable = 1'b1;
          local_rdata = 32'(fuse_read_latency_q);
        end
        REG_FUSE_PULSE_WIDTH: begin
          local_writable = 1'b1;
          local_rdata = 32'(fuse_pulse_width_q);
        end
        REG_FUSE_RETRY_LIMIT: begin
          local_writable = 1'b1;
          local_rdata = 32'(fuse_retry_limit_q);
        end
        default: local_known = 1'b0;
      endcase
    end
  end

  assign local_error = !local_known || (serve_write && (!local_writable || !serve_full_strobe));
  assign local_write = serve && (serve_target == TARGET_LOCAL) && serve_write && !local_error;

  // A partial write cannot be forwarded, so it is refused before the window
  assign window_start = serve && (serve_target inside {TARGET_REPAIR, TARGET_TILE, TARGET_STREAM}) &&
                        !(serve_write && !serve_full_strobe);

  always_comb begin
    case (window_target_q)
      TARGET_REPAIR: window_rsp = repair_regs_rsp;
      TARGET_TILE: window_rsp = gov_regs_rsp;
      default: window_rsp = stream_regs_rsp;
    endcase
  end

  assign window_done = window_busy_q && window_rsp.ready;

  // Track each requester and the window in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_served_q <= 1'b0;
      tap_served_q <= 1'b0;
      window_busy_q <= 1'b0;
      window_owner_q <= 1'b0;
      window_target_q <= TARGET_NONE;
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
        window_target_q <= serve_target;
        window_req_q.valid <= 1'b1;
        window_req_q.write <= serve_write;
        window_req_q.addr <= serve_addr;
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
    regs_repair_req.valid = window_req_q.valid && (window_target_q == TARGET_REPAIR);
    regs_gov_req.valid = window_req_q.valid && (window_target_q == TARGET_TILE);
    regs_stream_req.valid = window_req_q.valid && (window_target_q == TARGET_STREAM);
  end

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
          apb_error_q <= local_error || (serve_target != TARGET_LOCAL);
          apb_rdata_q <= local_rdata;
        end else begin
          tap_rsp_q.ready <= 1'b1;
          tap_rsp_q.error <= local_error || (serve_target != TARGET_LOCAL);
          tap_rsp_q.rdata <= local_rdata;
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
    end else if (local_write) begin
      case (serve_addr)
        REG_CONTROL: irq_enable_q <= serve_wdata[CONTROL_IRQ_ENABLE_BIT];
        REG_BUDGET: budget_q <= serve_wdata[BUDGET_W-1:0];
        REG_AGE_LIMIT: age_limit_q <= serve_wdata[7:0];
        REG_STREAM_TIMEOUT: stream_timeout_q <= serve_wdata;
        REG_FUSE_READ_LATENCY: fuse_read_latency_q <= serve_wdata[3:0];
        REG_FUSE_PULSE_WIDTH: fuse_pulse_width_q <= serve_wdata[15:0];
        REG_FUSE_RETRY_LIMIT: fuse_retry_limit_q <= serve_wdata[3:0];
        default: ;
      endcase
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_error_prev_q <= 1'b0;
      stream_flagged_prev_q <= 1'b0;
      repair_done_prev_q <= 1'b0;
      budget_pending_prev_q <= 1'b0;
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      stream_error_prev_q <= ctrl_regs_status.stream_error;
      stream_flagged_prev_q <= ctrl_regs_status.stream_flagged;
      repair_done_prev_q <= ctrl_regs_status.repair_done;
      budget_pending_prev_q <= ctrl_regs_status.budget_pending;
      if (local_write && (serve_addr == REG_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~serve_wdata[IRQ_CAUSES-1:0]) | irq_set;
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

  // Latch the high words when the low word is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < REQUESTERS; i++) begin
        cycle_hi_shadow_q[i]  <= '0;
        weight_hi_shadow_q[i] <= '0;
      end
    end else if (serve && !serve_write) begin
      if (serve_addr == REG_CYCLE_LO) begin
        cycle_hi_shadow_q[serve_owner] <= cycle_hi_q;
      end
      if (serve_addr == REG_WEIGHT_ACC_LO) begin
        weight_hi_shadow_q[serve_owner] <= weight_hi_q;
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
  end

  always_comb begin
    error_clear = '0;
    if (local_write && (serve_addr >= REG_ERR_BAD_LENGTH) && (serve_addr <= REG_ERR_EGRESS_DROP)) begin
      error_clear[error_index(serve_addr)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ERROR_COUNTERS; i++) begin
        error_count_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < ERROR_COUNTERS; i++) begin
        if (error_clear[i]) begin
          error_count_q[i] <= 32'(error_step[i]);
        end else if (error_count_q[i] > (32'hffff_ffff - 32'(error_step[i]))) begin
          error_count_q[i] <= 32'hffff_ffff;
        end else begin
          error_count_q[i] <= error_count_q[i] + 32'(error_step[i]);
        end
      end
    end
  end

endmodule
