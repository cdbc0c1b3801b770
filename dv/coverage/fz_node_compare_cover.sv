// Node compare cover points

module fz_node_compare_cover (
    input logic clk,
    input logic rst_n,
    input logic fail_overflow
);

  // Fail log overflow
  cover_fail_log_overflow: cover property (@(posedge clk) disable iff (!rst_n) fail_overflow);

endmodule

bind fz_node_compare fz_node_compare_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .fail_overflow(fail_overflow)
);
