// TAP injection cover points

module fz_tap_inject_cover (
    input logic tap_rst_n,
    input logic open_q
);

  // TAP reset inside an injected packet
  cover_reset_tap_inject_packet: cover property (@(negedge tap_rst_n) open_q);

endmodule

bind fz_tap_inject fz_tap_inject_cover u_cover (
    .tap_rst_n(tap_rst_n),
    .open_q   (open_q)
);
