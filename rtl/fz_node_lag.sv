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

  logic [LAG_W-1:0] lag_q;
  logic [LAG_W-1:0] packet_hold_q;
  logic [LAG_W-1:0] previous_hold_q;
  logic [LAG_W-1:0] estimate_q;
  logic [LAG_W-1:0] reported_q;
  logic             pending_q;

  logic [LAG_W-1:0] lag_d;
  logic [LAG_W-1:0] packet_hold_d;
  logic [LAG_W-1:0] growth;
  logic [  LAG_W:0] predicted;
  logic [LAG_W-1:0] candidate;
  logic [LAG_W-1:0] estimate_d;
  logic [LAG_W-1:0] reported_d;
  logic [LAG_W-1:0] estimate_gain;
  logic             request;

  // Count held cycles, in the stream and in the packet being unpacked
  assign lag_d = (shifter_slot_held && (lag_q != LAG_MAX)) ? lag_q + 1'b1 : lag_q;
  assign packet_hold_d = (shifter_slot_held && (packet_hold_q != LAG_MAX)) ?
                         packet_hold_q + 1'b1 : packet_hold_q;

  // Extend the lag by the smaller growth of the last two packets
  assign growth = (packet_hold_d < previous_hold_q) ? packet_hold_d : previous_hold_q;
  assign predicted = {1'b0, lag_d} + {1'b0, growth};

  assign candidate = shifter_packet_unpacked ? (predicted[LAG_W] ? LAG_MAX : predicted[LAG_W-1:0]) :
                                               lag_d;
  assign estimate_d = (candidate > estimate_q) ? candidate : estimate_q;

  // Request a report at a slot release or after a large rise
  assign reported_d = resp_lag_taken ? resp_lag_value : reported_q;
  assign estimate_gain = estimate_d - reported_d;
  assign request = shifter_packet_unpacked ? (estimate_gain != '0) : (estimate_gain >= LAG_STEP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_q <= '0;
      packet_hold_q <= '0;
      previous_hold_q <= '0;
      estimate_q <= '0;
      reported_q <= '0;
      pending_q <= 1'b0;
    end else if (shifter_stream_setup) begin
      lag_q <= '0;
      packet_hold_q <= '0;
      previous_hold_q <= '0;
      estimate_q <= '0;
      reported_q <= '0;
      pending_q <= 1'b0;
    end else begin
      lag_q <= lag_d;
      estimate_q <= estimate_d;
      reported_q <= reported_d;
      pending_q <= shifter_lag_enable && ((pending_q && !resp_lag_taken) || request);
      if (shifter_packet_unpacked) begin
        packet_hold_q   <= '0;
        previous_hold_q <= packet_hold_d;
      end else begin
        packet_hold_q <= packet_hold_d;
      end
    end
  end

  assign lag_resp_request  = pending_q && shifter_lag_enable;
  assign lag_resp_estimate = estimate_q;

endmodule
