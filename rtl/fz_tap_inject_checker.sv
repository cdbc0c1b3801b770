// TAP injection path checker

`ifndef SYNTHESIS

// A checker reads only some fields of the ports it watches
/* verilator lint_off UNUSEDSIGNAL */

module fz_tap_inject_checker
  import fz_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(TAP_FIFO_WORDS) + 1
) (
    input logic                  tck,
    input logic                  tap_rst_n,
    input logic                  fifo_tck_rst_n,
    input logic                  core_ready_tck,
    input logic                  dr_inject_push,
    input logic                  word_push,
    input logic                  word_drop,
    input logic                  abandon_push,
    input logic                  fifo_push,
    input logic                  fifo_room,
    input logic [   COUNT_W-1:0] free_words,
    input logic                  open_q,
    input logic                  discarding_q,
    input logic                  abandon_pending_q,
    input logic [TAP_DROP_W-1:0] dropped_q,
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tap_ready_clk,
    input logic                  fifo_valid,
    input logic                  fifo_pop,
    input logic                  out_valid_q,
    input logic                  bridge_open_q,
    input logic                  tap_bridge_valid,
    input logic                  bridge_tap_ready,
    input logic [    FLIT_W-1:0] tap_bridge_data,
    input logic                  tap_bridge_last,
    input logic                  tap_bridge_abandon
);

  // The FIFO's write side opens on the third edge after a reset
  logic [2:0] live_q;

  always_ff @(posedge tck or negedge fifo_tck_rst_n) begin
    if (!fifo_tck_rst_n) begin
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

  // Free space agrees with the FIFO and never exceeds it
  a_free_range :
  assert property (@(posedge tck) disable iff (!fifo_tck_rst_n || !tck_started_q)
    free_words <= COUNT_W'(TAP_FIFO_WORDS));
  a_free_matches_fifo :
  assert property (@(posedge tck) disable iff (!fifo_tck_rst_n || !tck_started_q)
    live_q[2] && core_ready_tck && (free_words != '0) |-> fifo_room);
  a_push_room :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q)
    fifo_push |-> fifo_room && (free_words != '0) && core_ready_tck);
  a_one_push :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q) !(word_push && abandon_push));

  // Every word shifted is either pushed or counted as dropped
  a_word_fate :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q)
    dr_inject_push |-> (word_push != word_drop));
  a_drop_counted :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q)
    word_drop && (dropped_q != '1) |=> dropped_q == $past(
      dropped_q
  ) + 1'b1);
  a_pending_closed :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q) abandon_pending_q |-> !open_q);
  a_discard_closed :
  assert property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q) discarding_q |-> !open_q);

  // Bridge side: a word holds until taken, an abandon is one lone cycle
  a_bridge_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tap_bridge_valid && !bridge_tap_ready |=> tap_bridge_valid && $stable(
      tap_bridge_data
  ) && $stable(
      tap_bridge_last
  ));
  a_abandon_alone :
  assert property (@(posedge clk) disable iff (!rst_n) tap_bridge_abandon |-> !tap_bridge_valid);
  a_abandon_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tap_bridge_abandon |=> !tap_bridge_abandon);
  a_abandon_open :
  assert property (@(posedge clk) disable iff (!rst_n) tap_bridge_abandon |-> $past(
      bridge_open_q
  ) && !bridge_open_q);
  a_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_pop |-> fifo_valid && !out_valid_q && tap_ready_clk);

  drop_seen :
  cover property (@(posedge tck) disable iff (!tap_rst_n || !tck_started_q) word_drop);
  abandon_seen :
  cover property (@(posedge clk) disable iff (!rst_n) tap_bridge_abandon);

endmodule

bind fz_tap_inject fz_tap_inject_checker u_checker (
    .tck               (tck),
    .tap_rst_n         (tap_rst_n),
    .fifo_tck_rst_n    (fifo_tck_rst_n),
    .core_ready_tck    (core_ready_tck),
    .dr_inject_push    (dr_inject_push),
    .word_push         (word_push),
    .word_drop         (word_drop),
    .abandon_push      (abandon_push),
    .fifo_push         (fifo_push),
    .fifo_room         (fifo_room),
    .free_words        (free_words),
    .open_q            (open_q),
    .discarding_q      (discarding_q),
    .abandon_pending_q (abandon_pending_q),
    .dropped_q         (dropped_q),
    .clk               (clk),
    .rst_n             (rst_n),
    .tap_ready_clk     (tap_ready_clk),
    .fifo_valid        (fifo_valid),
    .fifo_pop          (fifo_pop),
    .out_valid_q       (out_valid_q),
    .bridge_open_q     (bridge_open_q),
    .tap_bridge_valid  (tap_bridge_valid),
    .bridge_tap_ready  (bridge_tap_ready),
    .tap_bridge_data   (tap_bridge_data),
    .tap_bridge_last   (tap_bridge_last),
    .tap_bridge_abandon(tap_bridge_abandon)
);

/* verilator lint_on UNUSEDSIGNAL */

`endif
