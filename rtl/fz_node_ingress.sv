// Test node packet slots

module fz_node_ingress
  import fz_pkg::*;
#(
    parameter  int unsigned SLOTS  = 3,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Hub side
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_flit_t hub_node_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     node_hub_ready,

    // Slot contents
    output logic [SLOTS-1:0]                                ingress_slot_full,
    output logic [SLOTS-1:0][MAX_PKT_FLITS-1:0][FLIT_W-1:0] ingress_slot_words,
    input  logic [SLOTS-1:0]                                consumer_slot_release,

    // Stream packets in arrival order
    output logic              ingress_order_valid,
    output logic [SLOT_W-1:0] ingress_order_slot,
    input  logic              shifter_order_pop,

    output logic ingress_busy
);

  localparam int unsigned INDEX_W = $clog2(MAX_PKT_FLITS);
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam logic [SLOT_W-1:0] SLOT_DATA0 = SLOT_W'(0);
  localparam logic [SLOT_W-1:0] SLOT_DATA1 = SLOT_W'(1);
  localparam logic [SLOT_W-1:0] SLOT_CONTROL = SLOT_W'(2);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(MAX_PKT_FLITS - 1);

  logic                                                         accept_enable_q;
  logic                                                         in_packet_q;
  logic                                                         discard_q;
  logic      [       SLOT_W-1:0]                                fill_slot_q;
  logic      [      INDEX_W-1:0]                                fill_index_q;
  logic      [        SLOTS-1:0]                                slot_used_q;
  logic      [        SLOTS-1:0]                                slot_full_q;
  logic      [        SLOTS-1:0][MAX_PKT_FLITS-1:0][FLIT_W-1:0] slot_words_q;

  fz_class_e                                                    head_class;
  logic                                                         head_is_data;
  logic                                                         head_is_control;
  logic                                                         head_is_repair;
  logic                                                         head_is_stream;
  logic                                                         head_has_slot;
  logic      [       SLOT_W-1:0]                                head_slot;
  logic                                                         flit_take;
  logic                                                         head_take;
  logic                                                         head_store;
  logic                                                         body_store;
  logic                                                         order_push;
  logic                                                         order_pop;
  logic      [  ORDER_DEPTH-1:0][       SLOT_W-1:0]             order_slots_q;
  logic      [  ORDER_PTR_W-1:0]                                order_write_ptr_q;
  logic      [  ORDER_PTR_W-1:0]                                order_read_ptr_q;
  logic      [ORDER_COUNT_W-1:0]                                order_count_q;
  logic      [       SLOT_W-1:0]                                order_head_q;
  logic      [       SLOT_W-1:0]                                order_behind;
  // The order queue never overflows because each slot is queued at most once.
  // Its ready flag is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                         order_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Leave reset one cycle before taking flits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_enable_q <= 1'b0;
    end else begin
      accept_enable_q <= 1'b1;
    end
  end

  // Classify the offered head
  assign head_class = fz_class_e'(hub_node_flit.data[31:29]);
  assign head_is_data = (head_class == CLASS_SCAN);
  assign head_is_stream = (head_class == CLASS_STREAM) || head_is_data;
  assign head_is_control = (head_class == CLASS_STREAM) || (head_class == CLASS_MC_WRITE) ||
                           (head_class == CLASS_UC_WRITE) || (head_class == CLASS_UC_READ);
  assign head_is_repair = (head_class == CLASS_REPAIR);

  // Pick a free slot for the class
  always_comb begin
    head_has_slot = 1'b0;
    head_slot = SLOT_CONTROL;
    if (head_is_data) begin
      if (!slot_used_q[SLOT_DATA0]) begin
        head_has_slot = 1'b1;
        head_slot = SLOT_DATA0;
      end else if (!slot_used_q[SLOT_DATA1]) begin
        head_has_slot = 1'b1;
        head_slot = SLOT_DATA1;
      end
    end else if (head_is_control) begin
      head_has_slot = !slot_used_q[SLOT_CONTROL];
      head_slot = SLOT_CONTROL;
    end else if (head_is_repair) begin
      if (!slot_used_q[SLOT_CONTROL]) begin
        head_has_slot = 1'b1;
        head_slot = SLOT_CONTROL;
      end else if (!slot_used_q[SLOT_DATA0]) begin
        head_has_slot = 1'b1;
        head_slot = SLOT_DATA0;
      end else if (!slot_used_q[SLOT_DATA1]) begin
        head_has_slot = 1'b1;
        head_slot = SLOT_DATA1;
      end
    end
  end

  // Ready inside a packet, for a head with a slot, and for flits that are dropped.
  // Responses, spare-class packets and stray body flits are consumed without a slot.
  assign node_hub_ready = accept_enable_q &&
                          (in_packet_q || !hub_node_flit.head || head_has_slot ||
                           !(head_is_control || head_is_data || head_is_repair));

  assign flit_take = hub_node_flit.valid && node_hub_ready;
  assign head_take = flit_take && !in_packet_q && hub_node_flit.head;
  assign head_store = head_take && head_has_slot;
  assign body_store = flit_take && in_packet_q && !discard_q;

  // Track the packet being received
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      discard_q <= 1'b0;
      fill_slot_q <= '0;
      fill_index_q <= '0;
    end else if (flit_take) begin
      if (!in_packet_q) begin
        in_packet_q <= hub_node_flit.head && !hub_node_flit.tail;
        discard_q <= !head_store;
        fill_slot_q <= head_slot;
        fill_index_q <= INDEX_W'(1);
      end else begin
        in_packet_q <= !hub_node_flit.tail;
        if (fill_index_q != LAST_INDEX) begin
          fill_index_q <= fill_index_q + 1'b1;
        end
      end
    end
  end

  // Write flits into the slot
  // The offered word is written whether or not it is taken: outside a packet
  // into word 0 of every free slot, inside one into the next word of the slot
  // being filled. A slot is read only once it is full, and a taken flit
  // overwrites the word, so the write enables come from registers alone and
  // the hub's flit reaches only the data pins.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int index = 0; index < MAX_PKT_FLITS; index++) begin
        if (in_packet_q ? (!discard_q && (fill_slot_q == SLOT_W'(slot))
                           && (fill_index_q == INDEX_W'(index)))
                        : (!slot_used_q[slot] && (index == 0))) begin
          slot_words_q[slot][index] <= hub_node_flit.data;
        end
      end
    end
  end

  // Slot occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q <= '0;
      slot_full_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (consumer_slot_release[slot]) begin
          slot_used_q[slot] <= 1'b0;
          slot_full_q[slot] <= 1'b0;
        end else if (head_store && (head_slot == SLOT_W'(slot))) begin
          slot_used_q[slot] <= 1'b1;
          slot_full_q[slot] <= hub_node_flit.tail;
        end else if (body_store && hub_node_flit.tail && (fill_slot_q == SLOT_W'(slot))) begin
          slot_full_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Keep markers and scan data in arrival order
  // Four entries keep the pointers a power of two. The slot at the head is held
  // in a register of its own, loaded with the entry behind it or with the
  // pushed slot, so that the shifter's decisions need not wait for a read of
  // the queue.
  assign order_push = head_store && head_is_stream;
  assign order_pop = ingress_order_valid && shifter_order_pop;
  assign order_push_ready = (order_count_q != ORDER_COUNT_W'(ORDER_DEPTH));
  assign order_behind = order_slots_q[order_read_ptr_q+1'b1];

  always_ff @(posedge clk) begin
    if (order_push) begin
      order_slots_q[order_write_ptr_q] <= head_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_write_ptr_q <= '0;
      order_read_ptr_q <= '0;
      order_count_q <= '0;
      order_head_q <= '0;
    end else begin
      if (order_push) begin
        order_write_ptr_q <= order_write_ptr_q + 1'b1;
      end
      if (order_pop) begin
        order_read_ptr_q <= order_read_ptr_q + 1'b1;
      end
      if (order_push != order_pop) begin
        order_count_q <= order_push ? order_count_q + 1'b1 : order_count_q - 1'b1;
      end
      if (order_pop && (order_count_q > ORDER_COUNT_W'(1))) begin
        order_head_q <= order_behind;
      end else if (order_push && (order_pop || (order_count_q == '0))) begin
        order_head_q <= head_slot;
      end
    end
  end

  assign ingress_order_valid = (order_count_q != '0);
  assign ingress_order_slot = order_head_q;

  assign ingress_slot_full = slot_full_q;
  assign ingress_slot_words = slot_words_q;
  // Ingress runs on the free clock, and an offered flit is either taken at
  // once or waits for a slot in use, so the flit itself need not wake the
  // node. Leaving it out keeps the hub's flit off the node's clock gate.
  assign ingress_busy = in_packet_q || (|slot_used_q) || ingress_order_valid;

endmodule
