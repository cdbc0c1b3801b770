// TAP state machine and instruction register

module fz_tap_ctrl
  import fz_pkg::*;
(
    input logic tck,
    input logic tap_rst_n,
    input logic tms,
    input logic tdi,

    // Serial output of the selected data register
    input logic dr_tdo,

    output logic tdo,
    output logic tdo_en,

    // State decode for the data registers
    output logic                ctrl_dr_capture,
    output logic                ctrl_dr_shift,
    output logic                ctrl_dr_update,
    output logic [TAP_IR_W-1:0] ctrl_dr_instruction
);

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET = 4'hf,
    RUN_TEST_IDLE    = 4'hc,
    SELECT_DR_SCAN   = 4'h7,
    CAPTURE_DR       = 4'h6,
    SHIFT_DR         = 4'h2,
    EXIT1_DR         = 4'h1,
    PAUSE_DR         = 4'h3,
    EXIT2_DR         = 4'h0,
    UPDATE_DR        = 4'h5,
    SELECT_IR_SCAN   = 4'h4,
    CAPTURE_IR       = 4'he,
    SHIFT_IR         = 4'ha,
    EXIT1_IR         = 4'h9,
    PAUSE_IR         = 4'hb,
    EXIT2_IR         = 4'h8,
    UPDATE_IR        = 4'hd
  } tap_state_e;

  localparam logic [TAP_IR_W-1:0] IR_CAPTURE = 4'b0001;

  tap_state_e                state_q;
  tap_state_e                state_next;
  logic       [TAP_IR_W-1:0] ir_shift_q;
  logic       [TAP_IR_W-1:0] ir_q;
  logic                      tdo_q;
  logic                      tdo_en_q;
  logic                      tdo_next;

  // Step the controller on tms
  always_comb begin
    case (state_q)
      TEST_LOGIC_RESET: state_next = tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   state_next = tms ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       state_next = tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_next = tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_next = tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_next = tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_next = tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   state_next = tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_next = tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_next = tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_next = tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_next = tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_next = tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      default:          state_next = TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      state_q <= TEST_LOGIC_RESET;
    end else begin
      state_q <= state_next;
    end
  end

  // Capture, shift and update the instruction
  always_ff @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      ir_shift_q <= '0;
      ir_q <= TAP_IR_IDCODE;
    end else begin
      if (state_q == CAPTURE_IR) begin
        ir_shift_q <= IR_CAPTURE;
      end else if (state_q == SHIFT_IR) begin
        ir_shift_q <= {tdi, ir_shift_q[TAP_IR_W-1:1]};
      end
      if (state_next == TEST_LOGIC_RESET) begin
        ir_q <= TAP_IR_IDCODE;
      end else if (state_q == UPDATE_IR) begin
        ir_q <= ir_shift_q;
      end
    end
  end

  assign ctrl_dr_capture = (state_q == CAPTURE_DR);
  assign ctrl_dr_shift = (state_q == SHIFT_DR);
  assign ctrl_dr_update = (state_q == UPDATE_DR);
  assign ctrl_dr_instruction = ir_q;

  // Drive tdo from the falling edge
  assign tdo_next = (state_q == SHIFT_IR) ? ir_shift_q[0] : dr_tdo;

  always_ff @(negedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tdo_q <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_en_q <= (state_q == SHIFT_IR) || (state_q == SHIFT_DR);
      if ((state_q == SHIFT_IR) || (state_q == SHIFT_DR)) begin
        tdo_q <= tdo_next;
      end else begin
        tdo_q <= 1'b0;
      end
    end
  end

  // Hold both outputs low while the reset is low. A reset that is low from the
  // start of simulation gives the output flops no edge, and they would show their
  // start values until the first falling edge of tck.
  assign tdo = tdo_q && tap_rst_n;
  assign tdo_en = tdo_en_q && tap_rst_n;

endmodule
