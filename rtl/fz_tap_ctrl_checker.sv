// TAP controller checker

`ifndef SYNTHESIS

// A checker reads only some fields of the ports it watches
/* verilator lint_off UNUSEDSIGNAL */

module fz_tap_ctrl_checker
  import fz_pkg::*;
(
    input logic                tck,
    input logic                tap_rst_n,
    input logic [         3:0] state_q,
    input logic [TAP_IR_W-1:0] ir_q,
    input logic                tdo,
    input logic                tdo_en
);

  localparam logic [3:0] TEST_LOGIC_RESET = 4'hf;
  localparam logic [3:0] SHIFT_DR = 4'h2;
  localparam logic [3:0] SHIFT_IR = 4'ha;


  // Skip the first tck edge. The TAP reset's retiming flop keeps its start value
  // until that edge when trst_n is low from the start. Testbench code, so the start
  // value is declared.
  logic tck_started_q = 1'b0;

  always @(posedge tck) begin
    tck_started_q <= 1'b1;
  end

  // tdo is driven only in the two shift states and is low elsewhere
  a_tdo_en_shift :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q)
    tdo_en == ((state_q == SHIFT_DR) || (state_q == SHIFT_IR)));
  a_tdo_quiet :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q) !tdo_en |-> !tdo);

  // Test-Logic-Reset holds IDCODE
  a_reset_idcode :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q)
    (state_q == TEST_LOGIC_RESET) |-> (ir_q == TAP_IR_IDCODE));

endmodule

bind fz_tap_ctrl fz_tap_ctrl_checker u_checker (
    .tck      (tck),
    .tap_rst_n(tap_rst_n),
    .state_q  (state_q),
    .ir_q     (ir_q),
    .tdo      (tdo),
    .tdo_en   (tdo_en)
);

/* verilator lint_on UNUSEDSIGNAL */

`endif
