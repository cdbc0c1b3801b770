// Test node scan shifter

module fz_node_shifter
  import fz_pkg::*;
#(
    parameter  int unsigned SLOTS  = 3,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Slots and arrival order
    input  logic [ SLOTS-1:0]                                ingress_slot_full,
    input  logic [ SLOTS-1:0][MAX_PKT_FLITS-1:0][FLIT_W-1:0] ingress_slot_words,
    input  logic                                             ingress_order_valid,
    input  logic [SLOT_W-1:0]                                ingress_order_slot,
    output logic                                             shifter_order_pop,
    output logic [ SLOTS-1:0]                                shifter_slot_release,

    // Tile scan port
    output logic [SCAN_CHANNELS-1:0] shifter_tile_scan_in,
    output logic                     shifter_tile_scan_enable,
    output logic                     shifter_tile_shift_strobe,

    // Record under compare, valid with the strobe
    output logic [SCAN_CHANNELS-1:0] shifter_compare_expected,
    output logic [SCAN_CHANNELS-1:0] shifter_compare_mask,
    output logic [             31:0] shifter_compare_pattern,
    output logic [             15:0] shifter_compare_cycle,
    output logic                     shifter_compare_enable,
    output logic                     shifter_stream_setup,
    input  logic                     compare_shifter_hold,
    input  logic                     compare_shifter_idle,
    input  logic [             31:0] compare_fails,
    input  logic [             31:0] compare_overflows,

    // Capture window, registered and next
    output logic shifter_window_active,
    output logic shifter_window_active_next,
    input  logic capture_shifter_error,
    input  logic capture_shifter_release_error,
    input  logic capture_shifter_open,

    // Harvested bit, taken at the setup marker
    input logic regs_harvested,

    // MBIST engine hooks
    output logic        shifter_mbist_start,
    output logic        shifter_mbist_pause,
    output logic        shifter_mbist_resume,
    output logic        shifter_mbist_abort,
    input  logic        mbist_shifter_paused,
    input  logic        mbist_shifter_done,
    input  logic [31:0] mbist_tested_count,
    input  logic [31:0] mbist_failed_count,
    input  logic [31:0] mbist_unrepairable_count,

    // Done and paused responses
    output logic                                shifter_done_request,
    input  logic                                resp_shifter_done_taken,
    output logic [DONE_PAYLOAD-1:0][FLIT_W-1:0] shifter_done_words,
    output logic                                shifter_paused_request,
    input  logic                                resp_shifter_paused_taken,
    output logic [    STREAM_W-1:0]             shifter_stream_number,

    // Counters and status
    output logic [31:0] shifter_shift_slots,
    output logic [31:0] shifter_lost_strobes,
    output logic [31:0] shifter_capture_errors,
    output logic [31:0] shifter_patterns,
    output logic        shifter_capture_error_sticky,
    output logic        shifter_stream_active,
    output logic        shifter_stream_paused,
    output logic        shifter_mbist_active,
    output logic        shifter_busy
);

  localparam int unsigned BUFFER_BITS = 56;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_BITS + 1);
  localparam int unsigned INDEX_W = $clog2(MAX_PKT_FLITS);
  localparam int unsigned TIMER_W = 4;
  localparam logic [BUFFER_COUNT_W-1:0] FETCH_ROOM = BUFFER_COUNT_W'(BUFFER_BITS - FLIT_W);
  localparam logic [BUFFER_COUNT_W-1:0] WORD_BITS = BUFFER_COUNT_W'(FLIT_W);
  localparam logic [SLOT_W-1:0] SLOT_CONTROL = SLOT_W'(SLOTS - 1);

  typedef enum logic [2:0] {
    STREAM_STATE_IDLE   = 3'd0,
    STREAM_STATE_RUN    = 3'd1,
    STREAM_STATE_PAUSE  = 3'd2,
    STREAM_STATE_DRAIN  = 3'd3,
    STREAM_STATE_REPORT = 3'd4
  } fz_shift_state_e;

  fz_shift_state_e                                   state_q;
  fz_shift_state_e                                   state_d;

  // Stream settings from the setup marker
  fz_format_e                                        format_q;
  logic                                              compare_q;
  logic             [       TIMER_W-1:0]             timer_reload_q;
  logic             [              15:0]             shift_count_q;
  logic             [BUFFER_COUNT_W-1:0]             fill_limit_q;
  logic             [              15:0]             window_last_index_q;
  logic             [      STREAM_W-1:0]             stream_q;
  logic                                              scan_q;
  logic                                              mbist_q;

  // Pause report and MBIST engine progress
  logic                                              pause_report_q;
  logic                                              engine_running_q;
  logic                                              engine_pause_wait_q;
  logic                                              end_seen_q;
  logic                                              mbist_start_q;
  logic                                              mbist_pause_q;
  logic                                              mbist_resume_q;
  logic                                              mbist_abort_q;
  logic             [              31:0]             mbist_tested_q;
  logic             [              31:0]             mbist_failed_q;
  logic             [              31:0]             mbist_unrepairable_q;

  // Record unpacking
  logic             [   BUFFER_BITS-1:0]             buffer_q;
  logic             [BUFFER_COUNT_W-1:0]             buffer_count_q;
  logic             [       INDEX_W-1:0]             word_index_q;
  logic                                              tail_word_q;

  // End marker taken out of the control slot ahead of its turn
  logic                                              end_latched_q;

  // Slot timing
  logic                                              started_q;
  logic             [       TIMER_W-1:0]             slot_timer_q;
  logic                                              window_pending_q;
  logic                                              window_active_q;
  logic             [              15:0]             window_index_q;
  logic             [              15:0]             group_count_q;

  // Counters
  logic             [              31:0]             pattern_q;
  logic             [              31:0]             shift_slots_q;
  logic             [              31:0]             lost_strobes_q;
  logic             [              31:0]             capture_errors_q;
  (* keep *)
  logic             [              31:0]             pattern_next;
  (* keep *)
  logic             [              31:0]             shift_slots_next;
  (* keep *)
  logic             [              31:0]             lost_strobes_next;
  logic                                              capture_error_sticky_q;

  // Tile port and compare stage
  logic             [ SCAN_CHANNELS-1:0]             scan_in_q;
  logic                                              scan_enable_q;
  logic                                              shift_strobe_q;
  logic             [ SCAN_CHANNELS-1:0]             expected_q;
  logic             [ SCAN_CHANNELS-1:0]             mask_q;
  logic             [              31:0]             strobe_pattern_q;
  logic             [              15:0]             strobe_cycle_q;

  // Head of the arrival order
  /* verilator lint_off UNUSEDSIGNAL */
  fz_header_t                                        order_header;
  fz_stream_word0_t                                  order_word0;
  /* verilator lint_on UNUSEDSIGNAL */
  fz_stream_word1_t                                  order_word1;
  logic                                              order_ready;
  logic                                              head_latched;
  logic                                              head_from_slot;
  // Only the class, length and kind of the waiting marker are read
  /* verilator lint_off UNUSEDSIGNAL */
  fz_header_t                                        control_header;
  fz_stream_word0_t                                  control_word0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              control_marker;
  logic                                              control_behind;
  logic                                              end_latch;
  logic                                              abort_behind;
  logic                                              scan_abort;
  logic                                              head_is_data;
  logic                                              head_has_payload;
  logic                                              head_is_marker;
  logic                                              head_is_setup;
  logic                                              head_is_end;
  logic                                              head_is_abort;
  logic                                              head_is_pause;
  logic                                              head_is_resume;
  logic                                              head_is_ignored;
  logic             [ MAX_PKT_FLITS-1:0][FLIT_W-1:0] order_words;
  logic             [         SLOTS-1:0]             order_select;
  logic             [         SLOTS-1:0]             slot_is_data;
  logic             [         SLOTS-1:0]             slot_has_payload;
  logic             [         SLOTS-1:0]             slot_is_marker;
  logic             [         SLOTS-1:0]             slot_is_setup;
  logic             [         SLOTS-1:0]             slot_is_end;
  logic             [         SLOTS-1:0]             slot_is_abort;
  logic             [         SLOTS-1:0]             slot_is_pause;
  logic             [         SLOTS-1:0]             slot_is_resume;
  logic             [         SLOTS-1:0]             slot_is_ignored;
  logic                                              order_full;
  logic             [        FLIT_W-1:0]             fetch_word;
  logic                                              fetch_last;

  // Stream kind
  logic                                              idle;
  logic                                              running;
  logic                                              paused;
  logic                                              quiet;
  logic                                              quiet_ready;
  logic                                              setup_mbist;
  logic                                              setup_scan;
  logic                                              scan_d;
  logic                                              engine_active;

  // Decisions
  logic             [BUFFER_COUNT_W-1:0]             record_bits;
  logic                                              record_available;
  logic                                              fill_candidate;
  logic                                              record_ready;
  logic                                              window_last;
  logic                                              slot_point;
  logic                                              slot_strobe;
  logic                                              slot_lost;
  logic                                              slot_hold;
  logic                                              scan_finish;
  logic                                              paused_finish;
  logic                                              quiet_finish;
  logic                                              stream_finish;
  logic                                              finish_consume;
  logic                                              scan_pause;
  logic                                              quiet_pause;
  logic                                              engine_pause;
  logic                                              engine_answer;
  logic                                              pause_enter;
  logic                                              resume_take;
  logic                                              engine_resume;
  logic                                              quiet_end_take;
  logic                                              quiet_abort_take;
  logic                                              engine_abort;
  logic                                              marker_skip;
  logic                                              window_start;
  logic                                              group_last;
  logic                                              setup_apply;
  logic                                              fetch;
  logic                                              discard;
  logic                                              marker_consume;
  logic             [               4:0]             divisor_clamped;
  logic             [BUFFER_COUNT_W-1:0]             setup_fill_limit;
  logic                                              window_active_d;
  logic             [              15:0]             window_index_d;

  // Select the packet at the head of the arrival order
  always_comb begin
    order_words = ingress_slot_words[0];
    order_full  = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (ingress_order_slot == SLOT_W'(slot)) begin
        order_words = ingress_slot_words[slot];
        order_full  = ingress_slot_full[slot];
      end
    end
  end

  // Classify the packet of every slot
  // Each slot is decoded on its own and the order then selects the flags, so
  // that the decode does not wait for the order queue's read.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      // Only the class, length and kind are read
      /* verilator lint_off UNUSEDSIGNAL */
      fz_header_t header;
      fz_stream_word0_t word0;
      /* verilator lint_on UNUSEDSIGNAL */
      fz_marker_e marker;
      header = fz_header_t'(ingress_slot_words[slot][0]);
      word0 = fz_stream_word0_t'(ingress_slot_words[slot][1]);
      marker = (header.length != '0) ? fz_marker_e'(word0.kind) : MARKER_NONE;
      order_select[slot] = (ingress_order_slot == SLOT_W'(slot));
      slot_is_data[slot] = (header.pkt_class == CLASS_SCAN);
      slot_has_payload[slot] = (header.length != '0);
      slot_is_marker[slot] = (header.pkt_class == CLASS_STREAM);
      slot_is_setup[slot] = (marker == MARKER_SETUP) && (header.length >= 3'(SETUP_PAYLOAD));
      slot_is_end[slot] = (marker == MARKER_END);
      slot_is_abort[slot] = (marker == MARKER_ABORT);
      slot_is_pause[slot] = (marker == MARKER_PAUSE);
      slot_is_resume[slot] = (marker == MARKER_RESUME);
      slot_is_ignored[slot] = !slot_is_setup[slot] && !slot_is_end[slot] && !slot_is_abort[slot] &&
                              !slot_is_pause[slot] && !slot_is_resume[slot];
    end
  end

  // Decode the head of the order
  assign order_header = fz_header_t'(order_words[0]);
  assign order_word0 = fz_stream_word0_t'(order_words[1]);
  assign order_word1 = fz_stream_word1_t'(order_words[2]);
  assign order_ready = ingress_order_valid && order_full;
  assign head_latched = ingress_order_valid && (ingress_order_slot == SLOT_CONTROL) && end_latched_q;
  assign head_from_slot = order_ready && !head_latched;
  assign head_is_data = head_from_slot && |(order_select & slot_is_data);
  assign head_has_payload = head_is_data && |(order_select & slot_has_payload);
  assign head_is_marker = head_from_slot && |(order_select & slot_is_marker);
  assign head_is_setup = head_is_marker && |(order_select & slot_is_setup);
  assign head_is_end = (head_is_marker && |(order_select & slot_is_end)) || head_latched;
  assign head_is_abort = head_is_marker && |(order_select & slot_is_abort);
  assign head_is_pause = head_is_marker && |(order_select & slot_is_pause);
  assign head_is_resume = head_is_marker && |(order_select & slot_is_resume);
  assign head_is_ignored = head_is_marker && |(order_select & slot_is_ignored);
  assign fetch_word = order_words[word_index_q];
  assign fetch_last = (word_index_q >= INDEX_W'(order_header.length));

  // Marker waiting in the control slot behind scan data
  assign control_header = fz_header_t'(ingress_slot_words[SLOT_CONTROL][0]);
  assign control_word0 = fz_stream_word0_t'(ingress_slot_words[SLOT_CONTROL][1]);
  assign control_marker = ingress_slot_full[SLOT_CONTROL] && (control_header.pkt_class == CLASS_STREAM) &&
                          (control_header.length != '0);
  assign control_behind = !(ingress_order_valid && (ingress_order_slot == SLOT_CONTROL) && !end_latched_q);

  // A scan stream frees the control slot of its end marker at once, so that an abort
  // marker can still reach the node while the records before the end are shifted
  assign end_latch = (running || paused) && scan_q && !end_latched_q && control_marker && control_behind &&
                     (fz_marker_e'(control_word0.kind) == MARKER_END);
  assign abort_behind = (running || paused) && scan_q && control_marker && control_behind &&
                        (fz_marker_e'(control_word0.kind) == MARKER_ABORT);
  assign scan_abort = head_is_abort || abort_behind;

  // Stream kind. Harvested and MBIST streams never shift and are called quiet here.
  assign idle = (state_q == STREAM_STATE_IDLE);
  assign running = (state_q == STREAM_STATE_RUN);
  assign paused = (state_q == STREAM_STATE_PAUSE);
  assign quiet = (running || paused) && !scan_q;
  assign quiet_ready = quiet && !engine_pause_wait_q;
  assign setup_mbist = (order_word0.mode == MODE_MBIST);
  assign setup_scan = !setup_mbist && !regs_harvested;
  assign scan_d = setup_apply ? setup_scan : scan_q;

  // An engine that reports done in this cycle no longer takes markers
  assign engine_active = engine_running_q && !mbist_shifter_done;

  // Record availability
  assign record_bits = (format_q == FORMAT_LOAD_ONLY) ? BUFFER_COUNT_W'(LOAD_RECORD_BITS) :
                                                        BUFFER_COUNT_W'(RECORD_BITS);
  assign record_available = (buffer_count_q >= record_bits);

  // Bits left at a pattern boundary from the last word of a packet may be the fill
  // after the stream's last record when they are fewer than one pattern. Shift them
  // only once a data packet with payload follows, because an empty one leaves the
  // queue in the cycle it reaches the head.
  assign fill_candidate = tail_word_q && (buffer_count_q < fill_limit_q) && (group_count_q == '0) &&
                          (pattern_q != '0);
  assign record_ready = record_available && !(fill_candidate && !head_has_payload);

  // Slot decision points: the first record, every divisor cycles, and the window end
  assign window_last = window_active_q && (window_index_q == window_last_index_q);
  assign slot_point = running && scan_q &&
                      (!started_q || window_last ||
                       (!window_active_q && !window_pending_q && (slot_timer_q == '0)));

  // A full fail queue holds a slot that would strobe a compared record
  assign slot_hold = slot_point && record_ready && !scan_abort && compare_q && compare_shifter_hold;
  assign slot_strobe = slot_point && record_ready && !scan_abort && !slot_hold;
  assign group_last = (shift_count_q != '0) && (group_count_q == shift_count_q - 16'd1);

  // A slot without a record ends, pauses or is lost. A pause marker that has to wait
  // for an earlier paused response to leave delays the slot by whole cycles instead.
  assign scan_finish = slot_point &&
                       (scan_abort || (!record_ready && (head_is_end || head_is_setup)));
  assign scan_pause = slot_point && !record_ready && head_is_pause && !pause_report_q;
  assign slot_lost = slot_point && started_q && !record_ready && !scan_finish && !head_is_pause;

  // A paused scan stream ends at once
  assign paused_finish = paused && scan_q && (head_is_end || scan_abort || head_is_setup);

  // A quiet stream ends once its engine has finished and the end marker was reached
  assign quiet_finish = quiet_ready && !engine_active &&
                        (end_seen_q || head_is_end || head_is_abort || head_is_setup);
  assign stream_finish = scan_finish || paused_finish || quiet_finish;
  assign finish_consume = stream_finish && (head_is_end || head_is_abort) && !(quiet_finish && end_seen_q);

  // Quiet streams: pause, end and abort while the engine runs
  assign quiet_pause = quiet_ready && running && head_is_pause && !pause_report_q && !quiet_finish;
  assign engine_pause = quiet_pause && engine_active;
  assign quiet_end_take = quiet_ready && engine_active && !end_seen_q && (head_is_end || head_is_abort);

  // An abort behind the end marker still reaches a running engine
  assign quiet_abort_take = quiet_ready && engine_active && end_seen_q && head_is_abort;
  assign engine_abort = (quiet_end_take && head_is_abort) || quiet_abort_take;

  // The engine answers a pause at an operation boundary, or by finishing. A finish
  // after the end marker is answered by the done response alone.
  assign engine_answer = engine_pause_wait_q &&
                         (mbist_shifter_done ? !end_seen_q : mbist_shifter_paused);
  assign pause_enter = scan_pause || (quiet_pause && !engine_active) || engine_answer;

  // Resume
  assign resume_take = paused && head_is_resume;
  assign engine_resume = resume_take && !scan_q && engine_active;

  // Markers without effect: pause or resume where nothing pauses, unknown kinds
  assign marker_skip = head_is_ignored && (idle || running || paused) ||
                       (idle && (head_is_end || head_is_abort || head_is_pause || head_is_resume)) ||
                       (paused && head_is_pause) ||
                       (running && head_is_resume && (scan_q || !engine_pause_wait_q));

  // Capture window start, one divisor period after the group's last strobe
  assign window_start = running && started_q && !window_active_q && window_pending_q &&
                        (slot_timer_q == '0);

  // Setup, data fetch and marker consumption
  assign setup_apply = idle && head_is_setup;
  assign discard = head_is_data && (idle || quiet);
  assign fetch = running && scan_q && head_is_data && !slot_strobe && (buffer_count_q <= FETCH_ROOM);
  assign marker_consume = setup_apply || finish_consume || scan_pause || quiet_pause || resume_take ||
                          quiet_end_take || quiet_abort_take || marker_skip;

  assign shifter_order_pop = marker_consume || discard || (fetch && fetch_last);

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      shifter_slot_release[slot] = shifter_order_pop && (ingress_order_slot == SLOT_W'(slot)) &&
                                   !head_latched;
    end
    shifter_slot_release[SLOT_CONTROL] = shifter_slot_release[SLOT_CONTROL] || end_latch;
  end

  // The latched end marker keeps its place in the arrival order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_latched_q <= 1'b0;
    end else if (end_latch) begin
      end_latched_q <= 1'b1;
    end else if (shifter_order_pop && head_latched) begin
      end_latched_q <= 1'b0;
    end
  end

  assign divisor_clamped = (order_word0.divisor < 5'(DIVISOR_MIN)) ? 5'(DIVISOR_MIN) :
                           (order_word0.divisor > 5'(DIVISOR_MAX)) ? 5'(DIVISOR_MAX) :
                                                                     order_word0.divisor;

  // Fill limit: S x R bits, at most one word, and 0 with S at 0
  always_comb begin
    if (order_word0.format == FORMAT_LOAD_ONLY) begin
      setup_fill_limit = (order_word1.shift_count >= 16'(FLIT_W / LOAD_RECORD_BITS)) ? WORD_BITS :
                         BUFFER_COUNT_W'(order_word1.shift_count) * BUFFER_COUNT_W'(LOAD_RECORD_BITS);
    end else begin
      setup_fill_limit = (order_word1.shift_count >= 16'(FLIT_W / RECORD_BITS + 1)) ? WORD_BITS :
                         BUFFER_COUNT_W'(order_word1.shift_count) * BUFFER_COUNT_W'(RECORD_BITS);
    end
  end

  // Stream state
  always_comb begin
    state_d = state_q;
    case (state_q)
      STREAM_STATE_IDLE: begin
        if (setup_apply) begin
          state_d = STREAM_STATE_RUN;
        end
      end
      STREAM_STATE_RUN: begin
        if (stream_finish) begin
          state_d = STREAM_STATE_DRAIN;
        end else if (pause_enter) begin
          state_d = STREAM_STATE_PAUSE;
        end
      end
      STREAM_STATE_PAUSE: begin
        if (stream_finish) begin
          state_d = STREAM_STATE_DRAIN;
        end else if (resume_take) begin
          state_d = STREAM_STATE_RUN;
        end
      end
      STREAM_STATE_DRAIN: begin
        if (compare_shifter_idle) begin
          state_d = STREAM_STATE_REPORT;
        end
      end
      default: begin
        if (resp_shifter_done_taken) begin
          state_d = STREAM_STATE_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STREAM_STATE_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Latch the setup marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_q <= FORMAT_COMPARE;
      compare_q <= 1'b0;
      timer_reload_q <= TIMER_W'(DIVISOR_MIN - 1);
      shift_count_q <= '0;
      fill_limit_q <= '0;
      window_last_index_q <= '1;
      stream_q <= '0;
      scan_q <= 1'b0;
      mbist_q <= 1'b0;
    end else if (setup_apply) begin
      format_q <= order_word0.format;
      compare_q <= order_word0.compare_en && (order_word0.format == FORMAT_COMPARE);
      timer_reload_q <= TIMER_W'(divisor_clamped - 5'd1);
      shift_count_q <= order_word1.shift_count;
      fill_limit_q <= setup_fill_limit;
      window_last_index_q <= order_word1.capture_window - 16'd1;
      stream_q <= order_header.stream;
      scan_q <= setup_scan;
      mbist_q <= setup_mbist;
    end
  end

  // Paused response, sent once the fail entries before it have left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_report_q <= 1'b0;
    end else if (pause_enter) begin
      pause_report_q <= 1'b1;
    end else if (resp_shifter_paused_taken) begin
      pause_report_q <= 1'b0;
    end
  end

  // Follow the MBIST engine through its run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_running_q <= 1'b0;
      engine_pause_wait_q <= 1'b0;
      end_seen_q <= 1'b0;
    end else begin
      if (setup_apply) begin
        engine_running_q <= setup_mbist && !regs_harvested;
      end else if (mbist_shifter_done) begin
        engine_running_q <= 1'b0;
      end
      if (engine_pause) begin
        engine_pause_wait_q <= 1'b1;
      end else if (mbist_shifter_done || mbist_shifter_paused) begin
        engine_pause_wait_q <= 1'b0;
      end
      if (setup_apply) begin
        end_seen_q <= 1'b0;
      end else if (quiet_end_take) begin
        end_seen_q <= 1'b1;
      end
    end
  end

  // Pulse the engine's marker inputs, one cycle each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbist_start_q  <= 1'b0;
      mbist_pause_q  <= 1'b0;
      mbist_resume_q <= 1'b0;
      mbist_abort_q  <= 1'b0;
    end else begin
      mbist_start_q  <= setup_apply && setup_mbist && !regs_harvested;
      mbist_pause_q  <= engine_pause;
      mbist_resume_q <= engine_resume;
      mbist_abort_q  <= engine_abort;
    end
  end

  // Keep the engine's counts of the run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbist_tested_q <= '0;
      mbist_failed_q <= '0;
      mbist_unrepairable_q <= '0;
    end else if (setup_apply) begin
      mbist_tested_q <= '0;
      mbist_failed_q <= '0;
      mbist_unrepairable_q <= '0;
    end else if (engine_running_q && mbist_shifter_done) begin
      mbist_tested_q <= mbist_tested_count;
      mbist_failed_q <= mbist_failed_count;
      mbist_unrepairable_q <= mbist_unrepairable_count;
    end
  end

  // Unpack records across data packets. A pause keeps the bits of a partial record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q <= '0;
      buffer_count_q <= '0;
      word_index_q <= INDEX_W'(1);
      tail_word_q <= 1'b0;
    end else begin
      if (setup_apply || stream_finish) begin
        buffer_q <= '0;
        buffer_count_q <= '0;
      end else if (slot_strobe) begin
        buffer_q <= buffer_q >> record_bits;
        buffer_count_q <= buffer_count_q - record_bits;
      end else if (fetch && (order_header.length != '0)) begin
        buffer_q <= buffer_q | (BUFFER_BITS'(fetch_word) << buffer_count_q);
        buffer_count_q <= buffer_count_q + WORD_BITS;
      end
      if (fetch || discard) begin
        word_index_q <= (fetch_last || discard) ? INDEX_W'(1) : word_index_q + 1'b1;
      end
      if (setup_apply || stream_finish) begin
        tail_word_q <= 1'b0;
      end else if (fetch && (order_header.length != '0)) begin
        tail_word_q <= fetch_last;
      end
    end
  end

  // Window state for the next cycle
  // A stream finishes inside a window only at a slot point, which there is the
  // window's last cycle, and no setup or finish comes with a window start. The
  // flag is therefore written from the window alone, which keeps the stream
  // decisions off the capture logic that reads it.
  assign window_active_d = window_active_q ? !window_last : window_start;

  always_comb begin
    window_index_d = window_index_q;
    if (setup_apply || stream_finish || window_start || window_last) begin
      window_index_d = '0;
    end else if (window_active_q) begin
      window_index_d = window_index_q + 16'd1;
    end
  end

  // Slot timer, window and pattern position. A pause restarts slot timing, so the
  // first slot after the resume comes with the next whole record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      slot_timer_q <= '0;
      window_pending_q <= 1'b0;
      window_active_q <= 1'b0;
      window_index_q <= '0;
      group_count_q <= '0;
      pattern_q <= '0;
    end else begin
      window_active_q <= window_active_d;
      window_index_q  <= window_index_d;
      if (setup_apply || stream_finish) begin
        started_q <= 1'b0;
        slot_timer_q <= '0;
        window_pending_q <= 1'b0;
        group_count_q <= '0;
      end else if (scan_pause) begin
        started_q <= 1'b0;
        slot_timer_q <= '0;
      end else if (slot_strobe || slot_lost) begin
        started_q <= 1'b1;
        slot_timer_q <= timer_reload_q;
      end else if (window_start) begin
        window_pending_q <= 1'b0;
      end else if (running && started_q && !window_active_q && (slot_timer_q != '0)) begin
        slot_timer_q <= slot_timer_q - 1'b1;
      end
      if (setup_apply) begin
        pattern_q <= '0;
      end else if (slot_strobe) begin
        if (group_last) begin
          group_count_q <= '0;
          pattern_q <= pattern_next;
          window_pending_q <= (window_last_index_q != '1);
        end else begin
          group_count_q <= group_count_q + 16'd1;
        end
      end
    end
  end

  // Stream counters
  // The slot decisions that enable the counters come late in the cycle. Each
  // count plus one is kept as a net of its own, so that synthesis ends the sum
  // there and the decision only selects it, instead of entering the carry
  // chain.
  assign pattern_next = pattern_q + 32'd1;
  assign shift_slots_next = shift_slots_q + 32'd1;
  assign lost_strobes_next = lost_strobes_q + 32'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_slots_q <= '0;
      lost_strobes_q <= '0;
      capture_errors_q <= '0;
      capture_error_sticky_q <= 1'b0;
    end else if (setup_apply) begin
      shift_slots_q <= '0;
      lost_strobes_q <= '0;
      capture_errors_q <= '0;
      capture_error_sticky_q <= 1'b0;
    end else begin
      if (slot_strobe || slot_lost) begin
        shift_slots_q <= shift_slots_next;
      end
      if (slot_lost) begin
        lost_strobes_q <= lost_strobes_next;
      end
      if (capture_shifter_error || capture_shifter_release_error) begin
        capture_errors_q <= capture_errors_q + 32'(capture_shifter_error) +
                            32'(capture_shifter_release_error);
        capture_error_sticky_q <= 1'b1;
      end
    end
  end

  // Drive the tile and stage the record for compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_in_q <= '0;
      scan_enable_q <= 1'b0;
      shift_strobe_q <= 1'b0;
      expected_q <= '0;
      mask_q <= '0;
      strobe_pattern_q <= '0;
      strobe_cycle_q <= '0;
    end else begin
      scan_enable_q <= ((state_d == STREAM_STATE_RUN) || (state_d == STREAM_STATE_PAUSE)) && scan_d &&
                       !window_active_d;
      shift_strobe_q <= slot_strobe;
      if (slot_strobe) begin
        scan_in_q <= buffer_q[SCAN_CHANNELS-1:0];
        expected_q <= buffer_q[2*SCAN_CHANNELS-1:SCAN_CHANNELS];
        mask_q <= buffer_q[3*SCAN_CHANNELS-1:2*SCAN_CHANNELS];
        strobe_pattern_q <= pattern_q;
        strobe_cycle_q <= group_count_q;
      end
    end
  end

  // Done words: scan counts, or the engine's counts for an MBIST stream
  always_comb begin
    if (mbist_q) begin
      shifter_done_words = {32'd0, mbist_unrepairable_q, mbist_failed_q, 32'd0, mbist_tested_q};
    end else begin
      shifter_done_words = {
        capture_errors_q, compare_overflows, compare_fails, lost_strobes_q, shift_slots_q
      };
    end
  end

  assign shifter_tile_scan_in = scan_in_q;
  assign shifter_tile_scan_enable = scan_enable_q;
  assign shifter_tile_shift_strobe = shift_strobe_q;
  assign shifter_compare_expected = expected_q;
  assign shifter_compare_mask = mask_q;
  assign shifter_compare_pattern = strobe_pattern_q;
  assign shifter_compare_cycle = strobe_cycle_q;
  assign shifter_compare_enable = compare_q;
  assign shifter_stream_setup = setup_apply;
  assign shifter_window_active = window_active_q;
  assign shifter_window_active_next = window_active_d;
  assign shifter_mbist_start = mbist_start_q;
  assign shifter_mbist_pause = mbist_pause_q;
  assign shifter_mbist_resume = mbist_resume_q;
  assign shifter_mbist_abort = mbist_abort_q;
  assign shifter_done_request = (state_q == STREAM_STATE_REPORT) && !pause_report_q &&
                                !capture_shifter_open;
  assign shifter_paused_request = pause_report_q && compare_shifter_idle;
  assign shifter_stream_number = stream_q;
  assign shifter_shift_slots = shift_slots_q;
  assign shifter_lost_strobes = lost_strobes_q;
  assign shifter_capture_errors = capture_errors_q;
  assign shifter_patterns = pattern_q;
  assign shifter_capture_error_sticky = capture_error_sticky_q;
  assign shifter_stream_active = !idle;
  assign shifter_stream_paused = paused;
  assign shifter_mbist_active = mbist_q && !idle;
  assign shifter_busy = !idle || shift_strobe_q || mbist_start_q;

endmodule
