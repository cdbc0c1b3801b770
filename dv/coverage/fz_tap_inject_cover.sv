// TAP injection cover points

module fz_tap_inject_cover (
    input logic tap_rst_n,
    input logic open_q
);

  logic reset_done;

  // Count nothing before the first reset ends, because every flop starts from a random value
  initial reset_done = 1'b0;
  always @(posedge tap_rst_n) begin
    if ($time > 0) begin
      reset_done <= 1'b1;
    end
  end

  // TAP reset inside an injected packet
  cover_reset_tap_inject_packet: cover property (@(negedge tap_rst_n) reset_done && open_q);

endmodule

bind fz_tap_inject fz_tap_inject_cover u_cover (
    .tap_rst_n(tap_rst_n),
    .open_q   (open_q)
);
