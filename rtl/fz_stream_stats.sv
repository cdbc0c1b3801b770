// Per-stream statistics and stream register window

module fz_stream_stats
  import fz_pkg::*;
#(
  localparam int unsigned COUNT_WORDS = 6,
  localparam int unsigned DONE_WORDS = 5
) (
  input  logic                              clk,
  input  logic                              rst_n,

  // Register window
  input  fz_reg_req_t                       regs_stream_req,
  output fz_reg_rsp_t                       stream_regs_rsp,

  // Stream opened, its counters start from zero
  input  logic                              ingress_open_valid,
  input  logic [STREAM_W-1:0]               ingress_open_stream,

  // Response sums and egress drops from the sink
  input  logic                              sink_stats_valid,
  input  logic [STREAM_W-1:0]               sink_stats_stream,
  input  logic                              sink_stats_drop,
  input  logic [DONE_WORDS-1:0][31:0]       sink_stats_counts,

  // Lookups of the addressed stream
  output logic [STREAM_W-1:0]               stats_stream,
  input  logic [STREAMS-1:0]                table_closed,
  input  logic [STREAMS-1:0]                sched_end_sent,
  input  logic [STREAMS-1:0][2:0]           slots_used,
  input  logic [31:0]                       inject_stats_packets,
  input  logic [31:0]                       inject_stats_flits,
  input  fz_stream_state_e                  gov_stats_state,
  input  logic                              gov_stats_held,
  input  logic [8:0]                        gov_stats_done_left,
  input  logic [31:0]                       gov_stats_admit_stamp,
  input  logic [31:0]                       gov_stats_end_stamp,
  input  logic [31:0]                       gov_stats_now,
  input  logic [BUDGET_W-1:0]               gov_stats_weight,
  input  logic [31:0]                       gov_stats_paused_cycles,
  input  logic                              gov_stats_flagged,

  // Release of a stream in error by a write of 0 to its state word
  output logic                              stats_gov_clear_valid,
  output logic [STREAM_W-1:0]               stats_gov_clear_stream,

  // Event queue depth for the checker
  output logic [2:0]                        stats_event_count
);

  localparam int unsigned EVENT_W = 1 + STREAM_W + DONE_WORDS * 32;
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned ROW_W = COUNT_WORDS * 32;
  localparam int unsigned COUNT_DROPS = 4;
  localparam int unsigned COUNT_CAPTURE_ERRORS = 5;

  typedef enum logic [1:0] {
    ACCESS_IDLE   = 2'd0,
    ACCESS_LOOKUP = 2'd1,
    ACCESS_ANSWER = 2'd2,
    ACCESS_HOLD   = 2'd3
  } access_state_e;

  typedef struct packed {
    logic                          drop;
    logic [STREAM_W-1:0]           stream;
    logic [DONE_WORDS-1:0][31:0]   counts;
  } event_t;

  event_t                  event_in;
  event_t                  event_out;
  logic                    event_valid;
  logic                    event_read;

  logic                    clear_q;
  logic [STREAM_W-1:0]     clear_stream_q;
  logic [STREAMS-1:0]      opened_q;

  logic                    update_q;
  event_t                  update_event_q;
  logic [ROW_W-1:0]        update_row;

  access_state_e           access_state_q;
  logic [STREAM_W-1:0]     access_stream_q;
  logic [3:0]              access_word_q;
  logic                    access_write_q;
  logic [31:0]             access_wdata_q;
  logic                    access_read;

  fz_stream_state_e        look_state_q;
  logic                    look_held_q;
  logic [8:0]              look_done_left_q;
  logic [31:0]             look_admit_q;
  logic [31:0]             look_end_q;
  logic [31:0]             look_now_q;
  logic [BUDGET_W-1:0]     look_weight_q;
  logic [31:0]             look_paused_q;
  logic                    look_flagged_q;
  logic [31:0]             look_packets_q;
  logic [31:0]             look_flits_q;
  logic                    look_closed_q;
  logic                    look_end_sent_q;
  logic [2:0]              look_used_q;
  logic                    look_opened_q;

  logic                    ram_enable;
  logic                    ram_write;
  logic [STREAM_W-1:0]     ram_addr;
  logic [ROW_W-1:0]        ram_wdata;
  logic [ROW_W-1:0]        ram_rdata;

  logic [31:0]             admitted_cycles;
  logic [31:0]             cycles_to_now;
  logic [31:0]             cycles_to_end;
  logic [31:0]             answer_data;
  logic                    answer_error;
  logic                    clear_ok;
  fz_reg_rsp_t             rsp_q;

  assign event_in.drop = sink_stats_drop;
  assign event_in.stream = sink_stats_stream;
  assign event_in.counts = sink_stats_counts;

  // Response events wait here for the counter RAM
  fz_fifo #(
    .WIDTH(EVENT_W),
    .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (sink_stats_valid),
    .in_ready (),
    .in_data  (event_in),
    .out_valid(event_valid),
    .out_ready(event_read),
    .out_data (event_out),
    .count    (stats_event_count)
  );

  // Counter RAM port: finish an update, then a clear, then an event, then a register read
  assign event_read = event_valid && !update_q && !clear_q;
  assign access_read = (access_state_q == ACCESS_LOOKUP) && !update_q && !clear_q && !event_valid;

  always_comb begin
    ram_enable = 1'b1;
    ram_write = 1'b0;
    ram_addr = access_stream_q;
    ram_wdata = update_row;
    if (update_q) begin
      ram_write = 1'b1;
      ram_addr = update_event_q.stream;
    end else if (clear_q) begin
      ram_write = 1'b1;
      ram_addr = clear_stream_q;
      ram_wdata = '0;
    end else if (event_read) begin
      ram_addr = event_out.stream;
    end else if (!access_read) begin
      ram_enable = 1'b0;
    end
  end

  fz_ram_sp #(
    .WIDTH(ROW_W),
    .DEPTH(STREAMS)
  ) u_counters (
    .clk   (clk),
    .enable(ram_enable),
    .write (ram_write),
    .addr  (ram_addr),
    .wdata (ram_wdata),
    .rdata (ram_rdata)
  );

  // Add an event to the row just read
  always_comb begin
    update_row = ram_rdata;
    if (update_event_q.drop) begin
      update_row[COUNT_DROPS*32+:32] = ram_rdata[COUNT_DROPS*32+:32] + 32'd1;
    end else begin
      for (int word = 0; word < 4; word++) begin
        update_row[word*32+:32] = ram_rdata[word*32+:32] + update_event_q.counts[word];
      end
      update_row[COUNT_CAPTURE_ERRORS*32+:32] = ram_rdata[COUNT_CAPTURE_ERRORS*32+:32]
                                              + update_event_q.counts[4];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= 1'b0;
      update_event_q <= '0;
    end else begin
      update_q <= event_read && opened_q[event_out.stream];
      if (event_read) begin
        update_event_q <= event_out;
      end
    end
  end

  // Clears at OPEN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
      clear_stream_q <= '0;
      opened_q <= '0;
    end else begin
      if (ingress_open_valid) begin
        clear_q <= 1'b1;
        clear_stream_q <= ingress_open_stream;
        opened_q[ingress_open_stream] <= 1'b1;
      end else if (!update_q) begin
        clear_q <= 1'b0;
      end
    end
  end

  // Register access sequence
  assign stats_stream = access_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_state_q <= ACCESS_IDLE;
      access_stream_q <= '0;
      access_word_q <= '0;
      access_write_q <= 1'b0;
      access_wdata_q <= '0;
    end else begin
      case (access_state_q)
        ACCESS_IDLE: begin
          if (regs_stream_req.valid) begin
            access_state_q <= ACCESS_LOOKUP;
            access_stream_q <= regs_stream_req.addr[11:6];
            access_word_q <= regs_stream_req.addr[5:2];
            access_write_q <= regs_stream_req.write;
            access_wdata_q <= regs_stream_req.wdata;
          end
        end
        ACCESS_LOOKUP: begin
          if (access_read) begin
            access_state_q <= ACCESS_ANSWER;
          end
        end
        ACCESS_ANSWER: begin
          access_state_q <= ACCESS_HOLD;
        end
        default: begin
          access_state_q <= ACCESS_IDLE;
        end
      endcase
    end
  end

  // Lookups of the addressed stream
  always_ff @(posedge clk) begin
    if (access_read) begin
      look_state_q <= gov_stats_state;
      look_held_q <= gov_stats_held;
      look_done_left_q <= gov_stats_done_left;
      look_admit_q <= gov_stats_admit_stamp;
      look_end_q <= gov_stats_end_stamp;
      look_now_q <= gov_stats_now;
      look_weight_q <= gov_stats_weight;
      look_paused_q <= gov_stats_paused_cycles;
      look_flagged_q <= gov_stats_flagged;
      look_packets_q <= inject_stats_packets;
      look_flits_q <= inject_stats_flits;
      look_closed_q <= table_closed[access_stream_q];
      look_end_sent_q <= sched_end_sent[access_stream_q];
      look_used_q <= slots_used[access_stream_q];
      look_opened_q <= opened_q[access_stream_q];
    end
  end

  // Admitted cycles from the admission and release stamps. Both differences are formed
  // and the state chooses one, so that no select sits in front of a subtraction.
  assign cycles_to_now = look_now_q - look_admit_q;
  assign cycles_to_end = look_end_q - look_admit_q;

  always_comb begin
    admitted_cycles = '0;
    case (look_state_q)
      STREAM_ADMITTED, STREAM_PAUSING, STREAM_PAUSED: begin
        admitted_cycles = cycles_to_now;
      end
      STREAM_ERROR: begin
        admitted_cycles = look_held_q ? cycles_to_now : cycles_to_end;
      end
      STREAM_DONE: begin
        admitted_cycles = cycles_to_end;
      end
      default: begin
        admitted_cycles = '0;
      end
    endcase
  end

  // Word select
  always_comb begin
    answer_data = '0;
    case (access_word_q)
      4'd0: begin
        answer_data[2:0] = look_state_q;
        answer_data[3] = look_closed_q;
        answer_data[4] = look_end_sent_q;
        answer_data[7:5] = look_used_q;
        answer_data[8] = look_held_q;
        answer_data[9] = look_flagged_q;
        answer_data[24:16] = look_done_left_q;
      end
      4'd1: answer_data = look_packets_q;
      4'd2: answer_data = look_flits_q;
      4'd3: answer_data = admitted_cycles;
      4'd4: answer_data = look_paused_q;
      4'd5: answer_data = look_opened_q ? ram_rdata[0*32+:32] : '0;
      4'd6: answer_data = look_opened_q ? ram_rdata[1*32+:32] : '0;
      4'd7: answer_data = look_opened_q ? ram_rdata[2*32+:32] : '0;
      4'd8: answer_data = look_opened_q ? ram_rdata[3*32+:32] : '0;
      4'd9: answer_data = look_opened_q ? ram_rdata[COUNT_DROPS*32+:32] : '0;
      4'd10: answer_data = look_opened_q ? ram_rdata[COUNT_CAPTURE_ERRORS*32+:32] : '0;
      4'd11: answer_data = 32'(look_weight_q);
      default: answer_data = '0;
    endcase
  end

  assign clear_ok = (access_word_q == 4'd0) && (access_wdata_q == '0)
                 && (look_state_q == STREAM_ERROR) && look_held_q;
  assign answer_error = access_write_q && !clear_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
      stats_gov_clear_valid <= 1'b0;
      stats_gov_clear_stream <= '0;
    end else begin
      rsp_q.ready <= (access_state_q == ACCESS_ANSWER);
      rsp_q.error <= (access_state_q == ACCESS_ANSWER) && answer_error;
      rsp_q.rdata <= (access_state_q == ACCESS_ANSWER) && !access_write_q ? answer_data : '0;
      stats_gov_clear_valid <= (access_state_q == ACCESS_ANSWER) && access_write_q && clear_ok;
      stats_gov_clear_stream <= access_stream_q;
    end
  end

  assign stream_regs_rsp = rsp_q;

endmodule
