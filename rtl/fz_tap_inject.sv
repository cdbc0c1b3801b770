// TAP packet injection path

module fz_tap_inject
  import fz_pkg::*;
(
    // Test clock side
    input  logic                   tck,
    input  logic                   tap_rst_n,
    input  logic                   rst_tck_n,
    input  logic                   core_ready_tck,
    input  logic                   dr_inject_push,
    // The push bit has been decoded already
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_tap_inject_update_t  dr_inject_update,
    /* verilator lint_on UNUSEDSIGNAL */
    output fz_tap_inject_capture_t inject_dr_capture,

    // Core clock side
    input  logic              clk,
    input  logic              rst_n,
    input  logic              tap_ready_clk,
    output logic              tap_bridge_valid,
    input  logic              bridge_tap_ready,
    output logic [FLIT_W-1:0] tap_bridge_data,
    output logic              tap_bridge_last,
    output logic              tap_bridge_abandon
);

  localparam int unsigned COUNT_W = $clog2(TAP_FIFO_WORDS) + 1;
  localparam int unsigned ENTRY_W = 2 + FLIT_W;
  localparam logic [TAP_DROP_W-1:0] DROP_MAX = '1;

  // An abandon entry tells the bridge to drop the packet it holds
  typedef struct packed {
    logic              abandon;
    logic              last;
    logic [FLIT_W-1:0] word;
  } inject_entry_t;

  // Test clock side
  logic                           fifo_tck_rst_n;
  logic                           fifo_clk_rst_n;
  logic                           open_q;
  logic                           discarding_q;
  logic                           abandon_pending_q;
  logic          [TAP_DROP_W-1:0] dropped_q;
  logic          [   COUNT_W-1:0] pushed_q;
  logic          [   COUNT_W-1:0] popped_gray_tck;
  logic          [   COUNT_W-1:0] popped_tck;
  logic          [   COUNT_W-1:0] used;
  logic          [   COUNT_W-1:0] free_words;
  logic                           fifo_room;
  logic                           word_room;
  logic                           word_push;
  logic                           word_drop;
  logic                           abandon_push;
  logic                           fifo_push;
  inject_entry_t                  fifo_in;

  // Core clock side
  logic                           fifo_valid;
  logic                           fifo_pop;
  inject_entry_t                  fifo_out;
  logic          [   ENTRY_W-1:0] fifo_out_bits;
  logic          [   COUNT_W-1:0] popped_q;
  logic          [   COUNT_W-1:0] popped_gray_q;
  logic                           tap_reset_seen_q;
  logic                           bridge_open_q;
  logic                           out_valid_q;
  logic          [    FLIT_W-1:0] out_word_q;
  logic                           out_last_q;
  logic                           abandon_q;
  logic                           out_load;
  logic                           settle;

  // The FIFO and both pointer counts restart on a reset of either side
  fz_reset_sync u_tck_reset_sync (
      .clk        (tck),
      .async_rst_n(tap_rst_n && rst_tck_n),
      .sync_rst_n (fifo_tck_rst_n)
  );

  fz_reset_sync u_clk_reset_sync (
      .clk        (clk),
      .async_rst_n(tap_rst_n && rst_n),
      .sync_rst_n (fifo_clk_rst_n)
  );

  // Free space from the pushes made and the pops seen
  fz_sync #(
      .WIDTH(COUNT_W)
  ) u_popped_sync (
      .clk     (tck),
      .rst_n   (fifo_tck_rst_n),
      .async_in(popped_gray_q),
      .sync_out(popped_gray_tck)
  );

  always_comb begin
    popped_tck[COUNT_W-1] = popped_gray_tck[COUNT_W-1];
    for (int i = COUNT_W - 2; i >= 0; i--) begin
      popped_tck[i] = popped_tck[i+1] ^ popped_gray_tck[i];
    end
  end

  assign used = pushed_q - popped_tck;
  assign free_words = COUNT_W'(TAP_FIFO_WORDS) - used;

  // A word goes in only behind a waiting abandon entry and while the core runs
  assign word_room = core_ready_tck && fifo_room && (free_words != '0) && !abandon_pending_q;
  assign word_push = dr_inject_push && !discarding_q && word_room;
  assign word_drop = dr_inject_push && !word_push;
  assign abandon_push = abandon_pending_q && core_ready_tck && fifo_room && (free_words != '0);
  assign fifo_push = word_push || abandon_push;

  always_comb begin
    fifo_in.abandon = abandon_push;
    fifo_in.last = dr_inject_update.last;
    fifo_in.word = dr_inject_update.word;
    if (abandon_push) begin
      fifo_in.last = 1'b0;
      fifo_in.word = '0;
    end
  end

  always_ff @(posedge tck or negedge fifo_tck_rst_n) begin
    if (!fifo_tck_rst_n) begin
      pushed_q <= '0;
    end else if (fifo_push) begin
      pushed_q <= pushed_q + 1'b1;
    end
  end

  // Track the packet being shifted. A word dropped inside a packet drops the
  // rest of it, and the words already sent are abandoned at the bridge.
  always_ff @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      open_q <= 1'b0;
      discarding_q <= 1'b0;
      abandon_pending_q <= 1'b0;
      dropped_q <= '0;
    end else begin
      if (!core_ready_tck) begin
        // The core reset has already emptied the bridge
        abandon_pending_q <= 1'b0;
      end else if (word_drop && open_q) begin
        abandon_pending_q <= 1'b1;
      end else if (abandon_push) begin
        abandon_pending_q <= 1'b0;
      end

      if (word_push) begin
        open_q <= !dr_inject_update.last;
      end else if (word_drop || !core_ready_tck) begin
        open_q <= 1'b0;
      end

      if (word_drop) begin
        discarding_q <= !dr_inject_update.last;
      end else if (!core_ready_tck && open_q) begin
        discarding_q <= 1'b1;
      end

      if (word_drop && (dropped_q != DROP_MAX)) begin
        dropped_q <= dropped_q + 1'b1;
      end
    end
  end

  assign inject_dr_capture.discarding = discarding_q;
  assign inject_dr_capture.open = open_q;
  assign inject_dr_capture.dropped = dropped_q;
  assign inject_dr_capture.reserved = '0;
  assign inject_dr_capture.free = (core_ready_tck && !abandon_pending_q) ? 8'(free_words) : '0;

  fz_async_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(TAP_FIFO_WORDS)
  ) u_fifo (
      .wr_clk       (tck),
      .wr_rst_n     (tap_rst_n),
      .wr_peer_rst_n(rst_tck_n),
      .wr_valid     (fifo_push),
      .wr_ready     (fifo_room),
      .wr_data      (fifo_in),
      .rd_clk       (clk),
      .rd_rst_n     (rst_n),
      .rd_peer_rst_n(tap_rst_n),
      .rd_valid     (fifo_valid),
      .rd_ready     (fifo_pop),
      .rd_data      (fifo_out_bits)
  );

  assign fifo_out = inject_entry_t'(fifo_out_bits);

  // Count pops in Gray code for the free space
  always_ff @(posedge clk or negedge fifo_clk_rst_n) begin
    if (!fifo_clk_rst_n) begin
      popped_q <= '0;
      popped_gray_q <= '0;
    end else if (fifo_pop) begin
      popped_q <= popped_q + 1'b1;
      popped_gray_q <= (popped_q + 1'b1) ^ ((popped_q + 1'b1) >> 1);
    end
  end

  // A TAP reset is settled once the word on offer has gone: the packet is
  // then abandoned if the bridge holds part of it.
  assign settle   = tap_reset_seen_q && !out_valid_q;
  assign out_load = !out_valid_q && !tap_reset_seen_q && tap_ready_clk;
  assign fifo_pop = fifo_valid && out_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_reset_seen_q <= 1'b0;
      bridge_open_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_word_q <= '0;
      out_last_q <= 1'b0;
      abandon_q <= 1'b0;
    end else begin
      if (!tap_ready_clk) begin
        tap_reset_seen_q <= 1'b1;
      end else if (settle) begin
        tap_reset_seen_q <= 1'b0;
      end

      abandon_q <= 1'b0;
      if (fifo_pop && fifo_out.abandon) begin
        abandon_q <= bridge_open_q;
        bridge_open_q <= 1'b0;
      end else if (settle) begin
        abandon_q <= bridge_open_q;
        bridge_open_q <= 1'b0;
      end else if (tap_bridge_valid && bridge_tap_ready) begin
        bridge_open_q <= !out_last_q;
      end

      if (fifo_pop && !fifo_out.abandon) begin
        out_valid_q <= 1'b1;
        out_word_q  <= fifo_out.word;
        out_last_q  <= fifo_out.last;
      end else if (bridge_tap_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign tap_bridge_valid = out_valid_q;
  assign tap_bridge_data = out_word_q;
  assign tap_bridge_last = out_last_q;
  assign tap_bridge_abandon = abandon_q;

endmodule
