// Governor cover points

module fz_governor_cover (
    input logic clk,
    input logic rst_n,
    input logic timeout_valid
);

  // Completion timeout
  cover_completion_timeout: cover property (@(posedge clk) disable iff (!rst_n) timeout_valid);

endmodule

bind fz_governor fz_governor_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .timeout_valid(timeout_valid)
);
