// Node capture cover points

module fz_node_capture_cover (
    input logic clk,
    input logic rst_n,
    input logic timeout_now
);

  // Capture timeout
  cover_capture_timeout: cover property (@(posedge clk) disable iff (!rst_n) timeout_now);

endmodule

bind fz_node_capture fz_node_capture_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .timeout_now(timeout_now)
);
