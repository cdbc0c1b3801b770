// Test node repair chain loader

module fz_node_repair
  import fz_pkg::*;
#(
    parameter  int unsigned SLOTS  = 3,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Slots
    input  logic [SLOTS-1:0]                                ingress_slot_full,
    input  logic [SLOTS-1:0][MAX_PKT_FLITS-1:0][FLIT_W-1:0] ingress_slot_words,
    output logic [SLOTS-1:0]                                repair_slot_release,

    // Tile repair chain
    output logic repair_tile_si,
    output logic repair_tile_shift,
    output logic repair_tile_update,

    // Repair-loaded response
    output logic repair_resp_request,
    input  logic resp_repair_taken,

    // Chain read-back for the MBIST engine
    input  logic                         tile_repair_so,
    input  logic                         mbist_repair_readback,
    output logic                         repair_mbist_readback_done,
    output logic [REPAIR_FIELD_BITS-1:0] repair_mbist_field,

    // Hold chain loads while an MBIST stream is active
    input logic shifter_repair_hold,

    output logic repair_loaded,
    output logic repair_busy
);

  localparam int unsigned FIELD_WORDS = REPAIR_FIELD_WORDS;
  localparam int unsigned WORD_ADDR_W = $clog2(FIELD_WORDS);
  localparam int unsigned INDEX_W = $clog2(MAX_PKT_FLITS);
  localparam int unsigned BIT_INDEX_W = $clog2(FLIT_W);
  localparam int unsigned PARTS = 3;
  localparam logic [11:0] PART_OFFSET_1 = 12'd7;
  localparam logic [11:0] PART_OFFSET_2 = 12'd14;
  localparam logic [WORD_ADDR_W-1:0] LAST_WORD = WORD_ADDR_W'(FIELD_WORDS - 1);
  localparam int unsigned REPAIR_COUNT_W = $clog2(REPAIR_FIELD_BITS);
  localparam logic [REPAIR_COUNT_W-1:0] READBACK_LAST = REPAIR_COUNT_W'(REPAIR_FIELD_BITS - 1);

  typedef enum logic [2:0] {
    REPAIR_STATE_COLLECT = 3'd0,
    REPAIR_STATE_FETCH = 3'd1,
    REPAIR_STATE_SHIFT = 3'd2,
    REPAIR_STATE_UPDATE = 3'd3,
    REPAIR_STATE_REPORT = 3'd4,
    REPAIR_STATE_READBACK = 3'd5
  } fz_repair_state_e;

  fz_repair_state_e                                     state_q;
  logic             [            PARTS-1:0]             received_q;
  logic                                                 copying_q;
  logic             [           SLOT_W-1:0]             copy_slot_q;
  logic             [          INDEX_W-1:0]             copy_index_q;
  logic             [            PARTS-1:0]             copy_part_q;
  logic             [      WORD_ADDR_W-1:0]             copy_addr_q;
  logic             [           FLIT_W-1:0]             shift_word_q;
  logic             [      BIT_INDEX_W-1:0]             bit_index_q;
  logic             [      WORD_ADDR_W-1:0]             word_addr_q;
  logic                                                 si_q;
  logic                                                 shift_q;
  logic                                                 update_q;
  logic                                                 loaded_q;
  logic             [   REPAIR_COUNT_W-1:0]             readback_count_q;
  logic                                                 readback_shift_q;
  logic                                                 readback_done_q;
  logic             [REPAIR_FIELD_BITS-1:0]             readback_field_q;
  logic             [            PARTS-1:0]             received_next;
  logic                                                 readback_start;
  logic                                                 readback_last;

  logic             [            SLOTS-1:0]             slot_is_repair;
  logic                                                 found;
  logic             [           SLOT_W-1:0]             found_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  fz_header_t                                           found_header;
  fz_ucast_addr_t                                       found_address;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [            PARTS-1:0]             found_part;
  logic             [      WORD_ADDR_W-1:0]             found_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  fz_header_t                                           copy_header;
  logic             [    MAX_PKT_FLITS-1:0][FLIT_W-1:0] found_words;
  logic             [    MAX_PKT_FLITS-1:0][FLIT_W-1:0] copy_words;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 copy_start;
  logic                                                 copy_last;
  logic                                                 copy_write;
  logic                                                 ram_enable;
  logic                                                 ram_write;
  logic             [      WORD_ADDR_W-1:0]             ram_addr;
  logic             [           FLIT_W-1:0]             ram_wdata;
  logic             [           FLIT_W-1:0]             ram_rdata;
  logic                                                 word_last_bit;
  logic                                                 fetch_next;

  // Find a complete repair packet
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_is_repair[slot] = ingress_slot_full[slot] &&
                             (ingress_slot_words[slot][0][31:29] == CLASS_REPAIR);
    end
    found = 1'b0;
    found_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (slot_is_repair[slot]) begin
        found = 1'b1;
        found_slot = SLOT_W'(slot);
      end
    end
  end

  // Select the found and the copied packet
  always_comb begin
    found_words = ingress_slot_words[0];
    copy_words  = ingress_slot_words[0];
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (found_slot == SLOT_W'(slot)) begin
        found_words = ingress_slot_words[slot];
      end
      if (copy_slot_q == SLOT_W'(slot)) begin
        copy_words = ingress_slot_words[slot];
      end
    end
  end

  // Map the word offset to one of the three parts. Any other offset is dropped.
  assign found_header  = fz_header_t'(found_words[0]);
  assign found_address = fz_ucast_addr_t'(found_header.addressing);
  always_comb begin
    found_part = '0;
    found_addr = '0;
    case (found_address.field)
      12'd0:   found_part = 3'b001;
      PART_OFFSET_1: begin
        found_part = 3'b010;
        found_addr = WORD_ADDR_W'(PART_OFFSET_1);
      end
      PART_OFFSET_2: begin
        found_part = 3'b100;
        found_addr = WORD_ADDR_W'(PART_OFFSET_2);
      end
      default: found_part = '0;
    endcase
  end

  // Copy payload words into the field buffer, one per cycle
  assign copy_start = (state_q == REPAIR_STATE_COLLECT) && !copying_q && found;
  assign copy_header = fz_header_t'(copy_words[0]);
  assign copy_last = (copy_index_q >= INDEX_W'(copy_header.length));
  assign copy_write = copying_q && (copy_part_q != '0) &&
                      (copy_index_q <= INDEX_W'(copy_header.length)) &&
                      ({1'b0, copy_addr_q} < (WORD_ADDR_W + 1)'(FIELD_WORDS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copying_q <= 1'b0;
      copy_slot_q <= '0;
      copy_index_q <= '0;
      copy_part_q <= '0;
      copy_addr_q <= '0;
    end else if (copy_start) begin
      copying_q <= 1'b1;
      copy_slot_q <= found_slot;
      copy_index_q <= INDEX_W'(1);
      copy_part_q <= found_part;
      copy_addr_q <= found_addr;
    end else if (copying_q) begin
      copying_q <= !copy_last;
      copy_index_q <= copy_index_q + 1'b1;
      copy_addr_q <= copy_addr_q + 1'b1;
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      repair_slot_release[slot] = copying_q && copy_last && (copy_slot_q == SLOT_W'(slot));
    end
  end

  // Chain load and read-back sequence
  assign word_last_bit = (bit_index_q == BIT_INDEX_W'(FLIT_W - 1));
  assign fetch_next = (state_q == REPAIR_STATE_SHIFT) && (bit_index_q == '0) && (word_addr_q != LAST_WORD);
  assign received_next = received_q | ((copying_q && copy_last) ? copy_part_q : '0);
  assign readback_start = (state_q == REPAIR_STATE_COLLECT) && mbist_repair_readback &&
                          !readback_shift_q && !readback_done_q &&
                          ((received_next != '1) || shifter_repair_hold);
  assign readback_last = (readback_count_q == READBACK_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REPAIR_STATE_COLLECT;
      received_q <= '0;
      bit_index_q <= '0;
      word_addr_q <= '0;
      loaded_q <= 1'b0;
      readback_count_q <= '0;
    end else begin
      case (state_q)
        REPAIR_STATE_COLLECT: begin
          received_q <= received_next;
          if (readback_start) begin
            state_q <= REPAIR_STATE_READBACK;
            readback_count_q <= '0;
          end else if ((received_next == '1) && !shifter_repair_hold) begin
            state_q <= REPAIR_STATE_FETCH;
            word_addr_q <= '0;
          end
        end
        REPAIR_STATE_READBACK: begin
          received_q <= received_next;
          readback_count_q <= readback_count_q + 1'b1;
          if (readback_last) begin
            state_q <= REPAIR_STATE_COLLECT;
          end
        end
        REPAIR_STATE_FETCH: begin
          state_q <= REPAIR_STATE_SHIFT;
          bit_index_q <= '0;
        end
        REPAIR_STATE_SHIFT: begin
          bit_index_q <= bit_index_q + 1'b1;
          if (word_last_bit) begin
            word_addr_q <= word_addr_q + 1'b1;
            if (word_addr_q == LAST_WORD) begin
              state_q <= REPAIR_STATE_UPDATE;
            end
          end
        end
        REPAIR_STATE_UPDATE: begin
          state_q  <= REPAIR_STATE_REPORT;
          loaded_q <= 1'b1;
        end
        default: begin
          if (resp_repair_taken) begin
            state_q <= REPAIR_STATE_COLLECT;
            received_q <= '0;
          end
        end
      endcase
    end
  end

  // Rotate the chain through its serial output and keep what leaves it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_shift_q <= 1'b0;
      readback_done_q  <= 1'b0;
    end else begin
      readback_shift_q <= (state_q == REPAIR_STATE_READBACK);
      readback_done_q  <= readback_shift_q && (state_q != REPAIR_STATE_READBACK);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_field_q <= '0;
    end else if (readback_shift_q) begin
      readback_field_q <= {tile_repair_so, readback_field_q[REPAIR_FIELD_BITS-1:1]};
    end
  end

  // Field buffer: copy writes, the load reads one word ahead of the shift
  assign ram_enable = copy_write || (state_q == REPAIR_STATE_FETCH) || fetch_next;
  assign ram_write = copy_write;
  assign ram_addr = copy_write ? copy_addr_q :
                    (state_q == REPAIR_STATE_FETCH) ? '0 : word_addr_q + 1'b1;
  assign ram_wdata = copy_words[copy_index_q];

  fz_ram_sp #(
      .WIDTH(FLIT_W),
      .DEPTH(FIELD_WORDS)
  ) u_field_ram (
      .clk(clk),
      .enable(ram_enable),
      .write(ram_write),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Shift bit 0 of the field first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_word_q <= '0;
      si_q <= 1'b0;
      shift_q <= 1'b0;
      update_q <= 1'b0;
    end else begin
      shift_q  <= (state_q == REPAIR_STATE_SHIFT) || (state_q == REPAIR_STATE_READBACK);
      update_q <= (state_q == REPAIR_STATE_UPDATE);
      if (state_q == REPAIR_STATE_SHIFT) begin
        si_q <= (bit_index_q == '0) ? ram_rdata[0] : shift_word_q[0];
        shift_word_q <= (bit_index_q == '0) ? (ram_rdata >> 1) : (shift_word_q >> 1);
      end
    end
  end

  // The read-back feeds the serial output straight back to the input, because a
  // registered loop would hold 641 bits and leave the chain rotated by one.
  assign repair_tile_si = readback_shift_q ? tile_repair_so : si_q;
  assign repair_tile_shift = shift_q;
  assign repair_tile_update = update_q;
  assign repair_resp_request = (state_q == REPAIR_STATE_REPORT);
  assign repair_loaded = loaded_q;
  // A held load keeps the clock running, so it starts as soon as the hold ends
  assign repair_busy = copying_q || (state_q != REPAIR_STATE_COLLECT) || (received_q == '1) ||
                       readback_shift_q || readback_done_q;
  assign repair_mbist_readback_done = readback_done_q;
  assign repair_mbist_field = readback_field_q;

endmodule
