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

    // Core clock domain, with the core reset retimed (rst_n) and as it enters
    // the block (block_rst_n)
    input logic clk,
    input logic rst_n,
    input logic block_rst_n,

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

  logic                                  rst_tck_n;
  logic                                  core_alive_tck;
  logic                                  core_ready_tck;
  logic                                  tap_alive_clk;
  logic                                  tap_ready_clk;

  logic                                  dr_tdo;
  logic                                  ctrl_dr_capture;
  logic                                  ctrl_dr_shift;
  logic                                  ctrl_dr_update;
  logic                   [TAP_IR_W-1:0] ctrl_dr_instruction;

  fz_tap_access_capture_t                access_dr_capture;
  logic                                  dr_access_start;
  fz_tap_access_update_t                 dr_access_update;
  fz_tap_inject_capture_t                inject_dr_capture;
  logic                                  dr_inject_push;
  fz_tap_inject_update_t                 dr_inject_update;

  // Retime the core reset a second time for the flops of the test clock, so
  // that no core reset net reaches the flops of both clocks. The copy releases
  // in the same cycle as the block's own retiming flop.
  fz_reset_sync #(
      .STAGES(BLOCK_RESET_STAGES)
  ) u_core_reset_retime (
      .clk        (clk),
      .async_rst_n(block_rst_n),
      .sync_rst_n (rst_tck_n)
  );

  // Tell each side whether the other is out of reset. The reset synchronizer
  // stretches a short reset so that the other clock sees it.
  fz_reset_sync u_core_alive_sync (
      .clk        (tck),
      .async_rst_n(rst_tck_n),
      .sync_rst_n (core_alive_tck)
  );

  fz_sync u_core_ready_sync (
      .clk     (tck),
      .rst_n   (trst_n),
      .async_in(core_alive_tck),
      .sync_out(core_ready_tck)
  );

  fz_reset_sync u_tap_alive_sync (
      .clk        (clk),
      .async_rst_n(trst_n),
      .sync_rst_n (tap_alive_clk)
  );

  fz_sync u_tap_ready_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(tap_alive_clk),
      .sync_out(tap_ready_clk)
  );

  // State machine and instruction register
  fz_tap_ctrl u_ctrl (
      .tck                (tck),
      .tap_rst_n          (trst_n),
      .tms                (tms),
      .tdi                (tdi),
      .dr_tdo             (dr_tdo),
      .tdo                (tdo),
      .tdo_en             (tdo_en),
      .ctrl_dr_capture    (ctrl_dr_capture),
      .ctrl_dr_shift      (ctrl_dr_shift),
      .ctrl_dr_update     (ctrl_dr_update),
      .ctrl_dr_instruction(ctrl_dr_instruction)
  );

  // Data registers
  fz_tap_dr #(
      .IDCODE(IDCODE)
  ) u_dr (
      .tck                (tck),
      .tap_rst_n          (trst_n),
      .tdi                (tdi),
      .ctrl_dr_capture    (ctrl_dr_capture),
      .ctrl_dr_shift      (ctrl_dr_shift),
      .ctrl_dr_update     (ctrl_dr_update),
      .ctrl_dr_instruction(ctrl_dr_instruction),
      .dr_tdo             (dr_tdo),
      .access_dr_capture  (access_dr_capture),
      .dr_access_start    (dr_access_start),
      .dr_access_update   (dr_access_update),
      .inject_dr_capture  (inject_dr_capture),
      .dr_inject_push     (dr_inject_push),
      .dr_inject_update   (dr_inject_update)
  );

  // Register access crossing
  fz_tap_access u_access (
      .tck              (tck),
      .tap_rst_n        (trst_n),
      .rst_tck_n        (rst_tck_n),
      .core_ready_tck   (core_ready_tck),
      .dr_access_start  (dr_access_start),
      .dr_access_update (dr_access_update),
      .access_dr_capture(access_dr_capture),
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_ready_clk    (tap_ready_clk),
      .tap_regs_req     (tap_regs_req),
      .regs_tap_rsp     (regs_tap_rsp)
  );

  // Packet injection
  fz_tap_inject u_inject (
      .tck               (tck),
      .tap_rst_n         (trst_n),
      .rst_tck_n         (rst_tck_n),
      .core_ready_tck    (core_ready_tck),
      .dr_inject_push    (dr_inject_push),
      .dr_inject_update  (dr_inject_update),
      .inject_dr_capture (inject_dr_capture),
      .clk               (clk),
      .rst_n             (rst_n),
      .tap_ready_clk     (tap_ready_clk),
      .tap_bridge_valid  (tap_bridge_valid),
      .bridge_tap_ready  (bridge_tap_ready),
      .tap_bridge_data   (tap_bridge_data),
      .tap_bridge_last   (tap_bridge_last),
      .tap_bridge_abandon(tap_bridge_abandon)
  );

endmodule
