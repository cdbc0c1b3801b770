// Node shifter cover points

module fz_node_shifter_cover
  import fz_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       setup_apply,
    input logic       setup_scan,
    input logic [4:0] divisor_clamped,
    input fz_format_e setup_format,
    input logic       slot_lost,
    input logic       slot_hold
);

  logic reset_done;

  // Count nothing before the first reset ends, because every flop starts from a random value
  initial reset_done = 1'b0;
  always @(posedge rst_n) begin
    if ($time > 0) begin
      reset_done <= 1'b1;
    end
  end

  logic scan_setup;

  assign scan_setup = setup_apply && setup_scan;

  // Divisors of scan streams
  cover_divisor_2: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd2);
  cover_divisor_3: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd3);
  cover_divisor_4: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd4);
  cover_divisor_5: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd5);
  cover_divisor_6: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd6);
  cover_divisor_7: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd7);
  cover_divisor_8: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd8);
  cover_divisor_9: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd9);
  cover_divisor_10: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd10);
  cover_divisor_11: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd11);
  cover_divisor_12: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd12);
  cover_divisor_13: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd13);
  cover_divisor_14: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd14);
  cover_divisor_15: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd15);
  cover_divisor_16: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && divisor_clamped == 5'd16);

  // Record formats
  cover_format_compare: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && setup_format == FORMAT_COMPARE);
  cover_format_load_only: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    scan_setup && setup_format == FORMAT_LOAD_ONLY);

  // Slots lost and held
  cover_lost_strobe: cover property (@(posedge clk) disable iff (!rst_n || !reset_done) slot_lost);
  cover_fail_queue_hold: cover property (@(posedge clk) disable iff (!rst_n || !reset_done) slot_hold);

endmodule

bind fz_node_shifter fz_node_shifter_cover u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .setup_apply    (setup_apply),
    .setup_scan     (setup_scan),
    .divisor_clamped(divisor_clamped),
    .setup_format   (order_word0.format),
    .slot_lost      (slot_lost),
    .slot_hold      (slot_hold)
);
