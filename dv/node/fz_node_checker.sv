// Test node checker

module fz_node_checker
  import fz_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         node_hub_ready,
    input fz_flit_t     node_hub_flit,
    input logic         hub_node_ready,
    input fz_tile_ctl_t node_tile_ctl,
    input logic         clock_enable,
    input logic         capture_ack_sync,
    input logic [ 15:0] capture_offset,
    input logic [  3:0] capture_period,
    input logic [ 15:0] capture_timeout,

    // Ingress
    input logic accept_enable,
    input logic in_packet,
    input logic order_push,
    input logic order_push_ready,

    // Shifter
    input logic        slot_strobe,
    input logic        slot_lost,
    input logic        slot_hold,
    input logic        record_available,
    input logic        order_valid,
    input logic        end_latched,
    input logic        abort_behind,
    input logic        stream_setup,
    input logic        window_active,
    input logic        window_start,
    input logic        window_last,
    input logic        stream_finish,
    input logic [31:0] shift_slots,
    input logic [31:0] lost_strobes,

    // Pause, quiet streams and MBIST hooks
    input logic stream_paused,
    input logic stream_quiet,
    input logic harvested,
    input logic done_request,
    input logic paused_request,
    input logic mbist_start,
    input logic mbist_pause,
    input logic mbist_resume,
    input logic mbist_abort,
    input logic stream_active,
    input logic readback_done,

    // Capture and compare
    input logic timeout_now,
    input logic fail_push,
    input logic fail_fifo_ready
);

  logic        out_of_reset_q;
  logic [15:0] global_cycle_q;
  logic [15:0] phase_mask;
  logic        handshake_open_q;
  logic        handshake_ack_q;
  logic [15:0] handshake_low_q;
  logic        handshake_closing;
  logic        chain_frozen_q;

  // Skip the first edge after reset for the past-value checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Count cycles from reset release, apart from the node's own counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_cycle_q <= '0;
    end else begin
      global_cycle_q <= global_cycle_q + 16'd1;
    end
  end

  assign phase_mask = 16'((32'd1 << capture_period) - 32'd1);

  // Reset holds the port closed
  assert property (@(posedge clk) !accept_enable |-> !node_hub_ready)
  else $error("node ready while in reset");

  // Skip the first clock edge: a start with the reset already low gives the flops
  // no reset event before it. Testbench code, so the start value is declared.
  logic started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  assert property (@(posedge clk) !rst_n && started_q |-> !node_tile_ctl.shift_strobe && !node_tile_ctl.capture_req &&
                   !node_tile_ctl.repair_shift && !node_hub_flit.valid)
  else $error("node output active in reset");

  // Ingress
  assert property (@(posedge clk) disable iff (!rst_n) in_packet |-> node_hub_ready)
  else $error("ready dropped inside a packet");

  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_push_ready)
  else $error("arrival order queue overflow");

  // Slot accounting
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_strobe && slot_lost))
  else $error("slot both strobed and lost");

  assert property (@(posedge clk) disable iff (!rst_n) slot_hold |-> !slot_strobe && !slot_lost)
  else $error("held slot counted");

  assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q)
                   (slot_strobe || slot_lost) && !stream_setup |=> shift_slots == $past(shift_slots) + 32'd1)
  else $error("shift slot counter missed a slot");

  assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q)
                   !slot_strobe && !slot_lost && !stream_setup |=> shift_slots == $past(shift_slots))
  else $error("shift slot counter moved without a slot");

  assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q)
                   !slot_lost && !stream_setup |=> lost_strobes == $past(lost_strobes))
  else $error("lost strobe counted without a lost slot");

  assert property (@(posedge clk) disable iff (!rst_n) lost_strobes <= shift_slots)
  else $error("more lost strobes than slots");

  // Strobe only with a record
  assert property (@(posedge clk) disable iff (!rst_n) slot_strobe |-> record_available)
  else $error("strobe without a record");

  // An abort waiting behind scan data stops the strobes
  assert property (@(posedge clk) disable iff (!rst_n) abort_behind |-> !slot_strobe)
  else $error("strobe while an abort marker waits");

  // A latched end marker keeps its entry in the arrival order
  assert property (@(posedge clk) disable iff (!rst_n) end_latched |-> order_valid)
  else $error("latched end marker without an arrival order entry");

  assert property (@(posedge clk) disable iff (!rst_n) node_tile_ctl.shift_strobe |-> node_tile_ctl.scan_enable)
  else $error("strobe with scan enable low");

  assert property (@(posedge clk) disable iff (!rst_n) node_tile_ctl.shift_strobe |=> !node_tile_ctl.shift_strobe)
  else $error("strobes closer than two cycles");

  // Scan enable low during capture
  assert property (@(posedge clk) disable iff (!rst_n) window_active |-> !node_tile_ctl.scan_enable)
  else $error("scan enable high inside a capture window");

  assert property (@(posedge clk) disable iff (!rst_n) node_tile_ctl.capture_req |-> window_active)
  else $error("capture request outside a window");

  // A window ends only at its last cycle, and never opens beside a setup or finish
  assert property (@(posedge clk) disable iff (!rst_n)
                   window_active && (stream_setup || stream_finish) |-> window_last)
  else $error("stream set up or finished inside a capture window before its last cycle");

  assert property (@(posedge clk) disable iff (!rst_n) window_start |-> !stream_setup && !stream_finish)
  else $error("capture window opened with a stream setup or finish");

  // Capture handshake order
  assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q)
                   $rose(node_tile_ctl.capture_req) |-> !$past(capture_ack_sync))
  else $error("capture request raised while the acknowledge was high");

  // The request rises only at the global phase of its offset. The settings are
  // taken from the cycle before, when the rise was decided.
  assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q)
                   $rose(node_tile_ctl.capture_req) |->
                   ((global_cycle_q ^ $past(capture_offset)) & $past(phase_mask)) == '0)
  else $error("capture request rose off the global phase of its offset");

  assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q)
                   $fell(node_tile_ctl.capture_req) |-> $past(capture_ack_sync) || $past(timeout_now) || !window_active)
  else $error("capture request dropped without acknowledge, timeout or window end");

  // A paused stream counts no slot
  assert property (@(posedge clk) disable iff (!rst_n) stream_paused |-> !slot_strobe && !slot_lost)
  else $error("slot counted in a pause");

  // Harvested and MBIST streams leave the scan port idle
  assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q)
                   $past(stream_quiet) |-> !node_tile_ctl.scan_enable && !node_tile_ctl.shift_strobe &&
                   !node_tile_ctl.capture_req)
  else $error("scan port active in a harvested or MBIST stream");

  // A harvested node never starts its engine
  assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q) mbist_start |-> !$past(harvested))
  else $error("MBIST engine started on a harvested node");

  // Engine hooks are single-cycle pulses, one at a time
  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot0({mbist_start, mbist_pause, mbist_resume, mbist_abort}))
  else $error("MBIST hooks pulsed together");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (mbist_start || mbist_pause || mbist_resume || mbist_abort) |=>
                   !(mbist_start || mbist_pause || mbist_resume || mbist_abort))
  else $error("MBIST hook held for two cycles");

  // The paused response always leaves before the done response
  assert property (@(posedge clk) disable iff (!rst_n) !(done_request && paused_request))
  else $error("done and paused responses requested together");

  // Follow the handshake at the port side of the synchronizer. It closes once the
  // acknowledge has been high and is low again with the request low, or when the
  // timeout releases it.
  assign handshake_closing = handshake_open_q && !node_tile_ctl.capture_req &&
                             ((handshake_ack_q && !capture_ack_sync) ||
                              ((capture_timeout != '0) && (handshake_low_q >= capture_timeout - 16'd1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handshake_open_q <= 1'b0;
      handshake_ack_q <= 1'b0;
      handshake_low_q <= '0;
    end else if (handshake_closing) begin
      handshake_open_q <= 1'b0;
      handshake_ack_q <= 1'b0;
      handshake_low_q <= '0;
    end else if (node_tile_ctl.capture_req) begin
      handshake_open_q <= 1'b1;
      handshake_ack_q <= (handshake_open_q && handshake_ack_q) || capture_ack_sync;
      handshake_low_q <= '0;
    end else if (handshake_open_q) begin
      handshake_ack_q <= handshake_ack_q || capture_ack_sync;
      handshake_low_q <= (handshake_low_q == '1) ? handshake_low_q : handshake_low_q + 16'd1;
    end
  end

  // No request while an earlier handshake is open, and so never while the
  // acknowledge of an earlier request is still high
  assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q)
                   $rose(node_tile_ctl.capture_req) |-> !$past(handshake_open_q) || $past(handshake_closing))
  else $error("capture request raised while an earlier handshake is open");

  // Keep the chain as read back until the MBIST stream has ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_frozen_q <= 1'b0;
    end else if (readback_done) begin
      chain_frozen_q <= 1'b1;
    end else if (!stream_active) begin
      chain_frozen_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   chain_frozen_q |-> !node_tile_ctl.repair_shift && !node_tile_ctl.repair_update)
  else $error("repair chain loaded during an MBIST run");

  // Fail entries always fit
  assert property (@(posedge clk) disable iff (!rst_n) fail_push |-> fail_fifo_ready)
  else $error("fail entry refused");

  // Responses leave back to back and hold while refused
  assert property (@(posedge clk) disable iff (!rst_n)
                   node_hub_flit.valid && !hub_node_ready |=> node_hub_flit.valid && $stable(node_hub_flit))
  else $error("response flit changed while refused");

  assert property (@(posedge clk) disable iff (!rst_n)
                   node_hub_flit.valid && hub_node_ready && !node_hub_flit.tail |=>
                   node_hub_flit.valid && !node_hub_flit.head)
  else $error("response packet interrupted");

  // Repair chain
  assert property (@(posedge clk) disable iff (!rst_n) node_tile_ctl.repair_update |-> !node_tile_ctl.repair_shift)
  else $error("repair update during shift");

  // An idle node keeps its tile outputs still
  assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q) !clock_enable |=> $stable(node_tile_ctl))
  else $error("tile outputs moved with the node clock gated");

endmodule
