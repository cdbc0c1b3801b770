// Test node capture handshake

module fz_node_capture (
    input logic clk,
    input logic rst_n,

    // Window from the shifter
    input logic shifter_window_active,
    input logic shifter_window_active_next,
    input logic shifter_stream_setup,

    // Settings
    input logic [15:0] regs_capture_timeout,
    input logic        phase_capture_match_next,

    // Clock controller handshake
    input  logic tile_capture_ack_sync,
    output logic capture_tile_req,

    output logic capture_shifter_error
);

  logic        req_q;
  logic        acked_q;
  logic        timed_out_q;
  logic        unanswered_q;
  logic [15:0] req_cycles_q;

  logic        ack_seen;
  logic        timeout_now;
  logic        window_end;
  logic        window_end_error;
  logic        acked_d;
  logic        timed_out_d;
  logic        req_d;
  logic        drop_unanswered;

  // Acknowledge and timeout in this cycle
  assign ack_seen = shifter_window_active && req_q && tile_capture_ack_sync;
  assign timeout_now = shifter_window_active && req_q && !tile_capture_ack_sync &&
                       (regs_capture_timeout != '0) &&
                       (req_cycles_q == regs_capture_timeout - 16'd1);

  // A window that closes without an acknowledge is one error, unless it already timed out
  assign window_end = shifter_window_active && !shifter_window_active_next;
  assign window_end_error = window_end && !acked_q && !ack_seen && !timed_out_q && !timeout_now;

  assign capture_shifter_error = timeout_now || window_end_error;

  // A request dropped without an acknowledge leaves the clock controller's handshake
  // open. No request rises until its late acknowledge has been seen, so that
  // acknowledge is never taken for a later window's request.
  assign drop_unanswered = req_q && !ack_seen && (timeout_now || window_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unanswered_q <= 1'b0;
    end else if (shifter_stream_setup) begin
      unanswered_q <= 1'b0;
    end else if (drop_unanswered) begin
      unanswered_q <= 1'b1;
    end else if (tile_capture_ack_sync && !req_q) begin
      unanswered_q <= 1'b0;
    end
  end

  // Request at the global phase of the offset, until acknowledged, timed out or the
  // window ends. It rises only while the synchronized acknowledge is low.
  assign acked_d = shifter_window_active_next && (acked_q || ack_seen);
  assign timed_out_d = shifter_window_active_next && (timed_out_q || timeout_now);
  assign req_d = shifter_window_active_next && !acked_d && !timed_out_d &&
                 (req_q || (phase_capture_match_next && !tile_capture_ack_sync && !unanswered_q));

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

  assign capture_tile_req = req_q;

endmodule
