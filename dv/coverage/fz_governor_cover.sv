// Governor cover points

module fz_governor_cover (
    input logic clk,
    input logic rst_n,
    input logic timeout_valid
);

  logic reset_done;

  // Count nothing before the first reset ends, because every flop starts from a random value
  initial reset_done = 1'b0;
  always @(posedge rst_n) begin
    if ($time > 0) begin
      reset_done <= 1'b1;
    end
  end

  // Completion timeout
  cover_completion_timeout: cover property (@(posedge clk) disable iff (!rst_n || !reset_done) timeout_valid);

endmodule

bind fz_governor fz_governor_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .timeout_valid(timeout_valid)
);
