// Node capture cover points

module fz_node_capture_cover (
    input logic clk,
    input logic rst_n,
    input logic timeout_now
);

  logic reset_done;

  // Count nothing before the first reset ends, because every flop starts from a random value
  initial reset_done = 1'b0;
  always @(posedge rst_n) begin
    if ($time > 0) begin
      reset_done <= 1'b1;
    end
  end

  // Capture timeout
  cover_capture_timeout: cover property (@(posedge clk) disable iff (!rst_n || !reset_done) timeout_now);

endmodule

bind fz_node_capture fz_node_capture_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .timeout_now(timeout_now)
);
