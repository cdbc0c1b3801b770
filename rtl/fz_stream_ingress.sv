// Stream command decode and data intake

module fz_stream_ingress
  import fz_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Checked stream packets from the port bridge
  input  logic                                 bridge_stream_valid,
  output logic                                 stream_bridge_ready,
  input  logic [FLIT_W-1:0]                    bridge_stream_data,
  input  logic                                 bridge_stream_head,
  input  logic                                 bridge_stream_tail,

  // Slot allocation
  input  logic [STREAMS-1:0]                   slots_ingress_room,
  input  logic [STREAMS-1:0][1:0]              slots_ingress_slot,
  output logic                                 ingress_slots_alloc_valid,
  output logic [STREAM_W-1:0]                  ingress_slots_alloc_stream,
  output logic [2:0]                           ingress_slots_alloc_length,

  // Payload pairs to the buffer
  output logic                                 ingress_buffer_valid,
  input  logic                                 buffer_ingress_ready,
  output logic                                 ingress_buffer_write,
  output logic [9:0]                           ingress_buffer_row,
  output logic [2*FLIT_W-1:0]                  ingress_buffer_data,
  output logic                                 ingress_buffer_last,
  output logic [STREAM_W-1:0]                  ingress_buffer_stream,

  // Stream table
  output fz_mcast_addr_t [STREAMS-1:0]         table_addr,
  output fz_stream_word0_t [STREAMS-1:0]       table_word0,
  output fz_stream_word1_t [STREAMS-1:0]       table_word1,
  output logic [STREAMS-1:0]                   table_allocated,
  output logic [STREAMS-1:0]                   table_closed,

  // Command results
  output logic                                 ingress_open_valid,
  output logic [STREAM_W-1:0]                  ingress_open_stream,
  output logic                                 ingress_reject_valid,
  output logic [STREAM_W-1:0]                  ingress_reject_stream,
  output fz_stream_errors_t                    stream_regs_errors,

  // Stream number hold and release
  input  logic [STREAMS-1:0]                   msg_ingress_busy,
  input  logic                                 gov_stream_release_valid,
  input  logic [STREAM_W-1:0]                  gov_stream_release_stream
);

  localparam int unsigned INPUT_W = FLIT_W + 2;
  localparam int unsigned WORD_W = 3;

  typedef enum logic [1:0] {
    INTAKE_IDLE = 2'd0,
    INTAKE_DATA = 2'd1,
    INTAKE_DROP = 2'd2,
    INTAKE_CMD  = 2'd3
  } intake_state_e;

  logic                     input_valid;
  logic                     input_ready;
  logic [INPUT_W-1:0]       input_word;
  logic [FLIT_W-1:0]        flit_data;
  logic                     flit_head;
  logic                     flit_tail;
  fz_header_t               flit_header;

  intake_state_e            intake_state_q;
  logic [STREAM_W-1:0]      data_stream_q;
  logic [1:0]               data_slot_q;
  logic [WORD_W-1:0]        data_word_q;
  logic [FLIT_W-1:0]        data_even_q;
  fz_header_t               cmd_header_q;
  logic [FLIT_W-1:0]        cmd_word0_q;
  logic [1:0]               cmd_words_q;

  fz_mcast_addr_t           addr_q [STREAMS];
  fz_stream_word0_t         word0_q [STREAMS];
  fz_stream_word1_t         word1_q [STREAMS];
  logic [STREAMS-1:0]       allocated_q;
  logic [STREAMS-1:0]       closed_q;

  logic                     flit_pop;
  logic                     data_open_wait;
  logic                     data_head_accept;
  logic                     data_head_drop;
  logic                     pair_push;
  logic                     cmd_done;
  logic [FLIT_W-1:0]        cmd_word0;
  logic [FLIT_W-1:0]        cmd_word1;
  fz_stream_word0_t         cmd_open_word0;
  logic                     cmd_has_word;
  logic                     cmd_is_open;
  logic                     cmd_is_close;
  logic                     cmd_open_ok;
  logic                     cmd_close_ok;
  logic [STREAM_W-1:0]      cmd_stream;
  intake_state_e            intake_state_next;
  fz_header_t               done_header;
  logic [STREAM_W-1:0]      done_stream;
  logic                     done_open_ok;
  logic                     done_close_ok;
  logic                     done_is_open;

  // Input skid buffer
  fz_fifo #(
    .WIDTH(INPUT_W),
    .DEPTH(2)
  ) u_input_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (bridge_stream_valid),
    .in_ready (stream_bridge_ready),
    .in_data  ({bridge_stream_head, bridge_stream_tail, bridge_stream_data}),
    .out_valid(input_valid),
    .out_ready(input_ready),
    .out_data (input_word),
    .count    ()
  );

  assign flit_head = input_word[INPUT_W-1];
  assign flit_tail = input_word[INPUT_W-2];
  assign flit_data = input_word[FLIT_W-1:0];
  assign flit_header = fz_header_t'(flit_data);
  assign input_ready = flit_pop;

  // Command words as they complete
  assign cmd_stream = cmd_header_q.stream;
  assign cmd_word0 = (cmd_words_q == 2'd0) ? flit_data : cmd_word0_q;
  assign cmd_word1 = flit_data;
  assign cmd_open_word0 = fz_stream_word0_t'(cmd_word0);
  assign cmd_has_word = (cmd_header_q.length != 3'd0);
  assign cmd_is_open = cmd_has_word && (cmd_open_word0.kind == CMD_OPEN);
  assign cmd_is_close = cmd_has_word && (cmd_open_word0.kind == CMD_CLOSE);
  assign cmd_open_ok = cmd_is_open
                    && (cmd_header_q.length == 3'(OPEN_PAYLOAD))
                    && (cmd_open_word0.divisor >= 5'(DIVISOR_MIN))
                    && (cmd_open_word0.divisor <= 5'(DIVISOR_MAX))
                    && ((cmd_open_word0.mode == MODE_SCAN) || (cmd_open_word0.mode == MODE_MBIST))
                    && !allocated_q[cmd_stream]
                    && !msg_ingress_busy[cmd_stream];
  assign cmd_close_ok = cmd_is_close && allocated_q[cmd_stream] && !closed_q[cmd_stream];

  // Hold a data head for one cycle right behind its own OPEN. The slot pointers, pacing
  // and counters of the stream are cleared by the registered open result, which would
  // otherwise drop the slot of this packet and let the next one overwrite it.
  assign data_open_wait = ingress_open_valid && (ingress_open_stream == flit_header.stream);

  // Intake decisions
  always_comb begin
    flit_pop = 1'b0;
    data_head_accept = 1'b0;
    data_head_drop = 1'b0;
    pair_push = 1'b0;
    cmd_done = 1'b0;
    intake_state_next = intake_state_q;

    ingress_buffer_write = 1'b1;
    ingress_buffer_row = {data_stream_q, data_slot_q, data_word_q[2:1]};
    ingress_buffer_data = {FLIT_W'(0), flit_data};
    ingress_buffer_last = flit_tail;
    ingress_buffer_stream = data_stream_q;

    if (input_valid) begin
      case (intake_state_q)
        INTAKE_IDLE: begin
          if (!flit_head) begin
            flit_pop = 1'b1;
          end else if (flit_header.pkt_class == CLASS_SCAN) begin
            if (allocated_q[flit_header.stream] && !closed_q[flit_header.stream]) begin
              // Take a header-only packet through the pair queue so completions stay in order
              if (slots_ingress_room[flit_header.stream] && !data_open_wait &&
                  (!flit_tail || buffer_ingress_ready)) begin
                flit_pop = 1'b1;
                data_head_accept = 1'b1;
                if (flit_tail) begin
                  pair_push = 1'b1;
                  ingress_buffer_write = 1'b0;
                  ingress_buffer_stream = flit_header.stream;
                end else begin
                  intake_state_next = INTAKE_DATA;
                end
              end
            end else begin
              flit_pop = 1'b1;
              data_head_drop = 1'b1;
              intake_state_next = flit_tail ? INTAKE_IDLE : INTAKE_DROP;
            end
          end else if (flit_header.pkt_class == CLASS_STREAM) begin
            flit_pop = 1'b1;
            if (flit_tail) begin
              cmd_done = 1'b1;
            end else begin
              intake_state_next = INTAKE_CMD;
            end
          end else begin
            flit_pop = 1'b1;
            intake_state_next = flit_tail ? INTAKE_IDLE : INTAKE_DROP;
          end
        end

        INTAKE_DATA: begin
          if (!data_word_q[0] && !flit_tail) begin
            flit_pop = 1'b1;
          end else if (buffer_ingress_ready) begin
            flit_pop = 1'b1;
            pair_push = 1'b1;
            if (data_word_q[0]) begin
              ingress_buffer_data = {flit_data, data_even_q};
            end
            if (flit_tail) begin
              intake_state_next = INTAKE_IDLE;
            end
          end
        end

        INTAKE_DROP: begin
          flit_pop = 1'b1;
          if (flit_tail) begin
            intake_state_next = INTAKE_IDLE;
          end
        end

        default: begin
          flit_pop = 1'b1;
          if (flit_tail) begin
            cmd_done = 1'b1;
            intake_state_next = INTAKE_IDLE;
          end
        end
      endcase
    end
  end

  assign ingress_buffer_valid = pair_push;
  assign ingress_slots_alloc_valid = data_head_accept;
  assign ingress_slots_alloc_stream = flit_header.stream;
  assign ingress_slots_alloc_length = flit_header.length;

  // Intake state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_state_q <= INTAKE_IDLE;
      data_stream_q <= '0;
      data_slot_q <= '0;
      data_word_q <= '0;
      cmd_words_q <= '0;
    end else begin
      intake_state_q <= intake_state_next;
      if (data_head_accept) begin
        data_stream_q <= flit_header.stream;
        data_slot_q <= slots_ingress_slot[flit_header.stream];
        data_word_q <= '0;
      end else if ((intake_state_q == INTAKE_DATA) && flit_pop) begin
        data_word_q <= data_word_q + 1'b1;
      end
      if (input_valid && (intake_state_q == INTAKE_IDLE)) begin
        cmd_words_q <= '0;
      end else if ((intake_state_q == INTAKE_CMD) && flit_pop && (cmd_words_q != 2'd3)) begin
        cmd_words_q <= cmd_words_q + 1'b1;
      end
    end
  end

  // Held words
  always_ff @(posedge clk) begin
    if ((intake_state_q == INTAKE_DATA) && flit_pop && !data_word_q[0]) begin
      data_even_q <= flit_data;
    end
    if ((intake_state_q == INTAKE_IDLE) && input_valid) begin
      cmd_header_q <= flit_header;
    end
    if ((intake_state_q == INTAKE_CMD) && flit_pop && (cmd_words_q == 2'd0)) begin
      cmd_word0_q <= flit_data;
    end
  end

  // Pick the header of the finishing command
  assign done_header = (intake_state_q == INTAKE_IDLE) ? flit_header : cmd_header_q;
  assign done_stream = done_header.stream;
  assign done_open_ok = (intake_state_q == INTAKE_CMD) && cmd_open_ok;
  assign done_close_ok = (intake_state_q == INTAKE_CMD) && cmd_close_ok;
  assign done_is_open = (intake_state_q == INTAKE_CMD) && cmd_is_open;

  // Stream table
  always_ff @(posedge clk) begin
    if (cmd_done && done_open_ok) begin
      addr_q[done_stream] <= fz_mcast_addr_t'(done_header.addressing);
      word0_q[done_stream] <= fz_stream_word0_t'(cmd_word0);
      word1_q[done_stream] <= fz_stream_word1_t'(cmd_word1);
    end
  end

  // Open and closed flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      closed_q <= '0;
    end else begin
      // Keep the closed flag after release so the state word still shows it
      if (gov_stream_release_valid) begin
        allocated_q[gov_stream_release_stream] <= 1'b0;
      end
      if (cmd_done && done_open_ok) begin
        allocated_q[done_stream] <= 1'b1;
        closed_q[done_stream] <= 1'b0;
      end
      if (cmd_done && done_close_ok) begin
        closed_q[done_stream] <= 1'b1;
      end
    end
  end

  // Command results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_open_valid <= 1'b0;
      ingress_open_stream <= '0;
      ingress_reject_valid <= 1'b0;
      ingress_reject_stream <= '0;
      stream_regs_errors <= '0;
    end else begin
      ingress_open_valid <= cmd_done && done_open_ok;
      ingress_open_stream <= done_stream;
      ingress_reject_valid <= cmd_done && done_is_open && !done_open_ok;
      ingress_reject_stream <= done_stream;
      stream_regs_errors.bad_command <= cmd_done && !done_open_ok && !done_close_ok;
      stream_regs_errors.no_stream <= data_head_drop;
    end
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_table
    assign table_addr[stream] = addr_q[stream];
    assign table_word0[stream] = word0_q[stream];
    assign table_word1[stream] = word1_q[stream];
  end

  assign table_allocated = allocated_q;
  assign table_closed = closed_q;

endmodule
