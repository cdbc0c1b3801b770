// Node compare cover points

module fz_node_compare_cover (
    input logic clk,
    input logic rst_n,
    input logic fail_overflow
);

  logic reset_done;

  // Count nothing before the first reset ends, because every flop starts from a random value
  initial reset_done = 1'b0;
  always @(posedge rst_n) begin
    if ($time > 0) begin
      reset_done <= 1'b1;
    end
  end

  // Fail log overflow
  cover_fail_log_overflow: cover property (@(posedge clk) disable iff (!rst_n || !reset_done) fail_overflow);

endmodule

bind fz_node_compare fz_node_compare_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .fail_overflow(fail_overflow)
);
