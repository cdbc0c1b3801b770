// Register file unit testbench

`timescale 1ns / 1ps

module tb_regs;
  import fz_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
`ifdef FZ_SMALL
  localparam logic [31:0] ID_EXPECTED = 32'h465a_0101;
`else
  localparam logic [31:0] ID_EXPECTED = 32'h465a_0100;
`endif

  // Register map as the register table gives it
  typedef struct {
    logic [15:0] addr;
    string       name;
    bit          writable;
    logic [31:0] mask;
    logic [31:0] reset_value;
  } reg_entry_t;

  localparam int unsigned WINDOWS = 3;
  localparam int unsigned WINDOW_REPAIR = 0;
  localparam int unsigned WINDOW_TILE = 1;
  localparam int unsigned WINDOW_STREAM = 2;
  localparam int unsigned ERRORS = 10;

  logic                                clk;
  logic                                rst_n;

  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic               [APB_ADDR_W-1:0] paddr;
  logic               [          31:0] pwdata;
  logic               [           3:0] pstrb;
  logic               [           2:0] pprot;
  logic               [          31:0] prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;
  fz_reg_req_t                         tap_regs_req;
  fz_reg_rsp_t                         regs_tap_rsp;
  fz_ctrl_cfg_t                        regs_ctrl_cfg;
  fz_ctrl_status_t                     ctrl_regs_status;
  fz_bridge_errors_t                   bridge_regs_errors;
  fz_stream_errors_t                   stream_regs_errors;
  logic                                sink_regs_drop;
  logic                                prog_regs_timeout;
  fz_reg_req_t                         regs_gov_req;
  fz_reg_rsp_t                         gov_regs_rsp;
  fz_reg_req_t                         regs_stream_req;
  fz_reg_rsp_t                         stream_regs_rsp;
  fz_reg_req_t                         regs_repair_req;
  logic                                regs_repair_reader;
  fz_reg_rsp_t                         repair_regs_rsp;

  fz_regs u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .sink_regs_drop    (sink_regs_drop),
      .prog_regs_timeout (prog_regs_timeout),
      .regs_gov_req      (regs_gov_req),
      .gov_regs_rsp      (gov_regs_rsp),
      .regs_stream_req   (regs_stream_req),
      .stream_regs_rsp   (stream_regs_rsp),
      .regs_repair_req   (regs_repair_req),
      .regs_repair_reader(regs_repair_reader),
      .repair_regs_rsp   (repair_regs_rsp)
  );

  int unsigned               checks;
  int unsigned               failures;
  int unsigned               cycle;

  // Reference state kept by the testbench
  reg_entry_t                reg_table            [      $];
  logic               [31:0] shadow               [logic     [15:0]];
  longint unsigned           cycles_since_reset;
  longint unsigned           cycle_base;
  longint unsigned           weight_sum;
  int unsigned               error_expected       [ERRORS];
  logic               [31:0] window_mem           [WINDOWS]          [logic [15:0]];
  int unsigned               window_delay_max;
  int unsigned               window_delay_min;
  fz_reg_req_t               window_log           [WINDOWS]          [$];
  int unsigned               window_served        [WINDOWS];
  int unsigned               error_pulse_pct;
  int unsigned               weight_mode;
  fz_bridge_errors_t         manual_bridge_errors;
  logic                      manual_drop;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL (watchdog after %0d cycles, %0d checks)", cycle, checks);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // The fuse reader's part of the repair window starts at the boot status register
  always @(posedge clk) begin
    if (rst_n && regs_repair_req.valid) begin
      check(regs_repair_reader == (regs_repair_req.addr >= 16'h0500), $sformatf(
            "repair window request to %04h marked for the reader as %0b", regs_repair_req.addr,
            regs_repair_reader));
    end
  end

  // Count cycles and admitted weight the way the counters should
  always @(posedge clk) begin
    if (rst_n) begin
      cycles_since_reset <= cycles_since_reset + 1;
      weight_sum <= weight_sum + 64'(ctrl_regs_status.admitted_weight);
    end
  end

  // Admitted weight and error event sources
  always @(negedge clk) begin
    if (weight_mode == 1) begin
      ctrl_regs_status.admitted_weight = 16'($urandom());
    end else if (weight_mode == 2) begin
      ctrl_regs_status.admitted_weight = 16'hffff;
    end else begin
      ctrl_regs_status.admitted_weight = '0;
    end
    bridge_regs_errors = manual_bridge_errors;
    stream_regs_errors = '0;
    sink_regs_drop = manual_drop;
    prog_regs_timeout = 1'b0;
    if (rst_n && ($urandom_range(99) < error_pulse_pct)) begin
      bridge_regs_errors = fz_bridge_errors_t'($urandom());
      stream_regs_errors = fz_stream_errors_t'($urandom());
      sink_regs_drop = 1'($urandom_range(1));
      prog_regs_timeout = 1'($urandom_range(1));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      error_expected[0] += 32'(bridge_regs_errors.axi.bad_length) +
          32'(bridge_regs_errors.tap.bad_length);
      error_expected[1] += 32'(bridge_regs_errors.axi.bad_class) +
          32'(bridge_regs_errors.tap.bad_class);
      error_expected[2] += 32'(bridge_regs_errors.axi.bad_coord) +
          32'(bridge_regs_errors.tap.bad_coord);
      error_expected[3] += 32'(bridge_regs_errors.axi.bad_rect) +
          32'(bridge_regs_errors.tap.bad_rect);
      error_expected[4] += 32'(stream_regs_errors.bad_command);
      error_expected[5] += 32'(stream_regs_errors.no_stream);
      error_expected[6] += 32'(bridge_regs_errors.axi.bad_tag) +
          32'(bridge_regs_errors.tap.bad_tag);
      error_expected[7] += 32'(bridge_regs_errors.axi.tap_abandon) +
          32'(bridge_regs_errors.tap.tap_abandon);
      error_expected[8] += 32'(sink_regs_drop);
      error_expected[9] += 32'(prog_regs_timeout);
    end
  end

  // Window models: a word memory that answers after a random delay. Words whose
  // address bits 7:2 are all ones answer with an error.
  function automatic logic [31:0] window_default(input int unsigned window,
                                                 input logic [15:0] addr);
    return {8'(window) ^ 8'h5a, 8'hc3, addr};
  endfunction

  function automatic bit window_error(input logic [15:0] addr);
    return (addr[7:2] == 6'h3f);
  endfunction

  function automatic logic [31:0] window_read(input int unsigned window, input logic [15:0] addr);
    if (window_mem[window].exists(addr)) begin
      return window_mem[window][addr];
    end
    return window_default(window, addr);
  endfunction

  int unsigned window_wait[WINDOWS];
  logic        window_seen[WINDOWS];

  task automatic serve_window(input int unsigned window, input fz_reg_req_t request,
                              output fz_reg_rsp_t response);
    response = '0;
    if (!rst_n || !request.valid) begin
      window_seen[window] = 1'b0;
      return;
    end
    if (!window_seen[window]) begin
      window_seen[window] = 1'b1;
      window_wait[window] = $urandom_range(window_delay_max, window_delay_min);
      window_log[window].push_back(request);
    end
    if (window_wait[window] == 0) begin
      response.ready = 1'b1;
      response.error = window_error(request.addr);
      response.rdata = request.write ? 32'($urandom()) : window_read(window, request.addr);
      if (request.write && !response.error) begin
        window_mem[window][request.addr] = request.wdata;
      end
      window_served[window]++;
      window_seen[window] = 1'b0;
    end else begin
      window_wait[window]--;
    end
  endtask

  always @(negedge clk) begin
    fz_reg_rsp_t response;
    serve_window(WINDOW_REPAIR, regs_repair_req, response);
    repair_regs_rsp = response;
    serve_window(WINDOW_TILE, regs_gov_req, response);
    gov_regs_rsp = response;
    serve_window(WINDOW_STREAM, regs_stream_req, response);
    stream_regs_rsp = response;
  end

  // APB4 requester
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata, output bit error,
                            output int unsigned waits, output longint unsigned setup_cycle);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'b0000;
    pprot = 3'($urandom());
    setup_cycle = cycles_since_reset;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata, output bit error);
    int unsigned waits;
    longint unsigned setup_cycle;
    apb_access(1'b0, addr, '0, 4'b0000, rdata, error, waits, setup_cycle);
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe, output bit error);
    logic [31:0] rdata;
    int unsigned waits;
    longint unsigned setup_cycle;
    apb_access(1'b1, addr, data, strobe, rdata, error, waits, setup_cycle);
  endtask

  // TAP register access requester
  task automatic tap_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output bit error,
                            output longint unsigned start_cycle);
    @(negedge clk);
    tap_regs_req.valid = 1'b1;
    tap_regs_req.write = write;
    tap_regs_req.addr = addr;
    tap_regs_req.wdata = data;
    start_cycle = cycles_since_reset;
    forever begin
      @(posedge clk);
      if (regs_tap_rsp.ready) break;
    end
    rdata = regs_tap_rsp.rdata;
    error = regs_tap_rsp.error;
    @(negedge clk);
    tap_regs_req.valid = 1'b0;
  endtask

  // Build the expected register table
  function automatic void add_reg(input logic [15:0] addr, input string name, input bit writable,
                                  input logic [31:0] mask, input logic [31:0] reset_value);
    reg_entry_t entry;
    entry.addr = addr;
    entry.name = name;
    entry.writable = writable;
    entry.mask = mask;
    entry.reset_value = reset_value;
    reg_table.push_back(entry);
  endfunction

  function automatic void build_table();
    reg_table = {};
    add_reg(16'h0000, "ID", 0, 32'h0, ID_EXPECTED);
    add_reg(16'h0004, "CONTROL", 1, 32'h1, 32'h0);
    add_reg(16'h0010, "BUDGET", 1, 32'hffff, 32'hffff);
    add_reg(16'h0020, "AGE_LIMIT", 1, 32'hff, 32'd16);
    add_reg(16'h0024, "STREAM_TIMEOUT", 1, 32'hffff_ffff, 32'h0010_0000);
    add_reg(16'h0040, "FUSE_READ_LATENCY", 1, 32'hf, 32'd2);
    add_reg(16'h0044, "FUSE_PULSE_WIDTH", 1, 32'hffff, 32'd1066);
    add_reg(16'h0048, "FUSE_RETRY_LIMIT", 1, 32'hf, 32'd3);
  endfunction

  function automatic bit is_mapped(input logic [15:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if ((addr >= 16'h0400) && (addr < 16'h0c00)) return 1'b1;
    if ((addr >= 16'h1000) && (addr < 16'h2000)) return 1'b1;
    if (addr <= 16'h0034) return 1'b1;
    if ((addr >= 16'h0040) && (addr <= 16'h0048)) return 1'b1;
    if ((addr >= 16'h0080) && (addr <= 16'h00a4)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic reset_model();
    cycles_since_reset = 0;
    cycle_base = 0;
    weight_sum = 0;
    for (int i = 0; i < ERRORS; i++) error_expected[i] = 0;
    shadow.delete();
    foreach (reg_table[i]) begin
      shadow[reg_table[i].addr] = reg_table[i].reset_value;
    end
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      check(!pready && !regs_tap_rsp.ready, "no response in reset");
      check(!regs_gov_req.valid && !regs_stream_req.valid && !regs_repair_req.valid,
            "no window request in reset");
    end
    @(negedge clk);
    reset_model();
    rst_n = 1'b1;
  endtask

  // Phases
  task automatic phase_reset_values();
    logic [31:0] rdata;
    bit error;
    $display("[%0d] reset values and access types", cycle);
    foreach (reg_table[i]) begin
      apb_read(reg_table[i].addr, rdata, error);
      check(!error && (rdata == reg_table[i].reset_value), $sformatf(
            "%s reset value %08h, expected %08h", reg_table[i].name, rdata, reg_table[i].reset_value
            ));
    end
    check(regs_ctrl_cfg.budget == 16'hffff, "budget output at reset");
    check(regs_ctrl_cfg.age_limit == 8'd16, "age limit output at reset");
    check(regs_ctrl_cfg.stream_timeout == 32'h0010_0000, "timeout output at reset");
    check(!regs_ctrl_cfg.irq_enable, "irq enable output at reset");
    check(regs_ctrl_cfg.fuse_read_latency == 4'd2, "fuse latency output at reset");
    check(regs_ctrl_cfg.fuse_pulse_width == 16'd1066, "fuse pulse output at reset");
    check(regs_ctrl_cfg.fuse_retry_limit == 4'd3, "fuse retry output at reset");
    for (logic [15:0] addr = 16'h0080; addr <= 16'h00a4; addr += 4) begin
      apb_read(addr, rdata, error);
      check(!error && (rdata == 0), $sformatf("error counter %04h at reset", addr));
    end
    apb_read(16'h000c, rdata, error);
    check(!error && (rdata == 0), "IRQ_STATUS at reset");
    check(!irq, "irq low at reset");
  endtask

  task automatic phase_read_write();
    logic [31:0] rdata;
    logic [31:0] value;
    bit error;
    $display("[%0d] read and write of every configuration register", cycle);
    repeat (4) begin
      foreach (reg_table[i]) begin
        value = $urandom();
        apb_write(reg_table[i].addr, value, 4'b1111, error);
        check(error == !reg_table[i].writable, $sformatf(
              "%s write error %0d", reg_table[i].name, error));
        if (reg_table[i].writable) begin
          shadow[reg_table[i].addr] = value & reg_table[i].mask;
        end
        apb_read(reg_table[i].addr, rdata, error);
        check(!error && (rdata == shadow[reg_table[i].addr]), $sformatf(
              "%s read %08h, expected %08h", reg_table[i].name, rdata, shadow[reg_table[i].addr]));
      end
    end
    check(regs_ctrl_cfg.budget == shadow[16'h0010][15:0], "budget output follows the register");
    check(regs_ctrl_cfg.stream_timeout == shadow[16'h0024], "timeout output follows the register");
    check(regs_ctrl_cfg.fuse_pulse_width == shadow[16'h0044][15:0],
          "fuse pulse output follows the register");

  endtask

  task automatic phase_read_only();
    logic [15:0] read_only[$];
    logic [31:0] rdata;
    bit error;
    $display("[%0d] read-only registers", cycle);
    read_only = {
      16'h0000, 16'h0008, 16'h0014, 16'h0018, 16'h001c, 16'h0028, 16'h002c, 16'h0030, 16'h0034
    };
    ctrl_regs_status.live_budget = 16'h1234;
    ctrl_regs_status.pausing_weight = 16'h0042;
    ctrl_regs_status.admission_held = 1'b1;
    ctrl_regs_status.budget_pending = 1'b0;
    ctrl_regs_status.stream_flagged = 1'b0;
    ctrl_regs_status.stream_error = 1'b0;
    foreach (read_only[i]) begin
      apb_write(read_only[i], 32'hffff_ffff, 4'b1111, error);
      check(error, $sformatf("write to read-only %04h answers an error", read_only[i]));
    end
    apb_read(16'h0000, rdata, error);
    check(!error && (rdata == ID_EXPECTED), "ID unchanged");
    apb_read(16'h0014, rdata, error);
    check(!error && (rdata == 32'h1234), "LIVE_BUDGET from status");
    apb_read(16'h001c, rdata, error);
    check(!error && (rdata == 32'h0042), "PAUSING_WEIGHT from status");
    apb_read(16'h0008, rdata, error);
    check(!error && (rdata == (32'h1 << 2) + ctrl_regs_status.repair_done), $sformatf(
          "STATUS %08h", rdata));
  endtask

  task automatic phase_errors();
    logic [15:0] unmapped[$];
    logic [31:0] rdata;
    bit error;
    $display("[%0d] error responses", cycle);
    unmapped = {
      16'h0001,
      16'h0006,
      16'h0038,
      16'h003c,
      16'h004c,
      16'h007c,
      16'h00a8,
      16'h00fc,
      16'h03fc,
      16'h0c00,
      16'h0ffc,
      16'h2000,
      16'h8000,
      16'hfffc,
      16'h0402,
      16'h1003
    };
    foreach (unmapped[i]) begin
      check(!is_mapped(unmapped[i]), "test address is unmapped");
      apb_read(unmapped[i], rdata, error);
      check(error, $sformatf("read of unmapped %04h answers an error", unmapped[i]));
      apb_write(unmapped[i], $urandom(), 4'b1111, error);
      check(error, $sformatf("write to unmapped %04h answers an error", unmapped[i]));
    end

    // Partial strobes on every writable register and on the windows
    foreach (reg_table[i]) begin
      if (reg_table[i].writable) begin
        apb_write(reg_table[i].addr, ~shadow[reg_table[i].addr], 4'($urandom_range(14)), error);
        check(error, $sformatf("partial write to %s answers an error", reg_table[i].name));
        apb_read(reg_table[i].addr, rdata, error);
        check(!error && (rdata == shadow[reg_table[i].addr]), $sformatf(
              "partial write left %s unchanged", reg_table[i].name));
      end
    end
    for (int i = 0; i < 3; i++) begin
      int unsigned served_before;
      served_before = window_served[WINDOW_TILE];
      apb_write(16'h0800 + 16'(4 * i), $urandom(), 4'b0011, error);
      check(error, "partial write to a window answers an error");
      check(window_served[WINDOW_TILE] == served_before, "partial write is not forwarded");
    end
    for (int i = 0; i < ERRORS; i++) begin
      apb_write(16'h0080 + 16'(4 * i), 0, 4'b0001, error);
      check(error, "partial write to an error counter answers an error");
    end
  endtask

  task automatic phase_windows();
    logic [15:0] addr;
    logic [31:0] value;
    logic [31:0] rdata;
    bit error;
    int unsigned waits;
    int unsigned window;
    longint unsigned setup_cycle;
    fz_reg_req_t logged;
    $display("[%0d] window forwarding with stretched ready", cycle);
    for (int i = 0; i < 120; i++) begin
      window_delay_max = (i < 40) ? 0 : 12;
      window = $urandom_range(2);
      case (window)
        WINDOW_REPAIR: addr = 16'h0400 + 16'($urandom_range(255) * 4);
        WINDOW_TILE: addr = 16'h0800 + 16'($urandom_range(255) * 4);
        default: addr = 16'h1000 + 16'($urandom_range(1023) * 4);
      endcase
      value = $urandom();
      if ($urandom_range(1) == 0) begin
        apb_access(1'b1, addr, value, 4'b1111, rdata, error, waits, setup_cycle);
        check(error == window_error(addr), $sformatf("window write %04h error %0d", addr, error));
      end else begin
        apb_access(1'b0, addr, 0, 4'b0000, rdata, error, waits, setup_cycle);
        check(error == window_error(addr), $sformatf("window read %04h error %0d", addr, error));
        if (!error) begin
          check(rdata == window_read(window, addr), $sformatf(
                "window read %04h gave %08h, expected %08h", addr, rdata, window_read(window, addr)
                ));
        end
      end
      check(window_log[window].size() > 0, "window saw the request");
      if (window_log[window].size() > 0) begin
        logged = window_log[window].pop_back();
        check(
            (logged.addr == addr) && (logged.write == pwrite) &&
              (!logged.write || (logged.wdata == value)),
            $sformatf("window request %04h forwarded as %04h", addr, logged.addr));
      end
      check(waits >= 1, "a window access takes a wait state");
    end
    window_delay_max = 4;
  endtask

  task automatic phase_same_cycle();
    logic [31:0] apb_data;
    logic [31:0] tap_data;
    bit apb_error;
    bit tap_error;
    int unsigned waits;
    longint unsigned apb_cycle;
    longint unsigned tap_cycle;
    $display("[%0d] APB and TAP in the same cycle", cycle);
    for (int i = 0; i < 20; i++) begin
      // Both read the cycle counter; the TAP read is served one cycle later
      fork
        apb_access(1'b0, 16'h0028, 0, 4'b0000, apb_data, apb_error, waits, apb_cycle);
        tap_access(1'b0, 16'h0028, 0, tap_data, tap_error, tap_cycle);
      join
      check(!apb_error && !tap_error, "counter reads answer without error");
      check(apb_cycle == tap_cycle, "requests start in the same cycle");
      check(waits == 0, "APB served without wait states");
      check(tap_data == apb_data + 1, $sformatf(
            "TAP read %0d, APB read %0d: TAP must follow APB by one cycle", tap_data, apb_data));
      check(apb_data == 32'(apb_cycle + cycle_base), "APB counter value at its setup cycle");

      // Both write the budget; the TAP value lands last
      fork
        apb_access(1'b1, 16'h0010, 32'h1111 * (i + 1), 4'b1111, apb_data, apb_error, waits,
                   apb_cycle);
        tap_access(1'b1, 16'h0010, 32'h0f0f + i, tap_data, tap_error, tap_cycle);
      join
      shadow[16'h0010] = 32'h0f0f + i;
      apb_access(1'b0, 16'h0010, 0, 4'b0000, apb_data, apb_error, waits, apb_cycle);
      check(apb_data == shadow[16'h0010], "TAP write lands after the APB write");
    end
  endtask

  // A write lands a cycle after it is served, while the other requester may already read
  task automatic phase_write_then_read();
    logic [31:0] apb_data;
    logic [31:0] tap_data;
    logic [31:0] expected;
    bit apb_error;
    bit tap_error;
    int unsigned waits;
    longint unsigned apb_cycle;
    longint unsigned tap_cycle;
    $display("[%0d] a read in the cycle after a write by the other requester", cycle);

    // APB writes while the TAP reads the same register a cycle later
    foreach (reg_table[i]) begin
      if (reg_table[i].writable) begin
        expected = $urandom();
        fork
          apb_access(1'b1, reg_table[i].addr, expected, 4'b1111, apb_data, apb_error, waits,
                     apb_cycle);
          tap_access(1'b0, reg_table[i].addr, 0, tap_data, tap_error, tap_cycle);
        join
        shadow[reg_table[i].addr] = expected & reg_table[i].mask;
        check(!apb_error && !tap_error, $sformatf("%s write and read answer", reg_table[i].name));
        check(tap_data == shadow[reg_table[i].addr], $sformatf(
              "TAP read of %s after the APB write gave %08h, expected %08h", reg_table[i].name,
              tap_data, shadow[reg_table[i].addr]));
      end
    end

    // The TAP writes and APB reads in the cycle after
    foreach (reg_table[i]) begin
      if (reg_table[i].writable) begin
        expected = $urandom();
        fork
          tap_access(1'b1, reg_table[i].addr, expected, tap_data, tap_error, tap_cycle);
          begin
            @(negedge clk);
            apb_access(1'b0, reg_table[i].addr, 0, 4'b0000, apb_data, apb_error, waits,
                       apb_cycle);
          end
        join
        shadow[reg_table[i].addr] = expected & reg_table[i].mask;
        check(apb_cycle == tap_cycle + 1, "APB setup one cycle after the TAP request");
        check(!apb_error && !tap_error, $sformatf("%s write and read answer", reg_table[i].name));
        check(apb_data == shadow[reg_table[i].addr], $sformatf(
              "APB read of %s after the TAP write gave %08h, expected %08h", reg_table[i].name,
              apb_data, shadow[reg_table[i].addr]));
      end
    end

    // Clear a counter of three with two events in the setup cycle, and read it over the TAP
    apb_write(16'h0088, 0, 4'b1111, apb_error);
    @(negedge clk);
    manual_bridge_errors.axi.bad_coord = 1'b1;
    repeat (3) @(negedge clk);
    manual_bridge_errors.axi.bad_coord = 1'b0;
    apb_read(16'h0088, apb_data, apb_error);
    check(!apb_error && (apb_data == 3), $sformatf("error counter at 3 before the clear, read %0d",
                                                   apb_data));
    fork
      apb_access(1'b1, 16'h0088, 0, 4'b1111, apb_data, apb_error, waits, apb_cycle);
      tap_access(1'b0, 16'h0088, 0, tap_data, tap_error, tap_cycle);
      begin
        @(negedge clk);
        manual_bridge_errors.axi.bad_coord = 1'b1;
        manual_bridge_errors.tap.bad_coord = 1'b1;
        @(negedge clk);
        manual_bridge_errors.axi.bad_coord = 1'b0;
        manual_bridge_errors.tap.bad_coord = 1'b0;
      end
    join
    check(!tap_error && (tap_data == 2), $sformatf(
          "TAP read after a clearing write gave %0d, expected the 2 events of the setup cycle",
          tap_data));
    apb_write(16'h0088, 0, 4'b1111, apb_error);
    error_expected[2] = 0;

    // Clear interrupt causes over the TAP and read them over APB in the cycle after
    apb_write(16'h0004, 32'h0, 4'b1111, apb_error);
    manual_drop = 1'b1;
    manual_bridge_errors.axi.bad_tag = 1'b1;
    @(negedge clk);
    manual_drop = 1'b0;
    manual_bridge_errors.axi.bad_tag = 1'b0;
    apb_read(16'h000c, apb_data, apb_error);
    check(!apb_error && ((apb_data & 32'hc) == 32'hc), $sformatf(
          "IRQ_STATUS %08h has the drop and ingress causes", apb_data));
    fork
      tap_access(1'b1, 16'h000c, 32'h8, tap_data, tap_error, tap_cycle);
      begin
        @(negedge clk);
        apb_access(1'b0, 16'h000c, 0, 4'b0000, apb_data, apb_error, waits, apb_cycle);
      end
    join
    check(!apb_error && !tap_error && ((apb_data & 32'hc) == 32'h4), $sformatf(
          "APB read after the TAP clear of bit 3 gave %08h", apb_data));
    apb_write(16'h000c, 32'hffff_ffff, 4'b1111, apb_error);
  endtask

  task automatic phase_counters();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] rdata;
    bit error;
    longint unsigned expected;
    $display("[%0d] cycle counter, weight accumulator and error counters", cycle);

    // Weight accumulator across the low word carry
    weight_mode = 2;
    repeat (70000) @(posedge clk);
    weight_mode = 1;
    repeat (500) @(posedge clk);
    weight_mode = 0;
    repeat (3) @(posedge clk);
    apb_read(16'h0030, low, error);
    apb_read(16'h0034, high, error);
    check({high, low} == 64'(weight_sum), $sformatf(
          "weight accumulator %08h_%08h, expected %016h", high, low, weight_sum));
    check(high != 0, "weight accumulator carried into the high word");

    // Cycle counter across the low word carry, from a deposited start
    @(negedge clk);
    u_dut.cycle_lo_q = 32'hffff_ff00;
    cycle_base = 64'h0000_0000_ffff_ff00 - cycles_since_reset;
    repeat (400) @(posedge clk);
    begin
      int unsigned waits;
      longint unsigned setup_cycle;
      apb_access(1'b0, 16'h0028, 0, 4'b0000, low, error, waits, setup_cycle);
      expected = setup_cycle + cycle_base;
      apb_read(16'h002c, high, error);
      check({high, low} == expected, $sformatf(
            "cycle counter %08h_%08h, expected %016h", high, low, expected));
    end

    // Read low and high words around the wrap, at every phase of the read loop
    for (int offset = 0; offset < 6; offset++) begin
      longint unsigned high_now;
      @(negedge clk);
      high_now = (cycles_since_reset + cycle_base) >> 32;
      u_dut.cycle_lo_q = 32'hffff_fff0;
      cycle_base = {high_now[31:0], 32'hffff_fff0} - cycles_since_reset;
      repeat (offset) @(negedge clk);
      repeat (5) begin
        int unsigned waits;
        longint unsigned setup_cycle;
        apb_access(1'b0, 16'h0028, 0, 4'b0000, low, error, waits, setup_cycle);
        expected = setup_cycle + cycle_base;
        apb_read(16'h002c, high, error);
        check({high, low} == expected, $sformatf(
              "cycle counter near the wrap %08h_%08h, expected %016h", high, low, expected));
      end
    end

    // Error counters: random pulses, then read and clear
    error_pulse_pct = 30;
    repeat (2000) @(posedge clk);
    error_pulse_pct = 0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < ERRORS; i++) begin
      apb_read(16'h0080 + 16'(4 * i), rdata, error);
      check(!error && (rdata == error_expected[i]), $sformatf(
            "error counter %0d read %0d, expected %0d", i, rdata, error_expected[i]));
      apb_write(16'h0080 + 16'(4 * i), $urandom(), 4'b1111, error);
      error_expected[i] = 0;
      apb_read(16'h0080 + 16'(4 * i), rdata, error);
      check(!error && (rdata == 0), "error counter cleared by a write");
    end

    // Saturation from a deposited count
    @(negedge clk);
    u_dut.error_count_q[3] = 32'hffff_fffd;
    manual_bridge_errors.axi.bad_rect = 1'b1;
    repeat (5) @(negedge clk);
    manual_bridge_errors.axi.bad_rect = 1'b0;
    apb_read(16'h008c, rdata, error);
    check(!error && (rdata == 32'hffff_ffff), $sformatf("counter saturates, read %08h", rdata));

    // Both sources one below the limit: a step of two saturates
    @(negedge clk);
    u_dut.error_count_q[6] = 32'hffff_fffe;
    manual_bridge_errors.axi.bad_tag = 1'b1;
    manual_bridge_errors.tap.bad_tag = 1'b1;
    @(negedge clk);
    manual_bridge_errors.axi.bad_tag = 1'b0;
    manual_bridge_errors.tap.bad_tag = 1'b0;
    apb_read(16'h0098, rdata, error);
    check(!error && (rdata == 32'hffff_ffff), $sformatf("double step saturates, read %08h", rdata));

    // One cause from both sources in one cycle and in the next counts four
    apb_write(16'h0080, 0, 4'b1111, error);
    @(negedge clk);
    manual_bridge_errors.axi.bad_length = 1'b1;
    manual_bridge_errors.tap.bad_length = 1'b1;
    repeat (2) @(negedge clk);
    manual_bridge_errors.axi.bad_length = 1'b0;
    manual_bridge_errors.tap.bad_length = 1'b0;
    apb_read(16'h0080, rdata, error);
    check(!error && (rdata == 4), $sformatf("same cause from both sources, read %0d", rdata));
  endtask

  task automatic phase_clear_with_event();
    logic [31:0] rdata;
    bit error;
    $display("[%0d] a clear meets an event", cycle);
    for (int i = 0; i < ERRORS; i++) begin
      apb_write(16'h0080 + 16'(4 * i), 0, 4'b1111, error);
    end
    // Events in the setup cycle of the clearing write are kept
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h0084;
    pwdata = '0;
    pstrb = 4'b1111;
    manual_bridge_errors.axi.bad_class = 1'b1;
    manual_bridge_errors.tap.bad_class = 1'b1;
    @(negedge clk);
    manual_bridge_errors.axi.bad_class = 1'b0;
    manual_bridge_errors.tap.bad_class = 1'b0;
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr, "clearing write completes");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    apb_read(16'h0084, rdata, error);
    check(!error && (rdata == 2), $sformatf("events during clear count, read %0d", rdata));
  endtask

  task automatic phase_irq();
    logic [31:0] rdata;
    bit error;
    $display("[%0d] interrupt causes", cycle);
    apb_write(16'h0004, 32'h0, 4'b1111, error);
    apb_write(16'h000c, 32'hffff_ffff, 4'b1111, error);
    apb_read(16'h000c, rdata, error);
    check(!error && (rdata == 0), "IRQ_STATUS clears");

    // Each cause sets its own bit
    @(negedge clk);
    ctrl_regs_status.stream_error = 1'b1;
    @(negedge clk);
    ctrl_regs_status.stream_flagged = 1'b1;
    manual_bridge_errors.axi.bad_tag = 1'b1;
    @(negedge clk);
    manual_bridge_errors.axi.bad_tag = 1'b0;
    manual_drop = 1'b1;
    @(negedge clk);
    manual_drop = 1'b0;
    ctrl_regs_status.repair_done = 1'b1;
    ctrl_regs_status.budget_pending = 1'b1;
    @(negedge clk);
    ctrl_regs_status.budget_pending = 1'b0;
    repeat (2) @(negedge clk);
    apb_read(16'h000c, rdata, error);
    check(!error && (rdata == 32'h3f), $sformatf("IRQ_STATUS %08h, expected 0000003f", rdata));
    check(!irq, "irq stays low while disabled");

    apb_write(16'h0004, 32'h1, 4'b1111, error);
    repeat (2) @(posedge clk);
    check(irq, "irq follows the enable");

    // Write one to clear, bit by bit; a level that stays high does not set again
    apb_write(16'h000c, 32'h5, 4'b1111, error);
    apb_read(16'h000c, rdata, error);
    check(!error && (rdata == 32'h3a), $sformatf("W1C of bits 0 and 2 leaves %08h", rdata));
    apb_write(16'h000c, 32'h3a, 4'b1111, error);
    repeat (2) @(posedge clk);
    check(!irq, "irq falls when every cause is clear");

    // An event in the clearing cycle wins
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h000c;
    pwdata = 32'h8;
    pstrb = 4'b1111;
    manual_drop = 1'b1;
    @(negedge clk);
    manual_drop = 1'b0;
    penable = 1'b1;
    @(posedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    apb_read(16'h000c, rdata, error);
    check(!error && (rdata == 32'h8), $sformatf("set wins over clear, read %08h", rdata));
    apb_write(16'h000c, 32'h8, 4'b1111, error);
    apb_write(16'h0004, 32'h0, 4'b1111, error);
    ctrl_regs_status.stream_error   = 1'b0;
    ctrl_regs_status.stream_flagged = 1'b0;
  endtask

  task automatic phase_first_cycle();
    logic [31:0] rdata;
    logic [31:0] tap_data;
    bit tap_error;
    longint unsigned tap_cycle;
    $display("[%0d] access in the first cycle after reset", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'h0000;
    pstrb = 4'b0000;
    repeat (3) begin
      @(posedge clk);
      check(!pready, "pready low in reset");
    end
    @(negedge clk);
    reset_model();
    rst_n = 1'b1;
    @(posedge clk);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr && (prdata == ID_EXPECTED), "read in the first cycle after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // A TAP write in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    tap_regs_req.valid = 1'b1;
    tap_regs_req.write = 1'b1;
    tap_regs_req.addr = 16'h0020;
    tap_regs_req.wdata = 32'h77;
    repeat (2) @(posedge clk);
    check(!regs_tap_rsp.ready, "TAP not answered in reset");
    @(negedge clk);
    reset_model();
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(regs_tap_rsp.ready && !regs_tap_rsp.error, "TAP write in the first cycle after reset");
    @(negedge clk);
    tap_regs_req.valid = 1'b0;
    shadow[16'h0020]   = 32'h77;
    tap_access(1'b0, 16'h0020, 0, tap_data, tap_error, tap_cycle);
    check(!tap_error && (tap_data == 32'h77), "TAP write took effect");
  endtask

  task automatic phase_reset_mid_access();
    logic [31:0] rdata;
    bit error;
    $display("[%0d] reset during a window access", cycle);
    // The window answers late enough for the reset to meet it
    window_delay_min = 10;
    window_delay_max = 50;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h0810;
    pwdata = 32'hdead_beef;
    pstrb = 4'b1111;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    @(negedge clk);
    check(regs_gov_req.valid, "window request in flight");
    rst_n = 1'b0;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    apply_reset(3);
    window_delay_min = 0;
    window_delay_max = 3;
    window_seen[WINDOW_TILE] = 1'b0;
    repeat (3) @(posedge clk);
    check(!regs_gov_req.valid, "window request gone after reset");
    apb_read(16'h0010, rdata, error);
    check(!error && (rdata == 32'hffff), "registers back at reset values");
  endtask

  task automatic phase_latch_hold();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] rdata;
    logic [31:0] high_expected;
    bit error;
    int unsigned waits;
    longint unsigned setup_cycle;
    longint unsigned start_cycle;
    longint unsigned high_now;
    $display("[%0d] high word latch held while the counter carries", cycle);

    // Move the low word away from the wrap before each low read
    for (int requester = 0; requester < 2; requester++) begin
      for (int write_between = 0; write_between < 2; write_between++) begin
        @(negedge clk);
        high_now = (cycles_since_reset + cycle_base) >> 32;
        u_dut.cycle_lo_q = 32'h1000_0000;
        cycle_base = {high_now[31:0], 32'h1000_0000} - cycles_since_reset;
        if (requester == 0) begin
          apb_access(1'b0, 16'h0028, 0, 4'b0000, low, error, waits, setup_cycle);
        end else begin
          tap_access(1'b0, 16'h0028, 0, low, error, start_cycle);
        end
        check(!error, "low word read answers without error");
        high_expected = 32'(high_now);

        // Let the high word step before the high read
        @(negedge clk);
        u_dut.cycle_lo_q = 32'hffff_fff0;
        cycle_base = {high_now[31:0], 32'hffff_fff0} - cycles_since_reset;
        repeat (40) @(posedge clk);
        if (write_between != 0) begin
          if (requester == 0) begin
            apb_write(16'h0028, $urandom(), 4'b1111, error);
          end else begin
            tap_access(1'b1, 16'h0028, $urandom(), rdata, error, start_cycle);
          end
          check(error, "write to CYCLE_LO answers an error");
        end
        repeat (20) @(posedge clk);
        if (requester == 0) begin
          apb_read(16'h002c, high, error);
        end else begin
          tap_access(1'b0, 16'h002c, 0, high, error, start_cycle);
        end
        check(!error && (high == high_expected), $sformatf(
              "%s CYCLE_HI %08h after the carry, expected %08h latched at the low read%s",
              (requester == 0) ? "APB" : "TAP", high, high_expected,
              (write_between != 0) ? ", with a write between" : ""));
      end
    end
  endtask

  task automatic phase_window_edges();
    logic [15:0] edges[6];
    int unsigned windows[6];
    logic [31:0] value;
    logic [31:0] rdata;
    logic [31:0] expected;
    bit error;
    int unsigned served_before[WINDOWS];
    longint unsigned start_cycle;
    $display("[%0d] first and last word of each window", cycle);
    edges = '{16'h0400, 16'h07f8, 16'h0800, 16'h0bf8, 16'h1000, 16'h1ff8};
    windows = '{WINDOW_REPAIR, WINDOW_REPAIR, WINDOW_TILE, WINDOW_TILE, WINDOW_STREAM,
                WINDOW_STREAM};
    window_delay_max = 2;

    // Write each edge word over APB and read it back over the TAP
    foreach (edges[i]) begin
      for (int w = 0; w < WINDOWS; w++) served_before[w] = window_served[w];
      value = $urandom();
      apb_write(edges[i], value, 4'b1111, error);
      check(!error, $sformatf("window write %04h answers without error", edges[i]));
      for (int w = 0; w < WINDOWS; w++) begin
        check(window_served[w] == served_before[w] + ((w == windows[i]) ? 1 : 0), $sformatf(
              "write %04h reaches window %0d only, window %0d served %0d", edges[i],
              windows[i], w, window_served[w] - served_before[w]));
      end
      expected = value;
      tap_access(1'b0, edges[i], 0, rdata, error, start_cycle);
      check(!error && (rdata == expected), $sformatf(
            "TAP read %04h gave %08h, expected %08h", edges[i], rdata, expected));
    end

    // Read the second word of the tile window over the TAP alone
    for (int w = 0; w < WINDOWS; w++) served_before[w] = window_served[w];
    tap_access(1'b0, 16'h0804, 0, rdata, error, start_cycle);
    check(!error && (rdata == window_read(WINDOW_TILE, 16'h0804)), $sformatf(
          "TAP read 0804 gave %08h from the wrong window", rdata));
    check(window_served[WINDOW_TILE] == served_before[WINDOW_TILE] + 1,
          "TAP read 0804 reaches the tile window");

    // Check the words just past each window
    apb_read(16'h0c00, rdata, error);
    check(error, "read of 0c00 past the tile window answers an error");
    apb_read(16'h2000, rdata, error);
    check(error, "read of 2000 past the stream window answers an error");
    window_delay_max = 4;
  endtask

  task automatic phase_random(input int unsigned accesses);
    $display("[%0d] random APB and TAP traffic", cycle);
    window_delay_max = 6;
    fork
      // APB: budget, age limit and the tile window
      for (int i = 0; i < accesses; i++) begin
        logic [15:0] addr;
        logic [31:0] value;
        logic [31:0] rdata;
        bit error;
        bit write;
        int unsigned waits;
        longint unsigned setup_cycle;
        addr = ($urandom_range(2) == 0) ? 16'h0010 : ($urandom_range(1) == 0) ? 16'h0020 :
            16'h0800 + 16'($urandom_range(255) * 4);
        value = $urandom();
        write = 1'($urandom_range(1));
        apb_access(write, addr, value, 4'b1111, rdata, error, waits, setup_cycle);
        if (addr < 16'h0400) begin
          check(!error, "APB config access");
          if (write) shadow[addr] = value & ((addr == 16'h0010) ? 32'hffff : 32'hff);
          else check(rdata == shadow[addr], $sformatf("APB read %04h", addr));
        end else begin
          check(error == window_error(addr), "APB window error");
          if (!write && !error) check(rdata == window_read(WINDOW_TILE, addr), "APB window read");
        end
      end
      // TAP: timeout, fuse registers and the stream window
      for (int i = 0; i < accesses; i++) begin
        logic [15:0] addr;
        logic [31:0] value;
        logic [31:0] rdata;
        bit error;
        bit write;
        longint unsigned start_cycle;
        addr = ($urandom_range(2) == 0) ? 16'h0024 : ($urandom_range(1) == 0) ? 16'h0044 :
            16'h1000 + 16'($urandom_range(1023) * 4);
        value = $urandom();
        write = 1'($urandom_range(1));
        tap_access(write, addr, value, rdata, error, start_cycle);
        if (addr < 16'h0400) begin
          check(!error, "TAP config access");
          if (write) shadow[addr] = value & ((addr == 16'h0024) ? 32'hffff_ffff : 32'hffff);
          else check(rdata == shadow[addr], $sformatf("TAP read %04h", addr));
        end else begin
          check(error == window_error(addr), "TAP window error");
          if (!write && !error) check(rdata == window_read(WINDOW_STREAM, addr), "TAP window read");
        end
        repeat ($urandom_range(3)) @(posedge clk);
      end
    join
  endtask

  // Test sequence
  initial begin
    checks = 0;
    failures = 0;
    cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    tap_regs_req = '0;
    ctrl_regs_status = '0;
    bridge_regs_errors = '0;
    stream_regs_errors = '0;
    sink_regs_drop = 1'b0;
    prog_regs_timeout = 1'b0;
    manual_bridge_errors = '0;
    manual_drop = 1'b0;
    gov_regs_rsp = '0;
    stream_regs_rsp = '0;
    repair_regs_rsp = '0;
    window_delay_max = 3;
    error_pulse_pct = 0;
    weight_mode = 0;
    for (int i = 0; i < WINDOWS; i++) begin
      window_seen[i]   = 1'b0;
      window_served[i] = 0;
    end
    build_table();

    // Give the reset a falling edge whatever the start state
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
    apply_reset(4);

    phase_reset_values();
    phase_read_write();
    phase_read_only();
    phase_errors();
    phase_windows();
    phase_same_cycle();
    phase_write_then_read();
    phase_counters();
    phase_latch_hold();
    phase_window_edges();
    phase_clear_with_event();
    phase_irq();
    phase_random(300);
    phase_reset_mid_access();
    phase_first_cycle();
    phase_random(100);

    if (failures == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
    end else begin
      $display("RESULT: FAIL (%0d of %0d checks failed)", failures, checks);
      $fatal(1, "register file test failed");
    end
    $finish;
  end

endmodule

`ifdef VERILATOR
// The test deposits the cycle and error counters to reach their wrap and saturation
// in a short run, so the counters have a second writer here.
`verilator_config
lint_off -rule MULTIDRIVEN -file "*rtl/fz_regs.sv" -match "*'cycle_lo_q'*"
lint_off -rule MULTIDRIVEN -file "*rtl/fz_regs.sv" -match "*'error_count_q'*"
`endif
