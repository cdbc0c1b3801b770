// TAP data registers

module fz_tap_dr
  import fz_pkg::*;
#(
    parameter logic [31:0] IDCODE = TAP_IDCODE
) (
    input logic tck,
    input logic tap_rst_n,
    input logic tdi,

    // State decode and instruction
    input logic                ctrl_dr_capture,
    input logic                ctrl_dr_shift,
    input logic                ctrl_dr_update,
    input logic [TAP_IR_W-1:0] ctrl_dr_instruction,

    output logic dr_tdo,

    // Register access
    input  fz_tap_access_capture_t access_dr_capture,
    output logic                   dr_access_start,
    output fz_tap_access_update_t  dr_access_update,

    // Packet injection
    input  fz_tap_inject_capture_t inject_dr_capture,
    output logic                   dr_inject_push,
    output fz_tap_inject_update_t  dr_inject_update
);

  typedef enum logic [1:0] {
    SELECT_BYPASS = 2'd0,
    SELECT_IDCODE = 2'd1,
    SELECT_ACCESS = 2'd2,
    SELECT_INJECT = 2'd3
  } dr_select_e;

  dr_select_e                    select;
  logic                          bypass_q;
  logic       [            31:0] idcode_q;
  logic       [TAP_ACCESS_W-1:0] access_q;
  logic       [TAP_INJECT_W-1:0] inject_q;

  // Decode the instruction, every unused code is BYPASS
  always_comb begin
    case (ctrl_dr_instruction)
      TAP_IR_IDCODE:     select = SELECT_IDCODE;
      TAP_IR_REG_ACCESS: select = SELECT_ACCESS;
      TAP_IR_INJECT:     select = SELECT_INJECT;
      default:           select = SELECT_BYPASS;
    endcase
  end

  // Capture and shift, least significant bit first
  always_ff @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      bypass_q <= 1'b0;
      idcode_q <= '0;
      access_q <= '0;
      inject_q <= '0;
    end else begin
      case (select)
        SELECT_IDCODE: begin
          if (ctrl_dr_capture) begin
            idcode_q <= IDCODE;
          end else if (ctrl_dr_shift) begin
            idcode_q <= {tdi, idcode_q[31:1]};
          end
        end
        SELECT_ACCESS: begin
          if (ctrl_dr_capture) begin
            access_q <= access_dr_capture;
          end else if (ctrl_dr_shift) begin
            access_q <= {tdi, access_q[TAP_ACCESS_W-1:1]};
          end
        end
        SELECT_INJECT: begin
          if (ctrl_dr_capture) begin
            inject_q <= inject_dr_capture;
          end else if (ctrl_dr_shift) begin
            inject_q <= {tdi, inject_q[TAP_INJECT_W-1:1]};
          end
        end
        default: begin
          if (ctrl_dr_capture) begin
            bypass_q <= 1'b0;
          end else if (ctrl_dr_shift) begin
            bypass_q <= tdi;
          end
        end
      endcase
    end
  end

  always_comb begin
    case (select)
      SELECT_IDCODE: dr_tdo = idcode_q[0];
      SELECT_ACCESS: dr_tdo = access_q[0];
      SELECT_INJECT: dr_tdo = inject_q[0];
      default:       dr_tdo = bypass_q;
    endcase
  end

  // Act on Update-DR
  assign dr_access_update = fz_tap_access_update_t'(access_q);
  assign dr_access_start  = ctrl_dr_update && (select == SELECT_ACCESS) && dr_access_update.start;
  assign dr_inject_update = fz_tap_inject_update_t'(inject_q);
  assign dr_inject_push   = ctrl_dr_update && (select == SELECT_INJECT) && dr_inject_update.push;

endmodule
