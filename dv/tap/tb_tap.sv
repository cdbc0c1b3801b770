// TAP unit testbench

`timescale 1ns / 1ps

module tb_tap;
  import fz_pkg::*;

  localparam realtime TCK_HALF = 10.0;
  localparam realtime CLK_HALF = 0.938;
  localparam int unsigned WATCHDOG_TCK = 400000;
  localparam logic [31:0] EXPECTED_IDCODE = 32'h1465a001;
  localparam int unsigned ACCESS_W = 51;
  localparam int unsigned INJECT_W = 34;
  localparam int unsigned FIFO_WORDS = 16;

  // Instruction codes as the specification gives them
  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_REG_ACCESS = 4'h8;
  localparam logic [3:0] IR_INJECT = 4'h9;
  localparam logic [3:0] IR_BYPASS = 4'hf;

  // Controller states with the standard's encoding
  typedef enum logic [3:0] {
    S_RESET      = 4'hf,
    S_IDLE       = 4'hc,
    S_SELECT_DR  = 4'h7,
    S_CAPTURE_DR = 4'h6,
    S_SHIFT_DR   = 4'h2,
    S_EXIT1_DR   = 4'h1,
    S_PAUSE_DR   = 4'h3,
    S_EXIT2_DR   = 4'h0,
    S_UPDATE_DR  = 4'h5,
    S_SELECT_IR  = 4'h4,
    S_CAPTURE_IR = 4'he,
    S_SHIFT_IR   = 4'ha,
    S_EXIT1_IR   = 4'h9,
    S_PAUSE_IR   = 4'hb,
    S_EXIT2_IR   = 4'h8,
    S_UPDATE_IR  = 4'hd
  } state_e;

  // Ports
  logic               tck;
  logic               trst_n;
  logic               tms;
  logic               tdi;
  logic               tdo;
  logic               tdo_en;
  logic               clk;
  logic               rst_n;
  logic               tap_bridge_valid;
  logic               bridge_tap_ready;
  logic        [31:0] tap_bridge_data;
  logic               tap_bridge_last;
  logic               tap_bridge_abandon;
  fz_reg_req_t        tap_regs_req;
  fz_reg_rsp_t        regs_tap_rsp;

  fz_tap u_dut (
      .tck               (tck),
      .trst_n            (trst_n),
      .tms               (tms),
      .tdi               (tdi),
      .tdo               (tdo),
      .tdo_en            (tdo_en),
      .clk               (clk),
      .rst_n             (rst_n),
      .block_rst_n       (rst_n),
      .tap_bridge_valid  (tap_bridge_valid),
      .bridge_tap_ready  (bridge_tap_ready),
      .tap_bridge_data   (tap_bridge_data),
      .tap_bridge_last   (tap_bridge_last),
      .tap_bridge_abandon(tap_bridge_abandon),
      .tap_regs_req      (tap_regs_req),
      .regs_tap_rsp      (regs_tap_rsp)
  );

  // Test state
  int unsigned checks;
  int unsigned failures;
  int unsigned tck_count;

  // Clocks and watchdog
  initial begin
    tck = 1'b0;
    forever #(TCK_HALF) tck = ~tck;
  end

  initial begin
    clk = 1'b0;
    #0.3;
    forever #(CLK_HALF) clk = ~clk;
  end

  always @(posedge tck) begin
    tck_count <= tck_count + 1;
    if (tck_count > WATCHDOG_TCK) begin
      $display("RESULT: FAIL (watchdog after %0d tck cycles, %0d checks)", tck_count, checks);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("check failed at tck %0d: %s", tck_count, what);
    end
  endtask

  // State machine model from the standard
  function automatic state_e next_state(input state_e state, input logic tms_value);
    case (state)
      S_RESET:      return tms_value ? S_RESET : S_IDLE;
      S_IDLE:       return tms_value ? S_SELECT_DR : S_IDLE;
      S_SELECT_DR:  return tms_value ? S_SELECT_IR : S_CAPTURE_DR;
      S_CAPTURE_DR: return tms_value ? S_EXIT1_DR : S_SHIFT_DR;
      S_SHIFT_DR:   return tms_value ? S_EXIT1_DR : S_SHIFT_DR;
      S_EXIT1_DR:   return tms_value ? S_UPDATE_DR : S_PAUSE_DR;
      S_PAUSE_DR:   return tms_value ? S_EXIT2_DR : S_PAUSE_DR;
      S_EXIT2_DR:   return tms_value ? S_UPDATE_DR : S_SHIFT_DR;
      S_UPDATE_DR:  return tms_value ? S_SELECT_DR : S_IDLE;
      S_SELECT_IR:  return tms_value ? S_RESET : S_CAPTURE_IR;
      S_CAPTURE_IR: return tms_value ? S_EXIT1_IR : S_SHIFT_IR;
      S_SHIFT_IR:   return tms_value ? S_EXIT1_IR : S_SHIFT_IR;
      S_EXIT1_IR:   return tms_value ? S_UPDATE_IR : S_PAUSE_IR;
      S_PAUSE_IR:   return tms_value ? S_EXIT2_IR : S_PAUSE_IR;
      S_EXIT2_IR:   return tms_value ? S_UPDATE_IR : S_SHIFT_IR;
      default:      return tms_value ? S_SELECT_DR : S_IDLE;
    endcase
  endfunction

  // Follow tms, compare the controller state and tdo_en every cycle
  state_e model_state;
  int unsigned state_mismatches;
  bit monitor_on;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      model_state <= S_RESET;
    end else begin
      if (monitor_on &&
          (tdo_en !== ((model_state == S_SHIFT_DR) || (model_state == S_SHIFT_IR)))) begin
        state_mismatches++;
        check(1'b0, $sformatf("tdo_en %b in state %s", tdo_en, model_state.name()));
      end
      model_state <= next_state(model_state, tms);
    end
  end

  always @(negedge tck) begin
    if (monitor_on && trst_n && (u_dut.u_ctrl.state_q !== model_state)) begin
      state_mismatches++;
      check(1'b0, $sformatf(
            "controller state %h, model %s", u_dut.u_ctrl.state_q, model_state.name()));
    end
  end

  // JTAG driver: inputs change at the falling edge, tdo is read at the rising edge
  task automatic step(input logic tms_value, input logic tdi_value, output logic tdo_value);
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
    tdo_value = tdo;
  endtask

  task automatic step_tms(input logic tms_value);
    logic unused;
    step(tms_value, 1'b0, unused);
  endtask

  task automatic tms_reset();
    repeat (5) step_tms(1'b1);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) step_tms(1'b0);
  endtask

  // Shift from Shift-IR or Shift-DR, leaving in Exit1
  task automatic shift_bits(input int unsigned width, input logic [63:0] bits_in,
                            output logic [63:0] bits_out, input bit leave = 1'b1);
    bits_out = '0;
    for (int i = 0; i < width; i++) begin
      step(leave && (i == width - 1), bits_in[i], bits_out[i]);
    end
  endtask

  // Scans start and end in Run-Test/Idle
  task automatic scan_ir(input logic [3:0] value, output logic [3:0] captured);
    logic [63:0] out;
    step_tms(1'b1);
    step_tms(1'b1);
    step_tms(1'b0);
    step_tms(1'b0);
    shift_bits(4, 64'(value), out);
    step_tms(1'b1);
    step_tms(1'b0);
    captured = out[3:0];
  endtask

  task automatic scan_dr(input int unsigned width, input logic [63:0] bits_in,
                         output logic [63:0] bits_out);
    step_tms(1'b1);
    step_tms(1'b0);
    step_tms(1'b0);
    shift_bits(width, bits_in, bits_out);
    step_tms(1'b1);
    step_tms(1'b0);
  endtask

  task automatic load_ir(input logic [3:0] value);
    logic [3:0] captured;
    scan_ir(value, captured);
    check(captured == 4'b0001, $sformatf("IR captured %b, expected 0001", captured));
  endtask

  // Register file model: answers after a random delay, stores what it is
  // written and refuses unaligned addresses and the top of the map
  logic [31:0] reg_mem[logic [15:0]];
  fz_reg_req_t reg_log[$];
  int unsigned reg_delay_max;
  int unsigned reg_delay_min;
  bit reg_serving;
  int unsigned reg_countdown;

  function automatic logic [31:0] reg_default(input logic [15:0] addr);
    return {addr ^ 16'h5a5a, ~addr};
  endfunction

  function automatic bit reg_refuses(input logic [15:0] addr);
    return (addr[1:0] != 2'b00) || (addr >= 16'hf000);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_tap_rsp <= '0;
      reg_serving = 1'b0;
    end else begin
      regs_tap_rsp.ready <= 1'b0;
      if (!reg_serving && tap_regs_req.valid && !regs_tap_rsp.ready) begin
        reg_serving   = 1'b1;
        reg_countdown = $urandom_range(reg_delay_max, reg_delay_min);
        reg_log.push_back(tap_regs_req);
      end else if (reg_serving && (reg_countdown != 0)) begin
        reg_countdown--;
      end
      if (reg_serving && (reg_countdown == 0)) begin
        reg_serving = 1'b0;
        regs_tap_rsp.ready <= 1'b1;
        regs_tap_rsp.error <= reg_refuses(tap_regs_req.addr);
        if (reg_refuses(tap_regs_req.addr)) begin
          regs_tap_rsp.rdata <= $urandom();
        end else if (tap_regs_req.write) begin
          reg_mem[tap_regs_req.addr] = tap_regs_req.wdata;
          regs_tap_rsp.rdata <= $urandom();
        end else begin
          regs_tap_rsp.rdata <= reg_mem.exists(tap_regs_req.addr) ? reg_mem[tap_regs_req.addr] :
              reg_default(tap_regs_req.addr);
        end
      end
    end
  end

  // Bridge model: records words and abandons in the order they arrive
  typedef struct packed {
    logic        abandon;
    logic        last;
    logic [31:0] word;
  } bridge_event_t;

  bridge_event_t bridge_got[$];
  bridge_event_t bridge_expected[$];
  int unsigned bridge_ready_pct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_tap_ready <= 1'b0;
    end else begin
      if (tap_bridge_valid && bridge_tap_ready) begin
        bridge_got.push_back({1'b0, tap_bridge_last, tap_bridge_data});
      end
      if (tap_bridge_abandon) begin
        bridge_got.push_back({1'b1, 1'b0, 32'd0});
      end
      bridge_tap_ready <= ($urandom_range(99) < bridge_ready_pct);
    end
  end

  // Register access data register
  function automatic logic [63:0] access_bits(input bit start, input bit write,
                                              input logic [15:0] addr, input logic [31:0] wdata);
    return 64'({1'b0, start, write, addr, wdata});
  endfunction

  typedef struct packed {
    logic        error;
    logic        busy;
    logic        write;
    logic [15:0] addr;
    logic [31:0] rdata;
  } access_capture_t;

  task automatic access_scan(input logic [63:0] bits_in, output access_capture_t captured);
    logic [63:0] out;
    scan_dr(ACCESS_W, bits_in, out);
    captured = access_capture_t'(out[ACCESS_W-1:0]);
  endtask

  // Start an access, then poll until it is no longer busy
  task automatic tap_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output access_capture_t result, output int unsigned polls);
    access_capture_t captured;
    access_scan(access_bits(1'b1, write, addr, wdata), captured);
    polls = 0;
    do begin
      access_scan(access_bits(1'b0, 1'b0, 16'h0, 32'h0), result);
      polls++;
    end while (result.busy && (polls < 200));
    check(!result.busy, "access completes");
    check((result.addr == addr) && (result.write == write), $sformatf(
          "capture names the access, addr %h write %b", result.addr, result.write));
  endtask

  // Injection data register
  typedef struct packed {
    logic        discarding;
    logic        open;
    logic [15:0] dropped;
    logic [7:0]  reserved;
    logic [7:0]  free;
  } inject_capture_t;

  task automatic inject_scan(input bit push, input bit last, input logic [31:0] word,
                             output inject_capture_t captured);
    logic [63:0] out;
    scan_dr(INJECT_W, 64'({push, last, word}), out);
    captured = inject_capture_t'(out[INJECT_W-1:0]);
  endtask

  task automatic inject_word(input bit last, input logic [31:0] word);
    inject_capture_t unused;
    inject_scan(1'b1, last, word, unused);
  endtask

  task automatic inject_status(output inject_capture_t captured);
    inject_scan(1'b0, 1'b0, 32'h0, captured);
  endtask

  // Push a packet the model expects to arrive whole
  task automatic inject_packet(input int unsigned words);
    logic [31:0] word;
    for (int i = 0; i < words; i++) begin
      word = $urandom();
      inject_word((i == words - 1), word);
      bridge_expected.push_back({1'b0, (i == words - 1), word});
    end
  endtask

  // Wait for the bridge to go quiet, then compare what it received
  task automatic bridge_compare(input string what);
    int unsigned quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (!tap_bridge_valid && !tap_bridge_abandon) quiet++;
      else quiet = 0;
    end
    check(bridge_got.size() == bridge_expected.size(), $sformatf(
          "%s: bridge saw %0d events, expected %0d", what, bridge_got.size(), bridge_expected.size()
          ));
    for (int i = 0; (i < bridge_got.size()) && (i < bridge_expected.size()); i++) begin
      check(bridge_got[i] == bridge_expected[i], $sformatf(
            "%s: bridge event %0d is %h, expected %h", what, i, bridge_got[i], bridge_expected[i]));
    end
    bridge_got = {};
    bridge_expected = {};
  endtask

  // Resets, each released as its own synchronizer would
  task automatic tap_reset_pulse(input int unsigned cycles);
    @(negedge tck);
    trst_n = 1'b0;
    tms = 1'b1;
    repeat (cycles) @(negedge tck);
    trst_n = 1'b1;
  endtask

  task automatic core_reset_assert();
    @(negedge clk);
    rst_n = 1'b0;
  endtask

  task automatic core_reset_release();
    @(posedge clk);
    #0.1;
    rst_n = 1'b1;
  endtask

  // Phases
  task automatic phase_idcode_after_trst();
    logic [63:0] out;
    $display("[%0d] IDCODE after trst_n", tck_count);
    tap_reset_pulse(3);
    idle(1);
    scan_dr(32, 64'h0, out);
    check(out[31:0] == EXPECTED_IDCODE, $sformatf("IDCODE %08h after trst_n", out[31:0]));
    check(out[0] == 1'b1, "IDCODE bit 0 is set");
    load_ir(IR_IDCODE);
    scan_dr(32, 64'h0, out);
    check(out[31:0] == EXPECTED_IDCODE, "IDCODE by instruction");
  endtask

  task automatic phase_transitions();
    // Paths from Test-Logic-Reset to each state
    logic [7:0] path[16];
    int unsigned length[16];
    state_e target[16];
    state_e expected;
    $display("[%0d] every state transition", tck_count);
    target = '{
        S_RESET,
        S_IDLE,
        S_SELECT_DR,
        S_CAPTURE_DR,
        S_SHIFT_DR,
        S_EXIT1_DR,
        S_PAUSE_DR,
        S_EXIT2_DR,
        S_UPDATE_DR,
        S_SELECT_IR,
        S_CAPTURE_IR,
        S_SHIFT_IR,
        S_EXIT1_IR,
        S_PAUSE_IR,
        S_EXIT2_IR,
        S_UPDATE_IR
    };
    path = '{
        8'b0,
        8'b0,
        8'b10,
        8'b010,
        8'b0010,
        8'b1010,
        8'b01010,
        8'b101010,
        8'b11010,
        8'b110,
        8'b0110,
        8'b00110,
        8'b10110,
        8'b010110,
        8'b1010110,
        8'b110110
    };
    length = '{0, 1, 2, 3, 4, 4, 5, 6, 5, 3, 4, 5, 5, 6, 7, 6};
    state_mismatches = 0;
    for (int s = 0; s < 16; s++) begin
      for (int t = 0; t < 2; t++) begin
        tms_reset();
        for (int i = 0; i < length[s]; i++) step_tms(path[s][i]);
        expected = next_state(target[s], 1'(t));
        step_tms(1'(t));
        @(negedge tck);
        check(state_e'(u_dut.u_ctrl.state_q) == expected, $sformatf(
              "%s with tms %0d goes to %s", target[s].name(), t, expected.name()));
      end
    end

    // Five tms-high cycles reach Test-Logic-Reset from every state
    for (int s = 0; s < 16; s++) begin
      tms_reset();
      for (int i = 0; i < length[s]; i++) step_tms(path[s][i]);
      tms_reset();
      @(negedge tck);
      check(state_e'(u_dut.u_ctrl.state_q) == S_RESET, $sformatf(
            "five tms-high cycles from %s", target[s].name()));
    end
    check(state_mismatches == 0, "controller followed the model in every cycle");
    tms_reset();
    idle(1);
  endtask

  task automatic phase_tms_reset_idcode();
    logic [63:0] out;
    $display("[%0d] IDCODE after five tms-high cycles", tck_count);
    load_ir(IR_BYPASS);
    // Leave from Shift-DR, as a scan that is cut short would
    step_tms(1'b1);
    step_tms(1'b0);
    step_tms(1'b0);
    tms_reset();
    idle(1);
    scan_dr(32, 64'h0, out);
    check(out[31:0] == EXPECTED_IDCODE, $sformatf("IDCODE %08h after the tms reset", out[31:0]));
  endtask

  task automatic phase_bypass();
    logic [63:0] pattern;
    logic [63:0] out;
    $display("[%0d] BYPASS and every unused code", tck_count);
    for (int code = 0; code < 16; code++) begin
      if ((4'(code) == IR_IDCODE) || (4'(code) == IR_REG_ACCESS) || (4'(code) == IR_INJECT)) begin
        continue;
      end
      load_ir(4'(code));
      pattern = {$urandom(), $urandom()};
      scan_dr(40, pattern, out);
      check(out[0] == 1'b0, $sformatf("code %h captures 0 in the bypass bit", code));
      check(out[39:1] == pattern[38:0], $sformatf("code %h delays by one bit", code));
    end
  endtask

  task automatic phase_register_access();
    access_capture_t result;
    int unsigned polls;
    int unsigned busy_seen;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] expected;
    $display("[%0d] register reads and writes", tck_count);
    load_ir(IR_REG_ACCESS);
    reg_delay_max = 6;
    reg_log = {};
    busy_seen = 0;
    for (int i = 0; i < 40; i++) begin
      addr = 16'($urandom_range(63) * 4);
      data = $urandom();
      if ($urandom_range(1) == 0) begin
        tap_access(1'b1, addr, data, result, polls);
        check(!result.error && (result.rdata == 0), "write completes without error");
        check(reg_mem.exists(addr) && (reg_mem[addr] == data), "write reached the register file");
      end else begin
        expected = reg_mem.exists(addr) ? reg_mem[addr] : reg_default(addr);
        tap_access(1'b0, addr, 32'h0, result, polls);
        check(!result.error && (result.rdata == expected), $sformatf(
              "read %h returned %08h, expected %08h", addr, result.rdata, expected));
      end
      if (polls > 1) busy_seen++;
    end
    check(reg_log.size() == 40, $sformatf(
          "40 requests reached the register file, saw %0d", reg_log.size()));

    // Refused accesses report the error and no data
    tap_access(1'b0, 16'h0042, 32'h0, result, polls);
    check(result.error && (result.rdata == 0), "unaligned read ends with the error status");
    tap_access(1'b1, 16'hf000, 32'h1234, result, polls);
    check(result.error && (result.rdata == 0), "refused write ends with the error status");

    // Busy is seen while a slow access is in flight, and a start is ignored
    reg_delay_min = 1500;
    reg_delay_max = 2000;
    reg_log = {};
    access_scan(access_bits(1'b1, 1'b1, 16'h0010, 32'h1111_2222), result);
    access_scan(access_bits(1'b1, 1'b1, 16'h0400, 32'h3333_4444), result);
    check(result.busy && (result.addr == 16'h0010), "busy during a slow access");
    polls = 0;
    do begin
      access_scan(access_bits(1'b0, 1'b0, 16'h0, 32'h0), result);
      polls++;
    end while (result.busy && (polls < 100));
    check(!result.busy && !result.error && (result.addr == 16'h0010), $sformatf(
          "slow access completes, capture %h after %0d polls", result, polls));
    check(reg_log.size() == 1, $sformatf(
          "a start while busy is ignored, %0d requests", reg_log.size()));
    check(!reg_mem.exists(16'h0400), "the ignored start has no effect");
    reg_delay_min = 0;
    reg_delay_max = 6;

    // A local access is done after four cycles in Run-Test/Idle
    access_scan(access_bits(1'b1, 1'b0, 16'h0010, 32'h0), result);
    idle(4);
    access_scan(access_bits(1'b0, 1'b0, 16'h0, 32'h0), result);
    check(!result.busy && (result.rdata == 32'h1111_2222), $sformatf(
          "read done after four idle cycles, busy %b data %08h", result.busy, result.rdata));
  endtask

  task automatic phase_access_core_reset();
    access_capture_t result;
    int unsigned polls;
    $display("[%0d] register access with the core in reset", tck_count);
    load_ir(IR_REG_ACCESS);
    reg_log = {};

    // Held in reset: the access ends at once with the error status
    core_reset_assert();
    idle(8);
    tap_access(1'b1, 16'h0030, 32'hcafe_0001, result, polls);
    check(result.error && (polls == 1), "access in core reset ends with the error status");
    repeat (3) @(posedge clk);
    core_reset_release();
    idle(8);
    check(reg_log.size() == 0, "no request reaches the register file");
    check(!reg_mem.exists(16'h0030) || (reg_mem[16'h0030] != 32'hcafe_0001),
          "the access had no effect");

    // Reset while an access is in flight. The reset falls about 70 core cycles
    // after the access starts, so the register file is held for at least 1,000.
    reg_delay_min = 1000;
    reg_delay_max = 2000;
    access_scan(access_bits(1'b1, 1'b1, 16'h0034, 32'hcafe_0002), result);
    idle(6);
    core_reset_assert();
    repeat (5) @(posedge clk);
    core_reset_release();
    idle(6);
    access_scan(access_bits(1'b0, 1'b0, 16'h0, 32'h0), result);
    check(!result.busy && result.error, "access cut by a core reset ends with the error status");
    reg_delay_min = 0;
    reg_delay_max = 6;
    reg_log = {};
    idle(20);
    check(reg_log.size() == 0, "nothing is replayed after the core reset");
    tap_access(1'b0, 16'h0004, 32'h0, result, polls);
    check(!result.error, "the next access works");
  endtask

  task automatic phase_access_first_cycle();
    access_capture_t result;
    logic [63:0] out;
    int unsigned polls;
    $display("[%0d] register access around the end of a core reset", tck_count);
    load_ir(IR_REG_ACCESS);
    core_reset_assert();
    idle(4);
    // Shift the whole access, then release the core just before Update-DR
    step_tms(1'b1);
    step_tms(1'b0);
    step_tms(1'b0);
    shift_bits(ACCESS_W, access_bits(1'b1, 1'b1, 16'h0038, 32'hcafe_0003), out);
    core_reset_release();
    step_tms(1'b1);
    step_tms(1'b0);
    access_scan(access_bits(1'b0, 1'b0, 16'h0, 32'h0), result);
    check(!result.busy && result.error, "update in the first tck cycle after rst_n is refused");
    // Five tck cycles after rst_n rises the core is seen out of reset
    core_reset_assert();
    repeat (2) @(posedge clk);
    step_tms(1'b1);
    step_tms(1'b0);
    step_tms(1'b0);
    shift_bits(ACCESS_W - 5, access_bits(1'b1, 1'b1, 16'h0038, 32'hcafe_0004), out, 1'b0);
    core_reset_release();
    shift_bits(5, access_bits(1'b1, 1'b1, 16'h0038, 32'hcafe_0004) >> (ACCESS_W - 5), out);
    step_tms(1'b1);
    step_tms(1'b0);
    polls = 0;
    do begin
      access_scan(access_bits(1'b0, 1'b0, 16'h0, 32'h0), result);
      polls++;
    end while (result.busy && (polls < 100));
    check(!result.error && reg_mem.exists(16'h0038) && (reg_mem[16'h0038] == 32'hcafe_0004),
          "update five tck cycles after rst_n reaches the register file");
  endtask

  task automatic phase_access_trst();
    access_capture_t result;
    int unsigned polls;
    int unsigned served;
    $display("[%0d] trst_n during a register access", tck_count);
    load_ir(IR_REG_ACCESS);
    reg_delay_max = 300;
    reg_log = {};
    access_scan(access_bits(1'b1, 1'b0, 16'h0010, 32'h0), result);
    idle(3);
    tap_reset_pulse(2);
    reg_delay_max = 0;
    // The TAP leaves reset with an idle access register
    idle(1);
    load_ir(IR_REG_ACCESS);
    access_scan(access_bits(1'b0, 1'b0, 16'h0, 32'h0), result);
    check(result == '0, $sformatf("access register after trst_n is %h", result));
    // The old request still finishes in the core, and its answer is not taken
    // for a new one
    served = reg_log.size();
    reg_mem[16'h0044] = 32'h4444_0044;
    tap_access(1'b0, 16'h0044, 32'h0, result, polls);
    check(!result.error && (result.rdata == 32'h4444_0044), $sformatf(
          "first read after trst_n returns its own data, %08h", result.rdata));
    check(served <= 1, "the cut access was served at most once");
    check(reg_log.size() == 2, $sformatf(
          "the cut access was served, then the new one, saw %0d", reg_log.size()));
    reg_delay_max = 6;
  endtask

  task automatic phase_injection();
    inject_capture_t status;
    $display("[%0d] packet injection", tck_count);
    load_ir(IR_INJECT);
    bridge_ready_pct = 60;
    inject_status(status);
    check(
        (32'(status.free) == FIFO_WORDS) && (status.dropped == 0) && !status.open &&
          !status.discarding && (status.reserved == 0),
        $sformatf("idle injection status %h", status));
    for (int i = 0; i < 12; i++) begin
      inject_packet($urandom_range(8, 1));
    end
    // A scan without push changes nothing
    inject_scan(1'b0, 1'b1, 32'hffff_ffff, status);
    bridge_compare("injection");
    inject_status(status);
    check((32'(status.free) == FIFO_WORDS) && (status.dropped == 0),
          "FIFO empty after the packets");
  endtask

  task automatic phase_fifo_full();
    inject_capture_t status;
    logic [31:0] word;
    $display("[%0d] FIFO full and dropped words", tck_count);
    load_ir(IR_INJECT);
    bridge_ready_pct = 0;
    // Two whole packets: one word waits at the bridge, fifteen in the FIFO
    inject_packet(8);
    inject_packet(8);
    inject_status(status);
    check(status.free == 1, $sformatf("one free word after sixteen, free %0d", status.free));
    // The next packet loses its second word, so the rest of it is dropped
    word = $urandom();
    inject_word(1'b0, word);
    bridge_expected.push_back({1'b0, 1'b0, word});
    bridge_expected.push_back({1'b1, 1'b0, 32'd0});
    for (int i = 0; i < 7; i++) inject_word((i == 6), $urandom());
    inject_status(status);
    check((status.dropped == 7) && !status.discarding && !status.open && (status.free == 0),
          $sformatf("seven words dropped, status %h", status));
    // A packet of one word meets the full FIFO
    inject_word(1'b1, $urandom());
    // A packet whose first word is dropped is dropped whole
    inject_word(1'b0, $urandom());
    inject_status(status);
    check(status.discarding && (status.dropped == 9), $sformatf("discarding, status %h", status));
    inject_word(1'b1, $urandom());
    inject_status(status);
    check(!status.discarding && (status.dropped == 10), $sformatf("packet ended, status %h", status
          ));
    bridge_ready_pct = 100;
    bridge_compare("FIFO full");
    inject_packet(3);
    bridge_compare("after FIFO full");
    inject_status(status);
    check((32'(status.free) == FIFO_WORDS) && (status.dropped == 10), $sformatf(
          "drop count kept, status %h", status));
  endtask

  task automatic phase_inject_trst();
    inject_capture_t status;
    logic [31:0] word;
    $display("[%0d] trst_n during a packet injection", tck_count);
    load_ir(IR_INJECT);
    bridge_ready_pct = 100;
    // Words already at the bridge are abandoned
    for (int i = 0; i < 3; i++) begin
      word = $urandom();
      inject_word(1'b0, word);
      bridge_expected.push_back({1'b0, 1'b0, word});
    end
    bridge_expected.push_back({1'b1, 1'b0, 32'd0});
    idle(2);
    tap_reset_pulse(2);
    bridge_compare("trst_n after three words");
    idle(1);
    load_ir(IR_INJECT);
    inject_status(status);
    check(
        (32'(status.free) == FIFO_WORDS) && (status.dropped == 0) && !status.open &&
          !status.discarding,
        $sformatf("injection status after trst_n %h", status));
    inject_packet(4);
    bridge_compare("packet after trst_n");

    // With the bridge stalled, the word on offer is delivered and the rest is lost
    bridge_ready_pct = 0;
    for (int i = 0; i < 3; i++) begin
      word = $urandom();
      inject_word(1'b0, word);
      if (i == 0) bridge_expected.push_back({1'b0, 1'b0, word});
    end
    bridge_expected.push_back({1'b1, 1'b0, 32'd0});
    tap_reset_pulse(2);
    idle(4);
    bridge_ready_pct = 100;
    bridge_compare("trst_n with words in the FIFO");
    load_ir(IR_INJECT);
    inject_status(status);
    check(32'(status.free) == FIFO_WORDS, "FIFO emptied by trst_n");
    inject_packet(2);
    bridge_compare("packet after the second trst_n");

    // A finished packet is not abandoned by a later trst_n
    inject_packet(2);
    bridge_compare("finished packet");
    tap_reset_pulse(2);
    idle(1);
    bridge_compare("trst_n between packets");
  endtask

  task automatic phase_core_reset_while_shifting();
    inject_capture_t status;
    logic [63:0] out;
    logic [31:0] word;
    $display("[%0d] rst_n while the TAP shifts", tck_count);
    load_ir(IR_INJECT);
    bridge_ready_pct = 100;
    for (int i = 0; i < 2; i++) begin
      word = $urandom();
      inject_word(1'b0, word);
      bridge_expected.push_back({1'b0, 1'b0, word});
    end
    bridge_compare("before the core reset");
    // Pulse the core reset in the middle of the third word's scan
    step_tms(1'b1);
    step_tms(1'b0);
    step_tms(1'b0);
    shift_bits(20, 64'({1'b1, 1'b0, 32'h1234_5678}), out, 1'b0);
    core_reset_assert();
    repeat (4) @(posedge clk);
    core_reset_release();
    shift_bits(INJECT_W - 20, 64'({1'b1, 1'b0, 32'h1234_5678}) >> 20, out);
    step_tms(1'b1);
    step_tms(1'b0);
    inject_status(status);
    check(status.discarding && (status.dropped == 1), $sformatf(
          "rest of the packet dropped after the core reset, status %h", status));
    inject_word(1'b1, $urandom());
    inject_packet(3);
    bridge_compare("after the core reset");

    // The TAP keeps working while the core is held in reset
    core_reset_assert();
    load_ir(IR_IDCODE);
    scan_dr(32, 64'h0, out);
    check(out[31:0] == EXPECTED_IDCODE, "IDCODE while the core is in reset");
    load_ir(IR_INJECT);
    inject_status(status);
    check(status.free == 0, "no free space while the core is in reset");
    inject_word(1'b1, $urandom());
    inject_status(status);
    check(status.dropped == 3, $sformatf("word dropped in core reset, count %0d", status.dropped));
    core_reset_release();
    idle(6);
    inject_packet(2);
    bridge_compare("after the held core reset");
  endtask

  task automatic phase_free_after_core_reset();
    inject_capture_t status;
    $display("[%0d] free count around the end of a core reset", tck_count);
    load_ir(IR_INJECT);
    bridge_ready_pct = 100;

    // Nothing is pushed, so the free count reads 0 or the whole FIFO
    for (int offset = 0; offset < 48; offset++) begin
      core_reset_assert();
      idle(3);
      core_reset_release();
      idle(offset);
      for (int scan = 0; scan < 2; scan++) begin
        inject_status(status);
        check((status.free == 0) || (32'(status.free) == FIFO_WORDS), $sformatf(
              "free count %0d in scan %0d, %0d tck cycles after rst_n rises, with the FIFO empty",
              status.free, scan, offset));
      end
      idle(16);
      inject_status(status);
      check((32'(status.free) == FIFO_WORDS) && !status.open && !status.discarding, $sformatf(
            "injection status %h after the core reset settles", status));
    end
    bridge_compare("core resets without injection");
  endtask

  task automatic phase_first_cycle_after_trst();
    logic [63:0] out;
    $display("[%0d] access in the first cycle after trst_n", tck_count);
    @(negedge tck);
    trst_n = 1'b0;
    @(negedge tck);
    trst_n = 1'b1;
    tms = 1'b0;
    @(posedge tck);
    @(negedge tck);
    check(state_e'(u_dut.u_ctrl.state_q) == S_IDLE, "tms low at the first edge leaves reset");
    scan_dr(32, 64'h0, out);
    check(out[31:0] == EXPECTED_IDCODE, "IDCODE scan right after trst_n");
  endtask

  // Test sequence
  initial begin
    checks = 0;
    failures = 0;
    tck_count = 0;
    state_mismatches = 0;
    monitor_on = 1'b0;
    reg_delay_min = 0;
    reg_delay_max = 6;
    bridge_ready_pct = 100;
    tms = 1'b1;
    tdi = 1'b0;

    // Check the outputs with trst_n low from the start, before any edge of tck
    trst_n = 1'b0;
    rst_n = 1'b1;
    #0.1;
    $display("[%0d] tdo and tdo_en with trst_n low from the start", tck_count);
    check(tdo === 1'b0 && tdo_en === 1'b0,
          $sformatf("tdo %b tdo_en %b with trst_n low from the start", tdo, tdo_en));

    // Give both resets a falling edge whatever the start state
    trst_n = 1'b1;
    #0.1;
    trst_n = 1'b0;
    rst_n  = 1'b0;
    repeat (3) @(posedge tck);
    core_reset_release();
    @(negedge tck);
    trst_n = 1'b1;
    monitor_on = 1'b1;
    idle(8);

    phase_idcode_after_trst();
    phase_transitions();
    phase_tms_reset_idcode();
    phase_bypass();
    phase_register_access();
    phase_access_core_reset();
    phase_access_first_cycle();
    phase_access_trst();
    phase_injection();
    phase_fifo_full();
    phase_inject_trst();
    phase_core_reset_while_shifting();
    phase_free_after_core_reset();
    phase_first_cycle_after_trst();

    if (failures == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
    end else begin
      $display("RESULT: FAIL (%0d of %0d checks failed)", failures, checks);
      $fatal(1, "TAP test failed");
    end
    $finish;
  end

endmodule
