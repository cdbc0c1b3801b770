// Session merge and merged field stream

module fz_fuse_merge
  import fz_pkg::*;
#(
    localparam int unsigned MASK_INDEX_W = (FUSE_MASK_WORDS > 1) ? $clog2(FUSE_MASK_WORDS) : 1,
    localparam int unsigned BYTE_COUNT_W = 15
) (
    input logic clk,
    input logic rst_n,

    // Session from the walk
    input  logic                    walk_merge_mask_valid,
    input  logic [MASK_INDEX_W-1:0] walk_merge_mask_index,
    input  logic [            31:0] walk_merge_mask_word,
    input  logic                    walk_merge_start,
    input  logic                    walk_merge_last,
    output logic                    merge_walk_done,
    input  logic                    walk_merge_finished,

    // Decoded bytes
    output logic [BYTE_COUNT_W-1:0] merge_decoder_bytes,
    input  logic                    decoder_merge_valid,
    output logic                    merge_decoder_ready,
    input  logic [             2:0] decoder_merge_count,
    input  logic [            31:0] decoder_merge_data,
    input  logic                    decoder_merge_busy,

    // Flagged memories of one tile, at most one update every 16 cycles
    output logic                     merge_flags_valid,
    output logic [ TILE_INDEX_W-1:0] merge_flags_tile,
    output logic [MEMS_PER_TILE-1:0] merge_flags_mask,

    // Merged fields to the distributor
    output logic                    reader_dist_valid,
    input  logic                    dist_reader_ready,
    output logic [TILE_INDEX_W-1:0] reader_dist_tile,
    output logic [      FLIT_W-1:0] reader_dist_data,
    output logic                    reader_dist_end
);

  localparam int unsigned RECORD_W = REPAIR_RECORD_BITS;
  localparam int unsigned RECORD_INDEX_W = $clog2(MEMS_PER_TILE);
  localparam int unsigned RAM_ADDR_W = $clog2(MERGE_RECORDS);
  localparam int unsigned TILE_COUNT_W = $clog2(NUM_TILES + 1);
  localparam int unsigned ACC_BYTES = 12;
  localparam int unsigned ACC_COUNT_W = 4;
  localparam int unsigned GEAR_BYTES = 9;
  localparam int unsigned WORD_INDEX_W = $clog2(REPAIR_FIELD_WORDS);
  localparam int unsigned OUT_DEPTH = 32;
  localparam int unsigned OUT_W = TILE_INDEX_W + FLIT_W;
  localparam int unsigned MASK_BITS = (NUM_TILES < 32) ? NUM_TILES : 32;
  localparam logic [RECORD_INDEX_W-1:0] LAST_RECORD = RECORD_INDEX_W'(MEMS_PER_TILE - 1);
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(REPAIR_FIELD_WORDS - 1);

  typedef enum logic [2:0] {
    SEQ_IDLE    = 3'd0,
    SEQ_FIND    = 3'd1,
    SEQ_TILE    = 3'd2,
    SEQ_RECORDS = 3'd3,
    SEQ_DRAIN   = 3'd4
  } seq_state_e;

  // Repair record fields
  typedef struct packed {
    logic        row1_valid;
    logic [11:0] row1;
    logic        row0_valid;
    logic [11:0] row0;
    logic [6:0]  column1;
    logic [6:0]  column0;
  } repair_record_t;

  seq_state_e state_q;
  logic [NUM_TILES-1:0] mask_q;
  logic [NUM_TILES-1:0] pending_q;
  logic [NUM_TILES-1:0] tile_valid_q;
  logic [TILE_COUNT_W-1:0] tile_count_q;
  logic [TILE_COUNT_W-1:0] tile_total;
  logic [TILE_COUNT_W-1:0] word_tiles_q;
  logic word_added_q;
  logic word_first_q;
  logic stream_q;
  logic [TILE_INDEX_W-1:0] next_tile_q;
  logic next_any_q;
  logic [TILE_INDEX_W-1:0] tile_q;
  logic from_decoder_q;
  logic old_valid_q;
  logic [RECORD_INDEX_W-1:0] record_q;

  logic [8*ACC_BYTES-1:0] acc_q;
  logic [ACC_COUNT_W-1:0] acc_count_q;

  logic m_valid_q;
  logic m_stream_q;
  logic m_old_valid_q;
  logic [TILE_INDEX_W-1:0] m_tile_q;
  logic [RECORD_INDEX_W-1:0] m_index_q;
  repair_record_t m_new_q;
  logic [MEMS_PER_TILE-1:0] flag_acc_q;

  logic [8*GEAR_BYTES-1:0] gear_q;
  logic [ACC_COUNT_W-1:0] gear_count_q;
  logic [WORD_INDEX_W-1:0] out_word_q;

  // Mask words and tile count
  function automatic logic [5:0] word_tiles(input logic [31:0] word);
    logic [5:0] count;
    count = '0;
    for (int b = 0; b < MASK_BITS; b++) begin
      count = count + 6'(word[b]);
    end
    return count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (walk_merge_mask_valid) begin
      for (int b = 0; b < MASK_BITS; b++) begin
        if ((32 * int'(walk_merge_mask_index) + b) < NUM_TILES) begin
          mask_q[32*int'(walk_merge_mask_index)+b] <= walk_merge_mask_word[b];
        end
      end
    end
  end

  // Count a word's tiles as it arrives and add the count in the next cycle, so the sum is
  // not behind the fuse read data. The total still takes in the word of the last cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_tiles_q <= '0;
      word_added_q <= 1'b0;
      word_first_q <= 1'b0;
      tile_count_q <= '0;
    end else begin
      word_tiles_q <= TILE_COUNT_W'(word_tiles(walk_merge_mask_word));
      word_added_q <= walk_merge_mask_valid;
      word_first_q <= (walk_merge_mask_index == '0);
      tile_count_q <= tile_total;
    end
  end

  always_comb begin
    if (!word_added_q) begin
      tile_total = tile_count_q;
    end else if (word_first_q) begin
      tile_total = word_tiles_q;
    end else begin
      tile_total = tile_count_q + word_tiles_q;
    end
  end

  assign merge_decoder_bytes = BYTE_COUNT_W'(tile_total) * BYTE_COUNT_W'(REPAIR_FIELD_BYTES);

  // Lowest pending tile, registered; a tile lasts at least 16 cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tile_q <= '0;
      next_any_q  <= 1'b0;
    end else begin
      next_tile_q <= '0;
      next_any_q  <= 1'b0;
      for (int t = NUM_TILES - 1; t >= 0; t--) begin
        if (pending_q[t]) begin
          next_tile_q <= TILE_INDEX_W'(t);
          next_any_q  <= 1'b1;
        end
      end
    end
  end

  // Record assembly from decoded bytes
  logic record_valid;
  logic decoder_take;

  assign record_valid = (acc_count_q >= ACC_COUNT_W'(5));
  logic ready_q;

  // Ready from a flop of its own, to keep the merge stage and the count compare out of the
  // decoder's stall. Records leave faster than bytes arrive, so the count stays at or under
  // eight.
  assign merge_decoder_ready = ready_q;
  assign decoder_take = decoder_merge_valid && merge_decoder_ready;

  // Record merge: union of rows and of columns, first two of each kept
  function automatic logic [RECORD_W:0] merge_records(input repair_record_t old_record,
                                                      input repair_record_t new_record);
    repair_record_t merged;
    logic [11:0] old_row[2];
    logic [1:0] old_row_valid;
    logic [11:0] new_row[2];
    logic [1:0] new_row_valid;
    logic [1:0] new_row_kept;
    logic [6:0] old_column[2];
    logic [1:0] old_column_valid;
    logic [6:0] new_column[2];
    logic [1:0] new_column_valid;
    logic [1:0] new_column_kept;
    logic [2:0] row_count;
    logic [2:0] column_count;

    // Pack each list to the front
    old_row[0] = old_record.row0_valid ? old_record.row0 : old_record.row1;
    old_row[1] = old_record.row1;
    old_row_valid = {
      old_record.row0_valid && old_record.row1_valid, old_record.row0_valid || old_record.row1_valid
    };
    new_row[0] = new_record.row0_valid ? new_record.row0 : new_record.row1;
    new_row[1] = new_record.row1;
    new_row_valid = {
      new_record.row0_valid && new_record.row1_valid, new_record.row0_valid || new_record.row1_valid
    };
    old_column[0] = (old_record.column0 != '0) ? old_record.column0 : old_record.column1;
    old_column[1] = old_record.column1;
    old_column_valid = {
      (old_record.column0 != '0) && (old_record.column1 != '0),
      (old_record.column0 != '0) || (old_record.column1 != '0)
    };
    new_column[0] = (new_record.column0 != '0) ? new_record.column0 : new_record.column1;
    new_column[1] = new_record.column1;
    new_column_valid = {
      (new_record.column0 != '0) && (new_record.column1 != '0),
      (new_record.column0 != '0) || (new_record.column1 != '0)
    };

    // Keep a new entry that is not already in the list
    new_row_kept[0] = new_row_valid[0] && !(old_row_valid[0] && (new_row[0] == old_row[0]))
                    && !(old_row_valid[1] && (new_row[0] == old_row[1]));
    new_row_kept[1] = new_row_valid[1] && !(old_row_valid[0] && (new_row[1] == old_row[0]))
                    && !(old_row_valid[1] && (new_row[1] == old_row[1]))
                    && !(new_row[1] == new_row[0]);
    new_column_kept[0] = new_column_valid[0]
                       && !(old_column_valid[0] && (new_column[0] == old_column[0]))
                       && !(old_column_valid[1] && (new_column[0] == old_column[1]));
    new_column_kept[1] = new_column_valid[1]
                       && !(old_column_valid[0] && (new_column[1] == old_column[0]))
                       && !(old_column_valid[1] && (new_column[1] == old_column[1]))
                       && !(new_column[1] == new_column[0]);

    row_count = 3'(old_row_valid[0]) + 3'(old_row_valid[1]) + 3'(new_row_kept[0])
              + 3'(new_row_kept[1]);
    column_count = 3'(old_column_valid[0]) + 3'(old_column_valid[1])
                 + 3'(new_column_kept[0]) + 3'(new_column_kept[1]);

    // First two rows in session order
    merged = '0;
    if (old_row_valid[1]) begin
      merged.row0 = old_row[0];
      merged.row1 = old_row[1];
    end else if (old_row_valid[0]) begin
      merged.row0 = old_row[0];
      merged.row1 = new_row_kept[0] ? new_row[0] : new_row[1];
    end else begin
      merged.row0 = new_row_kept[0] ? new_row[0] : new_row[1];
      merged.row1 = new_row[1];
    end
    merged.row0_valid = (row_count >= 3'd1);
    merged.row1_valid = (row_count >= 3'd2);
    if (!merged.row0_valid) merged.row0 = '0;
    if (!merged.row1_valid) merged.row1 = '0;

    // First two columns in session order
    if (old_column_valid[1]) begin
      merged.column0 = old_column[0];
      merged.column1 = old_column[1];
    end else if (old_column_valid[0]) begin
      merged.column0 = old_column[0];
      merged.column1 = new_column_kept[0] ? new_column[0] : new_column[1];
    end else begin
      merged.column0 = new_column_kept[0] ? new_column[0] : new_column[1];
      merged.column1 = new_column[1];
    end
    if (column_count < 3'd1) merged.column0 = '0;
    if (column_count < 3'd2) merged.column1 = '0;

    return {(row_count > 3'd2) || (column_count > 3'd2), merged};
  endfunction

  // Issue one record a cycle into the merge stage
  logic issue;
  logic issue_read;
  logic m_complete;
  logic m_write;
  logic gear_ready;
  logic flags_needed;
  logic [RECORD_W-1:0] ram_rdata;
  repair_record_t old_record;
  repair_record_t merged_record;
  logic merged_flag;
  logic [MEMS_PER_TILE-1:0] tile_flags;

  assign issue_read = old_valid_q;
  assign issue = (state_q == SEQ_RECORDS) && (!from_decoder_q || record_valid)
               && (!m_valid_q || m_complete) && !(issue_read && m_write);

  assign old_record = m_old_valid_q ? repair_record_t'(ram_rdata) : '0;
  assign {merged_flag, merged_record} = merge_records(old_record, m_new_q);
  assign tile_flags = flag_acc_q | (MEMS_PER_TILE'(merged_flag) << m_index_q);
  assign flags_needed = (m_index_q == LAST_RECORD) && (tile_flags != '0);
  assign m_complete = m_valid_q && (!m_stream_q || gear_ready);
  assign m_write = m_complete && !m_stream_q;

  // Pop a record into the merge stage. The word packer's room comes late, so the bytes and
  // the count are worked out both with and without it and the room picks one at the flops.
  // The new bytes are placed both ways ahead of the pop as well.
  logic [1:0] pop_if_room;
  logic [8*ACC_BYTES-1:0] acc_if_room[2];
  logic [ACC_COUNT_W-1:0] acc_count_if_room[2];
  logic [1:0] ready_if_room;

  always_comb begin
    for (int room = 0; room < 2; room++) begin
      logic [8*ACC_BYTES-1:0] kept;
      logic [8*ACC_BYTES-1:0] added;

      pop_if_room[room] = (state_q == SEQ_RECORDS) && from_decoder_q && record_valid
                        && (!m_valid_q || (m_stream_q ? (room == 1) : !issue_read));
      kept = pop_if_room[room] ? (acc_q >> RECORD_W) : acc_q;
      added = pop_if_room[room]
            ? ((8 * ACC_BYTES)'(decoder_merge_data) << (8 * (acc_count_q - ACC_COUNT_W'(5))))
            : ((8 * ACC_BYTES)'(decoder_merge_data) << (8 * acc_count_q));
      acc_if_room[room] = kept | (decoder_take ? added : '0);
      acc_count_if_room[room] = acc_count_q - (pop_if_room[room] ? ACC_COUNT_W'(5) : '0)
                              + (decoder_take ? ACC_COUNT_W'(decoder_merge_count) : '0);
      ready_if_room[room] = (acc_count_if_room[room] <= ACC_COUNT_W'(ACC_BYTES - 4));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
      acc_count_q <= '0;
      ready_q <= 1'b1;
    end else if (walk_merge_start) begin
      acc_q <= '0;
      acc_count_q <= '0;
      ready_q <= 1'b1;
    end else begin
      acc_q <= acc_if_room[gear_ready];
      acc_count_q <= acc_count_if_room[gear_ready];
      ready_q <= ready_if_room[gear_ready];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
      m_stream_q <= 1'b0;
      m_old_valid_q <= 1'b0;
      m_tile_q <= '0;
      m_index_q <= '0;
      m_new_q <= '0;
      flag_acc_q <= '0;
    end else begin
      if (issue) begin
        m_valid_q <= 1'b1;
        m_stream_q <= stream_q;
        m_old_valid_q <= old_valid_q;
        m_tile_q <= tile_q;
        m_index_q <= record_q;
        m_new_q <= from_decoder_q ? repair_record_t'(acc_q[RECORD_W-1:0]) : '0;
      end else if (m_complete) begin
        m_valid_q <= 1'b0;
      end
      if (m_complete) begin
        flag_acc_q <= (m_index_q == LAST_RECORD) ? '0 : tile_flags;
      end
    end
  end

  // Flags leave from flops, so the RAM read and the merge stay inside this stage
  logic flags_valid_q;
  logic [TILE_INDEX_W-1:0] flags_tile_q;
  logic [MEMS_PER_TILE-1:0] flags_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_valid_q <= 1'b0;
      flags_tile_q  <= '0;
      flags_mask_q  <= '0;
    end else begin
      flags_valid_q <= m_complete && flags_needed;
      flags_tile_q  <= m_tile_q;
      flags_mask_q  <= tile_flags;
    end
  end

  assign merge_flags_valid = flags_valid_q;
  assign merge_flags_tile  = flags_tile_q;
  assign merge_flags_mask  = flags_mask_q;

  // Merge RAM, one access a cycle; the write of the merge stage goes first
  logic ram_enable;
  logic [RAM_ADDR_W-1:0] ram_addr;

  assign ram_enable = m_write || (issue && issue_read);
  assign ram_addr   = m_write ? {m_tile_q, m_index_q} : {tile_q, record_q};

  fz_ram_sp #(
      .WIDTH(RECORD_W),
      .DEPTH(MERGE_RECORDS)
  ) u_merge_ram (
      .clk   (clk),
      .enable(ram_enable),
      .write (m_write),
      .addr  (ram_addr),
      .wdata (merged_record),
      .rdata (ram_rdata)
  );

  // Tile sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      pending_q <= '0;
      tile_valid_q <= '0;
      stream_q <= 1'b0;
      tile_q <= '0;
      from_decoder_q <= 1'b0;
      old_valid_q <= 1'b0;
      record_q <= '0;
    end else begin
      case (state_q)
        SEQ_IDLE: begin
          if (walk_merge_start) begin
            stream_q  <= walk_merge_last;
            pending_q <= walk_merge_last ? (mask_q | tile_valid_q) : mask_q;
            state_q   <= SEQ_FIND;
          end
        end
        SEQ_FIND: begin
          state_q <= SEQ_TILE;
        end
        SEQ_TILE: begin
          if (next_any_q) begin
            tile_q <= next_tile_q;
            pending_q[next_tile_q] <= 1'b0;
            from_decoder_q <= mask_q[next_tile_q];
            old_valid_q <= tile_valid_q[next_tile_q];
            if (!stream_q) begin
              tile_valid_q[next_tile_q] <= 1'b1;
            end
            record_q <= '0;
            state_q  <= SEQ_RECORDS;
          end else begin
            state_q <= SEQ_DRAIN;
          end
        end
        SEQ_RECORDS: begin
          if (issue) begin
            record_q <= record_q + 1'b1;
            if (record_q == LAST_RECORD) begin
              state_q <= SEQ_TILE;
            end
          end
        end
        SEQ_DRAIN: begin
          if (!m_valid_q && !decoder_merge_busy) begin
            state_q <= SEQ_IDLE;
          end
        end
        default: begin
          state_q <= SEQ_IDLE;
        end
      endcase
    end
  end

  assign merge_walk_done = (state_q == SEQ_DRAIN) && !m_valid_q && !decoder_merge_busy;

  // Records to 32-bit words, tiles kept apart by a small tile queue
  logic gear_pop;
  logic [ACC_COUNT_W-1:0] gear_after_pop;
  logic gear_push;
  logic tile_queue_ready;
  logic tile_queue_valid;
  logic [TILE_INDEX_W-1:0] tile_queue_head;
  logic out_ready;
  logic [OUT_W-1:0] out_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count_next;

  assign gear_pop = (gear_count_q >= ACC_COUNT_W'(4)) && out_ready && tile_queue_valid;
  assign gear_after_pop = gear_count_q - (gear_pop ? ACC_COUNT_W'(4) : '0);
  assign gear_ready = (gear_pop ? (gear_count_q <= ACC_COUNT_W'(GEAR_BYTES - 1))
                                : (gear_count_q <= ACC_COUNT_W'(GEAR_BYTES - 5)))
                    && ((m_index_q != '0) || tile_queue_ready);
  assign gear_push = m_complete && m_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_q <= '0;
      gear_count_q <= '0;
      out_word_q <= '0;
    end else begin
      if (gear_pop || gear_push) begin
        // Place the record both ways ahead of the pop, as in the byte accumulator
        gear_q <= (gear_pop ? (gear_q >> FLIT_W) : gear_q) | (!gear_push ? '0 : gear_pop
                ? ((8 * GEAR_BYTES)'(merged_record) << (8 * (gear_count_q - ACC_COUNT_W'(4))))
                : ((8 * GEAR_BYTES)'(merged_record) << (8 * gear_count_q)));
        gear_count_q <= gear_after_pop + (gear_push ? ACC_COUNT_W'(5) : '0);
      end
      if (gear_pop) begin
        out_word_q <= (out_word_q == LAST_WORD) ? '0 : out_word_q + 1'b1;
      end
    end
  end

  fz_fifo #(
      .WIDTH(TILE_INDEX_W),
      .DEPTH(2)
  ) u_tile_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gear_push && (m_index_q == '0)),
      .in_ready (tile_queue_ready),
      .in_data  (m_tile_q),
      .out_valid(tile_queue_valid),
      .out_ready(gear_pop && (out_word_q == LAST_WORD)),
      .out_data (tile_queue_head),
      .count    ()
  );

  // Keep the output queue's room in a flop of its own, because the record pop waits on it.
  // It follows the queue's count and its own closed first cycle.
  assign out_count_next = out_count + $bits(out_count)'(gear_pop)
                        - $bits(out_count)'(reader_dist_valid && dist_reader_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= (out_count_next != $bits(out_count)'(OUT_DEPTH));
    end
  end

  fz_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gear_pop),
      .in_ready (),
      .in_data  ({tile_queue_head, gear_q[FLIT_W-1:0]}),
      .out_valid(reader_dist_valid),
      .out_ready(dist_reader_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign reader_dist_tile = out_data[OUT_W-1:FLIT_W];
  assign reader_dist_data = out_data[FLIT_W-1:0];

  // Every merged word is queued once the walk has no session left
  assign reader_dist_end = walk_merge_finished && (state_q == SEQ_IDLE) && !m_valid_q
                         && (gear_count_q == '0);

endmodule
