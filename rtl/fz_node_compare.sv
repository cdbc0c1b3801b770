// Test node response compare and fail log

module fz_node_compare
  import fz_pkg::*;
#(
    parameter  int unsigned FAIL_DEPTH   = 4,
    localparam int unsigned FAIL_ENTRY_W = 32 + 16 + SCAN_CHANNELS,
    localparam int unsigned FAIL_COUNT_W = $clog2(FAIL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Strobe and its record
    input  logic                     shifter_tile_shift_strobe,
    input  logic [SCAN_CHANNELS-1:0] tile_scan_out,
    input  logic [SCAN_CHANNELS-1:0] shifter_compare_expected,
    input  logic [SCAN_CHANNELS-1:0] shifter_compare_mask,
    input  logic [             31:0] shifter_compare_pattern,
    input  logic [             15:0] shifter_compare_cycle,
    input  logic                     shifter_compare_enable,
    input  logic                     shifter_stream_setup,
    input  logic [             15:0] regs_fail_limit,
    output logic                     compare_shifter_hold,
    output logic                     compare_shifter_idle,

    // Fail entries to the response packetizer
    output logic                     compare_resp_valid,
    input  logic                     resp_compare_pop,
    output logic [             31:0] compare_resp_pattern,
    output logic [             15:0] compare_resp_cycle,
    output logic [SCAN_CHANNELS-1:0] compare_resp_bits,

    // Counters and status
    output logic [31:0] compare_fails,
    output logic [31:0] compare_overflows,
    output logic        compare_fail_sticky
);

  logic                     sample_valid_q;
  logic [SCAN_CHANNELS-1:0] sample_scan_out_q;
  logic [SCAN_CHANNELS-1:0] sample_expected_q;
  logic [SCAN_CHANNELS-1:0] sample_mask_q;
  logic [             31:0] sample_pattern_q;
  logic [             15:0] sample_cycle_q;
  logic [             15:0] logged_q;
  logic [             16:0] logged_plus_q;
  logic [             31:0] fails_q;
  logic [             31:0] overflows_q;
  logic                     fail_sticky_q;

  logic [SCAN_CHANNELS-1:0] fail_bits;
  logic                     fail_now;
  logic                     log_open;
  logic                     fail_push;
  logic                     fail_overflow;
  // A push always fits because the slot is held beforehand. The bound checker reads this.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ FAIL_COUNT_W-1:0] fifo_count;
  logic [ FAIL_ENTRY_W-1:0] fifo_in_data;
  logic [ FAIL_ENTRY_W-1:0] fifo_out_data;
  logic                     log_open_after_push;

  // Sample scan-out at the strobe edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= shifter_tile_shift_strobe && shifter_compare_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (shifter_tile_shift_strobe) begin
      sample_scan_out_q <= tile_scan_out;
      sample_expected_q <= shifter_compare_expected;
      sample_mask_q <= shifter_compare_mask;
      sample_pattern_q <= shifter_compare_pattern;
      sample_cycle_q <= shifter_compare_cycle;
    end
  end

  // Compare masked bits
  assign fail_bits = (sample_scan_out_q ^ sample_expected_q) & sample_mask_q;
  assign fail_now = sample_valid_q && (fail_bits != '0);
  assign log_open = (logged_q < regs_fail_limit);
  assign fail_push = fail_now && log_open;
  assign fail_overflow = fail_now && !log_open;

  // Hold the next slot while an entry might not fit. The entry of the slot
  // compared in this cycle is counted as already queued. The logged count plus
  // one is kept in a register of its own, so both outcomes of the limit compare
  // come from registers and the fail only picks one.
  assign log_open_after_push = (logged_plus_q < {1'b0, regs_fail_limit});
  assign compare_shifter_hold = fail_now ?
      (log_open_after_push && (fifo_count >= FAIL_COUNT_W'(FAIL_DEPTH - 1))) :
      (log_open && (fifo_count >= FAIL_COUNT_W'(FAIL_DEPTH)));
  assign compare_shifter_idle = !sample_valid_q && !shifter_tile_shift_strobe && (fifo_count == '0);

  // Fail queue
  assign fifo_in_data = {sample_pattern_q, sample_cycle_q, fail_bits};

  fz_fifo #(
      .WIDTH(FAIL_ENTRY_W),
      .DEPTH(FAIL_DEPTH)
  ) u_fail_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fail_push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(compare_resp_valid),
      .out_ready(resp_compare_pop),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  assign {compare_resp_pattern, compare_resp_cycle, compare_resp_bits} = fifo_out_data;

  // Stream counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logged_q <= '0;
      logged_plus_q <= 17'd1;
      fails_q <= '0;
      overflows_q <= '0;
      fail_sticky_q <= 1'b0;
    end else if (shifter_stream_setup) begin
      logged_q <= '0;
      logged_plus_q <= 17'd1;
      fails_q <= '0;
      overflows_q <= '0;
      fail_sticky_q <= 1'b0;
    end else begin
      if (fail_push) begin
        logged_q <= logged_plus_q[15:0];
        logged_plus_q <= logged_plus_q + 17'd1;
      end
      if (fail_now) begin
        fails_q <= fails_q + 32'd1;
        fail_sticky_q <= 1'b1;
      end
      if (fail_overflow) begin
        overflows_q <= overflows_q + 32'd1;
      end
    end
  end

  assign compare_fails = fails_q;
  assign compare_overflows = overflows_q;
  assign compare_fail_sticky = fail_sticky_q;

endmodule
