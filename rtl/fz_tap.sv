// Test access port

module fz_tap
  import fz_pkg::*;
#(
    parameter logic [31:0] IDCODE = TAP_IDCODE
) (
    // Test clock domain
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // Core clock domain
    input logic clk,
    input logic rst_n,

    // Injection words to the port bridge
    output logic              tap_bridge_valid,
    input  logic              bridge_tap_ready,
    output logic [FLIT_W-1:0] tap_bridge_data,
    output logic              tap_bridge_last,
    output logic              tap_bridge_abandon,

    // Register accesses to the register file
    output fz_reg_req_t tap_regs_req,
    input  fz_reg_rsp_t regs_tap_rsp
);

  // SKELETON: outputs held idle until the TAP is written
  logic unused;
  assign unused = ^{tck, trst_n, tms, tdi, clk, rst_n, bridge_tap_ready, regs_tap_rsp, IDCODE};
  assign tdo = 1'b0;
  assign tdo_en = 1'b0;
  assign tap_bridge_valid = 1'b0;
  assign tap_bridge_data = '0;
  assign tap_bridge_last = 1'b0;
  assign tap_bridge_abandon = 1'b0;
  assign tap_regs_req = '0;

endmodule
