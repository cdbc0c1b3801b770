// Repair field fetch for the compressor

module fz_comp_fetch
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Session start and end
    input  logic comp_fetch_start,
    output logic fetch_comp_done,
    output logic fetch_comp_timeout,

    // Signature reads into the mesh
    output logic              fetch_inject_valid,
    input  logic              inject_fetch_ready,
    output logic [FLIT_W-1:0] fetch_inject_data,

    // Read data of internal reads
    input fz_flit_t sink_fetch_flit,

    // Bytes of the tiles in the mask, tile order
    output logic       fetch_enc_valid,
    input  logic       enc_fetch_ready,
    output logic [7:0] fetch_enc_byte,
    output logic       fetch_enc_last,

    // Tile mask, complete with fetch_comp_done
    output logic [NUM_TILES-1:0] fetch_comp_mask
);

  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned SLOT_ENTRIES = 1 << SLOT_W;
  localparam int unsigned WORD_W = $clog2(REPAIR_FIELD_WORDS);
  localparam int unsigned COUNT_W = $clog2(REPAIR_FIELD_WORDS + 1);
  localparam int unsigned BYTE_W = $clog2(REPAIR_FIELD_BYTES);
  localparam int unsigned TILE_W = TILE_INDEX_W + 1;
  localparam int unsigned PARTS = 3;
  localparam int unsigned PART_WORDS = MAX_PAYLOAD_FLITS;
  localparam logic [COUNT_W-1:0] FIELD_WORDS = COUNT_W'(REPAIR_FIELD_WORDS);
  localparam logic [BYTE_W-1:0] LAST_BYTE = BYTE_W'(REPAIR_FIELD_BYTES - 1);
  localparam logic [TILE_W-1:0] TILE_END = TILE_W'(NUM_TILES);
  localparam int unsigned PENDING_W = $clog2(SLOTS * REPAIR_FIELD_WORDS + 1);
  localparam int unsigned SILENCE_W = $clog2(COMP_READ_TIMEOUT);
  localparam logic [SILENCE_W-1:0] SILENCE_LAST = SILENCE_W'(COMP_READ_TIMEOUT - 1);
  localparam int unsigned PASS_SHIFT = SLOT_W;
  localparam int unsigned PASS_TAG_W = 3;
  localparam int unsigned TAG_WIDE_W = STREAM_W + PASS_SHIFT + PASS_TAG_W;

  logic                              active_q;
  logic           [      TILE_W-1:0] request_tile_q;
  logic           [             1:0] request_part_q;
  logic           [      SLOT_W-1:0] request_slot_q;
  logic           [      TILE_W-1:0] head_tile_q;
  logic           [      SLOT_W-1:0] head_slot_q;
  logic           [      BYTE_W-1:0] byte_index_q;
  // Slot arrays have a spare entry that is never written, so every pointer value
  // reads a defined entry.
  logic           [            31:0] slot_words_q    [SLOT_ENTRIES] [1<<WORD_W];
  logic           [     COUNT_W-1:0] slot_count_q    [SLOT_ENTRIES];
  logic           [SLOT_ENTRIES-1:0] slot_nonzero_q;
  logic           [TILE_INDEX_W-1:0] slot_tile_q     [SLOT_ENTRIES];
  logic           [      SLOT_W-1:0] capture_slot_q;
  logic           [      WORD_W-1:0] capture_word_q;
  logic                              capture_on_q;
  logic           [   NUM_TILES-1:0] mask_q;
  logic                              hold_valid_q;
  logic           [             7:0] hold_byte_q;
  logic           [  PASS_TAG_W-1:0] pass_q;
  // Only the pass count is read from the widened tag
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  TAG_WIDE_W-1:0] response_tag_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [   PENDING_W-1:0] pending_q;
  logic           [   SILENCE_W-1:0] silence_q;
  logic                              timeout_q;

  logic                              request_room;
  logic                              request_sent;
  logic           [TILE_INDEX_W-1:0] request_tile;
  fz_header_t                        request_header;
  fz_ucast_addr_t                    request_address;
  fz_reg_field_t                     request_field;
  fz_header_t                        response_header;
  fz_ucast_addr_t                    response_source;
  fz_resp_field_t                    response_field;
  logic           [      SLOT_W-1:0] response_slot;
  logic           [             7:0] response_offset;
  logic                              response_match;
  logic                              word_write;
  logic                              head_ready;
  logic                              head_skip;
  logic                              source_valid;
  logic                              source_take;
  logic           [             7:0] source_byte;
  logic           [            31:0] source_word;
  logic                              fetch_finished;
  logic                              hold_take;
  logic           [   PENDING_W-1:0] request_words;
  logic                              silent_cycle;
  logic                              request_offered_q;
  logic                              request_ready_q;
  logic                              request_taken;

  // Request the three parts of a tile, at most two tiles ahead of the one sent. The offer
  // and the scheduler's late ready go into flops, a taken request counts in the next
  // cycle, and no request is offered in that cycle.
  assign request_tile = request_tile_q[TILE_INDEX_W-1:0];
  assign request_room = active_q && !timeout_q && (request_tile_q != TILE_END) &&
                        (request_tile_q <= head_tile_q + TILE_W'(2));
  assign request_taken = request_offered_q && request_ready_q;
  assign fetch_inject_valid = request_room && !request_taken;
  assign request_sent = request_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_offered_q <= 1'b0;
      request_ready_q <= 1'b0;
    end else begin
      request_offered_q <= fetch_inject_valid && !comp_fetch_start;
      request_ready_q <= inject_fetch_ready;
    end
  end

  always_comb begin
    request_field.ack = 1'b0;
    request_field.count = (request_part_q == 2'd2) ? 3'(REPAIR_FIELD_WORDS - 2 * PART_WORDS - 1) :
                                                     3'(PART_WORDS - 1);
    request_field.addr = NODE_REG_SIGNATURE_BASE + 8'(request_part_q) * 8'(PART_WORDS);
    request_address.tx = COORD_W'(request_tile[GRID_COORD_W-1:0]);
    request_address.ty = COORD_W'(request_tile[TILE_INDEX_W-1:GRID_COORD_W]);
    request_address.field = request_field;
    request_header.pkt_class = CLASS_UC_READ;
    request_header.length = 3'd0;
    request_header.addressing = request_address;
    request_header.stream = TAG_INTERNAL | (STREAM_W'(pass_q) << PASS_SHIFT) |
                            STREAM_W'(request_slot_q);
  end

  assign fetch_inject_data = request_header;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_tile_q <= '0;
      request_part_q <= '0;
      request_slot_q <= '0;
    end else if (comp_fetch_start) begin
      request_tile_q <= '0;
      request_part_q <= '0;
      request_slot_q <= '0;
    end else if (request_sent) begin
      if (request_part_q == 2'(PARTS - 1)) begin
        request_part_q <= '0;
        request_tile_q <= request_tile_q + 1'b1;
        request_slot_q <= (request_slot_q == SLOT_W'(SLOTS - 1)) ? '0 : request_slot_q + 1'b1;
      end else begin
        request_part_q <= request_part_q + 1'b1;
      end
    end
  end

  // Place read data by the slot in the tag and the address in aux
  assign response_header = fz_header_t'(sink_fetch_flit.data);
  assign response_source = fz_ucast_addr_t'(response_header.addressing);
  assign response_field = fz_resp_field_t'(response_source.field);
  assign response_slot = SLOT_W'(response_header.stream);

  // Widen the tag before taking the pass count. The stream field of a proof build
  // has no room for it, and there the count compares against zeros.
  assign response_tag_wide = TAG_WIDE_W'(response_header.stream);
  assign response_offset = response_field.aux - NODE_REG_SIGNATURE_BASE;
  assign response_match = active_q && !timeout_q && (response_slot != SLOT_W'(SLOTS)) &&
                          (response_tag_wide[PASS_SHIFT+:PASS_TAG_W] == pass_q) &&
                          (response_offset < 8'(REPAIR_FIELD_WORDS)) &&
                          (tile_index(
      response_source.tx, response_source.ty
  ) == slot_tile_q[response_slot]);
  assign word_write = sink_fetch_flit.valid && !sink_fetch_flit.head && capture_on_q &&
                      (capture_slot_q != SLOT_W'(SLOTS)) &&
                      (capture_word_q <= WORD_W'(REPAIR_FIELD_WORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_on_q   <= 1'b0;
      capture_slot_q <= '0;
      capture_word_q <= '0;
    end else if (sink_fetch_flit.valid) begin
      if (sink_fetch_flit.head) begin
        capture_on_q   <= response_match;
        capture_slot_q <= response_slot;
        capture_word_q <= WORD_W'(response_offset);
      end else begin
        capture_word_q <= capture_word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_write) begin
      slot_words_q[capture_slot_q][capture_word_q] <= sink_fetch_flit.data;
    end
  end

  // Slot fill counts, tiles and zero tracking
  assign head_ready = active_q && !timeout_q && (head_tile_q != TILE_END) &&
                      (slot_count_q[head_slot_q] == FIELD_WORDS);
  assign head_skip = head_ready && !slot_nonzero_q[head_slot_q];
  assign source_valid = head_ready && slot_nonzero_q[head_slot_q];
  assign source_take = source_valid && (!hold_valid_q || hold_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOT_ENTRIES; slot++) begin
        slot_count_q[slot] <= '0;
        slot_tile_q[slot]  <= '0;
      end
      slot_nonzero_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOT_ENTRIES; slot++) begin
        if (comp_fetch_start ||
            ((head_skip || (source_take && (byte_index_q == LAST_BYTE))) && (head_slot_q == SLOT_W'(slot)))) begin
          slot_count_q[slot]   <= '0;
          slot_nonzero_q[slot] <= 1'b0;
        end else if (word_write && (capture_slot_q == SLOT_W'(slot))) begin
          slot_count_q[slot]   <= slot_count_q[slot] + 1'b1;
          slot_nonzero_q[slot] <= slot_nonzero_q[slot] || (sink_fetch_flit.data != '0);
        end
        if (request_sent && (request_part_q == 2'd0) && (request_slot_q == SLOT_W'(slot))) begin
          slot_tile_q[slot] <= request_tile;
        end
      end
    end
  end

  // Hand out the head tile's bytes, skipping zero fields
  assign source_word = slot_words_q[head_slot_q][byte_index_q[BYTE_W-1:2]];
  assign source_byte = source_word[8*byte_index_q[1:0]+:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_tile_q <= '0;
      head_slot_q <= '0;
      byte_index_q <= '0;
      mask_q <= '0;
    end else if (comp_fetch_start) begin
      head_tile_q <= '0;
      head_slot_q <= '0;
      byte_index_q <= '0;
      mask_q <= '0;
    end else if (head_skip || (source_take && (byte_index_q == LAST_BYTE))) begin
      head_tile_q  <= head_tile_q + 1'b1;
      head_slot_q  <= (head_slot_q == SLOT_W'(SLOTS - 1)) ? '0 : head_slot_q + 1'b1;
      byte_index_q <= '0;
      if (!head_skip) begin
        mask_q[head_tile_q[TILE_INDEX_W-1:0]] <= 1'b1;
      end
    end else if (source_take) begin
      byte_index_q <= byte_index_q + 1'b1;
    end
  end

  // Hold one byte back, so the final byte of the session can be marked last
  logic offer_valid;
  logic out_valid_q;
  logic [7:0] out_byte_q;
  logic out_last_q;

  assign fetch_finished = active_q && ((head_tile_q == TILE_END) || timeout_q);
  assign offer_valid = hold_valid_q && (source_valid || fetch_finished);
  assign hold_take = offer_valid && (!out_valid_q || enc_fetch_ready);

  // Hand the bytes to the encoder from flops, because its valid steps every window register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_byte_q  <= '0;
      out_last_q  <= 1'b0;
    end else if (comp_fetch_start) begin
      out_valid_q <= 1'b0;
    end else if (hold_take) begin
      out_valid_q <= 1'b1;
      out_byte_q  <= hold_byte_q;
      out_last_q  <= fetch_finished;
    end else if (enc_fetch_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign fetch_enc_valid = out_valid_q;
  assign fetch_enc_byte = out_byte_q;
  assign fetch_enc_last = out_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_byte_q  <= '0;
    end else if (comp_fetch_start) begin
      hold_valid_q <= 1'b0;
    end else if (source_take) begin
      hold_valid_q <= 1'b1;
      hold_byte_q  <= source_byte;
    end else if (hold_take) begin
      hold_valid_q <= 1'b0;
    end
  end

  // Session activity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (comp_fetch_start) begin
      active_q <= 1'b1;
    end else if (fetch_finished && !hold_valid_q && !out_valid_q) begin
      active_q <= 1'b0;
    end
  end

  assign fetch_comp_done = fetch_finished && !hold_valid_q && !out_valid_q;
  assign fetch_comp_mask = mask_q;

  // Count the data words still owed by sent reads, a read taken in the last cycle included
  assign request_words = (request_part_q == 2'd2) ? PENDING_W'(REPAIR_FIELD_WORDS - 2 * PART_WORDS) :
                                                    PENDING_W'(PART_WORDS);
  assign silent_cycle = active_q && !timeout_q && ((pending_q != '0) || request_taken) &&
                        !word_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= '0;
      pending_q <= '0;
    end else if (comp_fetch_start) begin
      pass_q <= pass_q + 1'b1;
      pending_q <= '0;
    end else if (request_sent && !word_write) begin
      pending_q <= pending_q + request_words;
    end else if (request_sent && word_write) begin
      pending_q <= pending_q + request_words - 1'b1;
    end else if (word_write && (pending_q != '0)) begin
      pending_q <= pending_q - 1'b1;
    end
  end

  // End the session when owed read data stops arriving for the timeout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      silence_q <= '0;
      timeout_q <= 1'b0;
    end else if (comp_fetch_start) begin
      silence_q <= '0;
      timeout_q <= 1'b0;
    end else if (silent_cycle && (silence_q == SILENCE_LAST)) begin
      silence_q <= '0;
      timeout_q <= 1'b1;
    end else if (silent_cycle) begin
      silence_q <= silence_q + 1'b1;
    end else begin
      silence_q <= '0;
    end
  end

  assign fetch_comp_timeout = timeout_q;

endmodule
