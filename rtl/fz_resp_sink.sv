// Response sink

module fz_resp_sink
  import fz_pkg::*;
#(
  localparam int unsigned DONE_WORDS = DONE_PAYLOAD
) (
  input  logic                          clk,
  input  logic                          rst_n,

  // Router (0,0) West output
  input  fz_flit_t                      mesh_ctrl_flit,
  output fz_credit_t                    ctrl_mesh_credit,

  // Egress buffer of the port bridge
  output logic                          sink_egress_valid,
  output logic [FLIT_W-1:0]             sink_egress_data,
  output logic                          sink_egress_last,
  output logic                          sink_egress_reserved,
  input  logic [6:0]                    egress_sink_free,
  output logic                          sink_regs_drop,

  // Done responses
  output logic                          sink_gov_done_valid,
  output logic [STREAM_W-1:0]           sink_gov_done_stream,

  // Repair-loaded responses
  output logic                          sink_loaded_valid,
  output logic [TILE_INDEX_W-1:0]       sink_loaded_tile,
  output logic [3:0]                    sink_loaded_type,

  // Per-stream sums and egress drops
  output logic                          sink_stats_valid,
  output logic [STREAM_W-1:0]           sink_stats_stream,
  output logic                          sink_stats_drop,
  output logic [DONE_WORDS-1:0][31:0]   sink_stats_counts,

  // Paused responses to the governor
  output logic                          sink_gov_paused_valid,
  output logic [STREAM_W-1:0]           sink_gov_paused_stream,

  // Read data of reads issued inside the controller
  output fz_flit_t                      sink_comp_flit
);

  typedef enum logic [2:0] {
    SINK_IGNORE = 3'd0,
    SINK_EGRESS = 3'd1,
    SINK_DONE   = 3'd2,
    SINK_LOADED = 3'd3,
    SINK_DROP   = 3'd4,
    SINK_INTERNAL = 3'd5,
    SINK_PAUSED = 3'd6
  } sink_action_e;

  fz_flit_t                 flit_q;
  fz_header_t               header;
  fz_ucast_addr_t           source;
  fz_resp_field_t           field;
  sink_action_e             head_action;
  logic                     head_reserved;
  logic                     head_fits;
  logic                     head_counted;
  sink_action_e             action_q;
  logic [STREAM_W-1:0]      stream_q;
  logic [2:0]               word_q;
  logic [31:0]              done_q [DONE_WORDS];
  sink_action_e             action;
  fz_credit_t               credit_d;
  fz_credit_t               credit_q;

  // Capture the link and credit every flit straight back
  always_comb begin
    credit_d = '0;
    if (mesh_ctrl_flit.valid) begin
      credit_d[mesh_ctrl_flit.vc] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_q <= '0;
      credit_q <= '0;
    end else begin
      flit_q <= mesh_ctrl_flit;
      credit_q <= credit_d;
    end
  end

  // Send the credit from a flop, as every signal into the mesh leaves
  assign ctrl_mesh_credit = credit_q;

  // Classify a response at its header
  assign header = fz_header_t'(flit_q.data);
  assign source = fz_ucast_addr_t'(header.addressing);
  assign field = fz_resp_field_t'(source.field);
  assign head_fits = ({1'b0, egress_sink_free} >= 8'(header.length) + 8'd1);

  always_comb begin
    head_action = SINK_IGNORE;
    head_reserved = 1'b0;
    head_counted = 1'b0;
    if (header.pkt_class == CLASS_RESPONSE) begin
      case (field.subtype)
        RESP_FAIL: begin
          head_action = head_fits ? SINK_EGRESS : SINK_DROP;
          head_counted = 1'b1;
        end
        RESP_READ_DATA: begin
          if ((header.stream & TAG_INTERNAL) == '0) begin
            head_action = SINK_EGRESS;
            head_reserved = 1'b1;
          end else begin
            head_action = SINK_INTERNAL;
          end
        end
        RESP_WRITE_ACK: begin
          head_action = head_fits ? SINK_EGRESS : SINK_DROP;
        end
        RESP_DONE: begin
          head_action = SINK_DONE;
        end
        RESP_REPAIR_LOADED: begin
          head_action = SINK_LOADED;
        end
        RESP_PAUSED: begin
          head_action = SINK_PAUSED;
        end
        default: begin
          head_action = SINK_IGNORE;
        end
      endcase
    end
  end

  assign action = flit_q.head ? head_action : action_q;

  // Egress pushes follow the flits, never stalling
  assign sink_egress_valid = flit_q.valid && (action == SINK_EGRESS);
  assign sink_egress_data = flit_q.data;
  assign sink_egress_last = flit_q.tail;
  assign sink_egress_reserved = flit_q.head && head_reserved;

  // Internal read data passes straight on
  always_comb begin
    sink_comp_flit = flit_q;
    sink_comp_flit.valid = flit_q.valid && (action == SINK_INTERNAL);
  end

  // Packet context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_q <= SINK_IGNORE;
      stream_q <= '0;
      word_q <= '0;
    end else if (flit_q.valid) begin
      if (flit_q.head) begin
        action_q <= head_action;
        stream_q <= header.stream;
        word_q <= '0;
      end else if (word_q != 3'd7) begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  // Done payload words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int word = 0; word < DONE_WORDS; word++) begin
        done_q[word] <= '0;
      end
    end else if (flit_q.valid) begin
      for (int word = 0; word < DONE_WORDS; word++) begin
        if (flit_q.head) begin
          done_q[word] <= '0;
        end else if ((action_q == SINK_DONE) && (word_q == 3'(word))) begin
          done_q[word] <= flit_q.data;
        end
      end
    end
  end

  // Results to the governor, the distributor and the statistics
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_regs_drop <= 1'b0;
      sink_gov_done_valid <= 1'b0;
      sink_gov_done_stream <= '0;
      sink_loaded_valid <= 1'b0;
      sink_loaded_tile <= '0;
      sink_loaded_type <= '0;
      sink_stats_valid <= 1'b0;
      sink_stats_stream <= '0;
      sink_stats_drop <= 1'b0;
      sink_gov_paused_valid <= 1'b0;
      sink_gov_paused_stream <= '0;
    end else begin
      sink_gov_paused_valid <= flit_q.valid && flit_q.tail && (action == SINK_PAUSED);
      sink_gov_paused_stream <= flit_q.head ? header.stream : stream_q;
      sink_regs_drop <= flit_q.valid && flit_q.head && (head_action == SINK_DROP);
      sink_gov_done_valid <= flit_q.valid && flit_q.tail && (action == SINK_DONE);
      sink_gov_done_stream <= flit_q.head ? header.stream : stream_q;
      sink_loaded_valid <= flit_q.valid && flit_q.head && (head_action == SINK_LOADED);
      sink_loaded_tile <= tile_index(source.tx, source.ty);
      sink_loaded_type <= field.aux[3:0];
      sink_stats_valid <= flit_q.valid
                       && ((flit_q.head && (head_action == SINK_DROP) && head_counted)
                           || (flit_q.tail && (action == SINK_DONE)));
      sink_stats_stream <= flit_q.head ? header.stream : stream_q;
      sink_stats_drop <= flit_q.head;
    end
  end

  // Done sums, valid with the statistics pulse
  always_comb begin
    for (int word = 0; word < DONE_WORDS; word++) begin
      sink_stats_counts[word] = done_q[word];
    end
  end

endmodule
