// Test node capture handshake

module fz_node_capture (
    input logic clk,
    input logic rst_n,

    // Window from the shifter
    input logic shifter_window_active,
    input logic shifter_window_active_next,

    // Settings
    input logic [15:0] regs_capture_timeout,
    input logic [15:0] regs_capture_timeout_last,
    input logic        phase_capture_match_next,

    // Clock controller handshake
    input  logic tile_capture_ack_sync,
    output logic capture_tile_req,

    output logic capture_shifter_error,
    output logic capture_shifter_release_error,
    output logic capture_shifter_open,
    output logic capture_busy
);

  logic        req_q;
  logic        acked_q;
  logic        timed_out_q;
  logic        open_q;
  logic        ack_high_q;
  logic [15:0] req_cycles_q;
  logic [15:0] open_cycles_q;

  logic        timeout_set;
  logic        ack_seen;
  logic        timeout_now;
  logic        window_end;
  logic        window_end_error;
  logic        complete_now;
  logic        release_now;
  logic        closed;
  logic        acked_d;
  logic        timed_out_d;
  logic        req_d;
  logic        req_rise;

  // Acknowledge and timeout in this cycle
  assign timeout_set = (regs_capture_timeout != '0);
  assign ack_seen = shifter_window_active && req_q && tile_capture_ack_sync;
  assign timeout_now = shifter_window_active && req_q && !tile_capture_ack_sync && timeout_set &&
                       (req_cycles_q == regs_capture_timeout_last);

  // A window that closes without an acknowledge is one error, unless it already timed out
  assign window_end = shifter_window_active && !shifter_window_active_next;
  assign window_end_error = window_end && !acked_q && !ack_seen && !timed_out_q && !timeout_now;

  // Complete the handshake once the acknowledge has been high and is low again
  // with the request low. Release it T cycles after the request fell otherwise.
  assign complete_now = open_q && !req_q && ack_high_q && !tile_capture_ack_sync;
  assign release_now = open_q && !req_q && !complete_now && timeout_set &&
                       (open_cycles_q >= regs_capture_timeout_last);
  assign closed = !open_q || complete_now || release_now;

  assign capture_shifter_error = timeout_now || window_end_error;
  assign capture_shifter_release_error = release_now;

  // Request at the global phase of the offset, until acknowledged, timed out or the
  // window ends. It rises only with the previous handshake closed and the
  // synchronized acknowledge low.
  assign acked_d = shifter_window_active_next && (acked_q || ack_seen);
  assign timed_out_d = shifter_window_active_next && (timed_out_q || timeout_now);
  assign req_d = shifter_window_active_next && !acked_d && !timed_out_d &&
                 (req_q || (phase_capture_match_next && !tile_capture_ack_sync && closed));
  assign req_rise = req_d && !req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= 1'b0;
      acked_q <= 1'b0;
      timed_out_q <= 1'b0;
      req_cycles_q <= '0;
    end else begin
      req_q <= req_d;
      acked_q <= acked_d;
      timed_out_q <= timed_out_d;
      req_cycles_q <= (req_d && req_q) ? req_cycles_q + 16'd1 : '0;
    end
  end

  // Track the open handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      ack_high_q <= 1'b0;
      open_cycles_q <= '0;
    end else if (req_rise) begin
      open_q <= 1'b1;
      ack_high_q <= 1'b0;
      open_cycles_q <= '0;
    end else if (complete_now || release_now) begin
      open_q <= 1'b0;
      ack_high_q <= 1'b0;
      open_cycles_q <= '0;
    end else if (open_q) begin
      ack_high_q <= ack_high_q || tile_capture_ack_sync;
      if (!req_q && (open_cycles_q != '1)) begin
        open_cycles_q <= open_cycles_q + 16'd1;
      end
    end
  end

  assign capture_tile_req = req_q;
  assign capture_shifter_open = open_q && !req_q && timeout_set;

  // Keep the node clock running while a handshake is open, so that a late
  // acknowledge is seen even when nothing else is going on
  assign capture_busy = open_q;

endmodule
