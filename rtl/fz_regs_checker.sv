// Register file checker

`ifndef SYNTHESIS

// A checker reads only some fields of the ports it watches
/* verilator lint_off UNUSEDSIGNAL */

module fz_regs_checker
  import fz_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic        [APB_ADDR_W-1:0] paddr,
    input logic        [          31:0] pwdata,
    input logic        [           3:0] pstrb,
    input logic                         pready,
    input logic                         pslverr,
    input fz_reg_req_t                  tap_regs_req,
    input fz_reg_rsp_t                  regs_tap_rsp,
    input fz_reg_req_t                  regs_gov_req,
    input fz_reg_rsp_t                  gov_regs_rsp,
    input fz_reg_req_t                  regs_stream_req,
    input fz_reg_rsp_t                  stream_regs_rsp,
    input fz_reg_req_t                  regs_repair_req,
    input fz_reg_rsp_t                  repair_regs_rsp,
    input logic        [          31:0] write_select
);

  // APB4 requester rules
  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pready |=> psel && $stable(
      pwrite
  ) && $stable(
      paddr
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // APB4 completer rules
  // Skip the first clock edge: a start with the reset already low gives the flops
  // no reset event before it. Testbench code, so the start value is declared.
  logic started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_pready_reset :
  assert property (@(posedge clk) !rst_n && started_q |-> !pready);
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  a_pslverr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // At most one local register is written in a cycle
  a_write_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_select));

  // TAP access handshake
  a_tap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tap_regs_req.valid && !regs_tap_rsp.ready |=> tap_regs_req.valid && $stable(
      tap_regs_req
  ));
  a_tap_ready :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tap_rsp.ready |-> tap_regs_req.valid);
  a_tap_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tap_rsp.ready |=> !regs_tap_rsp.ready);

  // Window requests are held until ready and go out one at a time
  a_gov_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_gov_req.valid && !gov_regs_rsp.ready |=> regs_gov_req.valid && $stable(
      regs_gov_req
  ));
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_stream_req.valid && !stream_regs_rsp.ready |=>
      regs_stream_req.valid && $stable(
      regs_stream_req
  ));
  a_repair_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_repair_req.valid && !repair_regs_rsp.ready |=>
      regs_repair_req.valid && $stable(
      regs_repair_req
  ));
  a_window_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {regs_gov_req.valid, regs_stream_req.valid, regs_repair_req.valid}
  ));
  a_window_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    (regs_gov_req.valid && gov_regs_rsp.ready) ||
    (regs_stream_req.valid && stream_regs_rsp.ready) ||
    (regs_repair_req.valid && repair_regs_rsp.ready) |=>
      !(regs_gov_req.valid || regs_stream_req.valid || regs_repair_req.valid));

endmodule

bind fz_regs fz_regs_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pready         (pready),
    .pslverr        (pslverr),
    .tap_regs_req   (tap_regs_req),
    .regs_tap_rsp   (regs_tap_rsp),
    .regs_gov_req   (regs_gov_req),
    .gov_regs_rsp   (gov_regs_rsp),
    .regs_stream_req(regs_stream_req),
    .stream_regs_rsp(stream_regs_rsp),
    .regs_repair_req(regs_repair_req),
    .repair_regs_rsp(repair_regs_rsp),
    .write_select   (32'(write_select_q))
);

/* verilator lint_on UNUSEDSIGNAL */

`endif
