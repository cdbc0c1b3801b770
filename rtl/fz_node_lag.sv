// Test node lag report

module fz_node_lag
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shifter events
    input logic shifter_stream_setup,
    input logic shifter_lag_enable,
    input logic shifter_slot_held,
    input logic shifter_packet_unpacked,

    // Response port
    output logic             lag_resp_request,
    output logic [LAG_W-1:0] lag_resp_estimate,
    input  logic             resp_lag_taken,
    input  logic [LAG_W-1:0] resp_lag_value
);

  localparam logic [LAG_W-1:0] LAG_MAX = '1;
  localparam logic [LAG_W-1:0] LAG_STEP = LAG_W'(32);

  // Registered shifter events
  logic             held_q;
  logic             unpacked_q;

  // Lag and held cycles per packet
  logic [LAG_W-1:0] lag_q;
  logic [LAG_W-1:0] packet_hold_q;
  logic [LAG_W-1:0] previous_hold_q;

  // Estimate update in the second cycle after a release
  logic             growth_valid_q;
  logic [LAG_W-1:0] growth_q;
  logic             release_seen_q;
  logic [LAG_W-1:0] estimate_q;

  // Report state
  logic [LAG_W-1:0] reported_q;
  logic             pending_q;

  logic [LAG_W-1:0] lag_d;
  logic [LAG_W-1:0] packet_hold_d;
  logic [  LAG_W:0] predicted;
  logic [LAG_W-1:0] candidate;
  logic [LAG_W-1:0] estimate_gain;
  logic             evaluate;
  logic             request;

  // Count held cycles, in the stream and in the packet being unpacked
  assign lag_d = (held_q && (lag_q != LAG_MAX)) ? lag_q + 1'b1 : lag_q;
  assign packet_hold_d = (held_q && (packet_hold_q != LAG_MAX)) ? packet_hold_q + 1'b1 :
                                                                   packet_hold_q;

  // Extend the lag by the smaller growth of the last two packets, else follow the lag
  assign predicted = {1'b0, lag_q} + {1'b0, growth_q};
  assign candidate = growth_valid_q ? (predicted[LAG_W] ? LAG_MAX : predicted[LAG_W-1:0]) : lag_q;

  // Request a report after a slot release or a large rise. The request waits while a report
  // is being taken, so it is always compared with the last value sent.
  assign estimate_gain = estimate_q - reported_q;
  assign evaluate = !resp_lag_taken;
  assign request = evaluate && (release_seen_q ? (estimate_gain != '0) : (estimate_gain >= LAG_STEP));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      unpacked_q <= 1'b0;
      lag_q <= '0;
      packet_hold_q <= '0;
      previous_hold_q <= '0;
      growth_valid_q <= 1'b0;
      growth_q <= '0;
      release_seen_q <= 1'b0;
      estimate_q <= '0;
      reported_q <= '0;
      pending_q <= 1'b0;
    end else if (shifter_stream_setup) begin
      held_q <= 1'b0;
      unpacked_q <= 1'b0;
      lag_q <= '0;
      packet_hold_q <= '0;
      previous_hold_q <= '0;
      growth_valid_q <= 1'b0;
      growth_q <= '0;
      release_seen_q <= 1'b0;
      estimate_q <= '0;
      reported_q <= '0;
      pending_q <= 1'b0;
    end else begin
      held_q <= shifter_slot_held;
      unpacked_q <= shifter_packet_unpacked;
      lag_q <= lag_d;

      // Close the packet's hold count at its release
      if (unpacked_q) begin
        packet_hold_q   <= '0;
        previous_hold_q <= packet_hold_d;
      end else begin
        packet_hold_q <= packet_hold_d;
      end

      // Take the smaller of the two in the next cycle
      growth_valid_q <= unpacked_q;
      if (unpacked_q) begin
        growth_q <= (packet_hold_d < previous_hold_q) ? packet_hold_d : previous_hold_q;
      end

      // Raise the estimate, never lower it
      if (candidate > estimate_q) begin
        estimate_q <= candidate;
      end
      if (growth_valid_q) begin
        release_seen_q <= 1'b1;
      end else if (evaluate) begin
        release_seen_q <= 1'b0;
      end

      if (resp_lag_taken) begin
        reported_q <= resp_lag_value;
      end
      pending_q <= shifter_lag_enable && ((pending_q && !resp_lag_taken) || request);
    end
  end

  assign lag_resp_request  = pending_q && shifter_lag_enable;
  assign lag_resp_estimate = estimate_q;

endmodule
