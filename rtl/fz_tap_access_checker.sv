// TAP register access checker

`ifndef SYNTHESIS

// A checker reads only some fields of the ports it watches
/* verilator lint_off UNUSEDSIGNAL */

module fz_tap_access_checker
  import fz_pkg::*;
(
    input logic        tck,
    input logic        tap_rst_n,
    input logic        core_ready_tck,
    input logic        busy_q,
    input logic        accept,
    input logic        request_push,
    input logic        request_room,
    input logic        response_valid,
    input logic        clk,
    input logic        rst_n,
    input logic        tap_ready_clk,
    input logic        request_valid,
    input logic        request_pop,
    input logic        pending_q,
    input logic        orphan_q,
    input fz_reg_req_t tap_regs_req,
    input fz_reg_rsp_t regs_tap_rsp,
    input logic        response_room
);

  // The FIFO's write side opens on the third edge after a reset
  logic [2:0] live_q;

  always_ff @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[1:0], 1'b1};
    end
  end


  // Skip the first tck edge. The TAP reset's retiming flop keeps its start value
  // until that edge when trst_n is low from the start. Testbench code, so the start
  // value is declared.
  logic tck_started_q = 1'b0;

  always @(posedge tck) begin
    tck_started_q <= 1'b1;
  end

  // One access at a time from the test clock side
  a_push_idle :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q) request_push |-> !busy_q && request_room);
  a_busy_holds :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q)
    busy_q && core_ready_tck && !response_valid |=> busy_q);
  a_response_expected :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q) response_valid |-> busy_q);
  // Room is missing only when a core reset has begun and is about to be seen
  a_idle_room :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q)
    live_q[2] && !busy_q && core_ready_tck && !request_room |-> ##[1:2] !core_ready_tck);

  // Register port: the request holds until ready, then drops
  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tap_regs_req.valid && !regs_tap_rsp.ready |=> tap_regs_req.valid && $stable(
      tap_regs_req.write
  ) && $stable(
      tap_regs_req.addr
  ) && $stable(
      tap_regs_req.wdata
  ));
  a_request_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    tap_regs_req.valid && regs_tap_rsp.ready |=> !tap_regs_req.valid);
  a_ready_requested :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tap_rsp.ready |-> tap_regs_req.valid);
  a_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) request_pop |-> !pending_q && tap_ready_clk);
  a_valid_pending :
  assert property (@(posedge clk) disable iff (!rst_n) tap_regs_req.valid == pending_q);

  // An answer for a live TAP always finds room
  a_response_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_q && regs_tap_rsp.ready && !orphan_q && tap_ready_clk |-> response_room);

  orphan_seen :
  cover property (@(posedge clk) disable iff (!rst_n) pending_q && regs_tap_rsp.ready && orphan_q);
  error_in_reset_seen :
  cover property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q) accept && !core_ready_tck);

endmodule

bind fz_tap_access fz_tap_access_checker u_checker (
    .tck           (tck),
    .tap_rst_n     (tap_rst_n),
    .core_ready_tck(core_ready_tck),
    .busy_q        (busy_q),
    .accept        (accept),
    .request_push  (request_push),
    .request_room  (request_room),
    .response_valid(response_valid),
    .clk           (clk),
    .rst_n         (rst_n),
    .tap_ready_clk (tap_ready_clk),
    .request_valid (request_valid),
    .request_pop   (request_pop),
    .pending_q     (pending_q),
    .orphan_q      (orphan_q),
    .tap_regs_req  (tap_regs_req),
    .regs_tap_rsp  (regs_tap_rsp),
    .response_room (response_room)
);

/* verilator lint_on UNUSEDSIGNAL */

`endif
