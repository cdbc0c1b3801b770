// Stream control

module fz_stream_ctrl
  import fz_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,

  // Stream packets from the port bridge
  input  logic                           bridge_stream_valid,
  output logic                           stream_bridge_ready,
  input  logic [FLIT_W-1:0]              bridge_stream_data,
  input  logic                           bridge_stream_head,
  input  logic                           bridge_stream_tail,

  // Register packets from the port bridge
  input  logic                           bridge_inject_valid,
  output logic                           inject_bridge_ready,
  input  logic [FLIT_W-1:0]              bridge_inject_data,
  input  logic                           bridge_inject_head,
  input  logic                           bridge_inject_tail,

  // Repair packets
  input  logic                           dist_inject_valid,
  output logic                           inject_dist_ready,
  input  logic [FLIT_W-1:0]              dist_inject_data,
  input  logic                           dist_inject_head,
  input  logic                           dist_inject_tail,

  // Router (0,0) West input
  output fz_flit_t                       ctrl_mesh_flit,
  input  fz_credit_t                     mesh_ctrl_credit,

  // Credits and events to egress
  output logic                           msg_egress_valid,
  input  logic                           egress_msg_ready,
  output fz_egress_msg_t                 msg_egress_msg,
  input  logic                           egress_msg_held,

  // Registers
  output fz_stream_errors_t              stream_regs_errors,
  input  fz_reg_req_t                    regs_stream_req,
  output fz_reg_rsp_t                    stream_regs_rsp,

  // Response sums from the sink
  input  logic                           sink_stats_valid,
  input  logic [STREAM_W-1:0]            sink_stats_stream,
  input  logic                           sink_stats_drop,
  input  logic [4:0][31:0]               sink_stats_counts,

  // Governor
  output logic                           stream_gov_open_valid,
  output logic [STREAM_W-1:0]            stream_gov_open_stream,
  output fz_mcast_addr_t                 stream_gov_open_addr,
  output logic [WEIGHT_W-1:0]            stream_gov_open_weight,
  output logic                           stream_gov_open_mbist,
  output logic                           stream_gov_end_valid,
  output logic [STREAM_W-1:0]            stream_gov_end_stream,
  input  logic                           gov_stream_admit_valid,
  input  logic [STREAM_W-1:0]            gov_stream_admit_stream,
  input  logic                           gov_stream_abort_valid,
  input  logic [STREAM_W-1:0]            gov_stream_abort_stream,
  input  logic                           gov_stream_release_valid,
  input  logic [STREAM_W-1:0]            gov_stream_release_stream,
  input  logic                           gov_done_valid,
  input  logic [STREAM_W-1:0]            gov_done_stream,
  input  logic                           gov_error_valid,
  input  logic [STREAM_W-1:0]            gov_error_stream,
  input  logic                           gov_stream_pause_valid,
  input  logic [STREAM_W-1:0]            gov_stream_pause_stream,
  input  logic                           gov_stream_resume_valid,
  input  logic [STREAM_W-1:0]            gov_stream_resume_stream,
  input  logic                           gov_paused_valid,
  input  logic [STREAM_W-1:0]            gov_paused_stream,
  output logic [STREAMS-1:0]             msg_gov_paused_busy,
  output logic [STREAM_W-1:0]            stats_stream,
  input  fz_stream_state_e               gov_stats_state,
  input  logic                           gov_stats_held,
  input  logic [8:0]                     gov_stats_done_left,
  input  logic [31:0]                    gov_stats_admit_stamp,
  input  logic [31:0]                    gov_stats_end_stamp,
  input  logic [31:0]                    gov_stats_now,
  input  logic [BUDGET_W-1:0]            gov_stats_weight,
  input  logic [31:0]                    gov_stats_paused_cycles,
  input  logic                           gov_stats_flagged,
  output logic                           stats_gov_clear_valid,
  output logic [STREAM_W-1:0]            stats_gov_clear_stream
);

  localparam int unsigned DESC_W = 1 + 4 + STREAM_W + 2 + 3;
  localparam int unsigned ROW_W = 10;

  fz_mcast_addr_t [STREAMS-1:0]   table_addr;
  fz_stream_word0_t [STREAMS-1:0] table_word0;
  fz_stream_word1_t [STREAMS-1:0] table_word1;
  logic [STREAMS-1:0]             table_allocated;
  logic [STREAMS-1:0]             table_closed;
  logic [STREAMS-1:0]             table_mbist;

  logic                           ingress_open_valid;
  logic [STREAM_W-1:0]            ingress_open_stream;
  logic                           ingress_reject_valid;
  logic [STREAM_W-1:0]            ingress_reject_stream;
  logic [STREAMS-1:0]             msg_ingress_busy;

  logic                           ingress_slots_alloc_valid;
  logic [STREAM_W-1:0]            ingress_slots_alloc_stream;
  logic [2:0]                     ingress_slots_alloc_length;
  logic [STREAMS-1:0]             slots_room;
  logic [STREAMS-1:0][1:0]        slots_write_slot;
  logic [STREAMS-1:0]             slots_ready;
  logic [STREAMS-1:0]             slots_empty;
  logic [STREAMS-1:0][1:0]        slots_head_slot;
  logic [STREAMS-1:0][2:0]        slots_head_length;
  logic [STREAMS-1:0][2:0]        slots_used;

  logic                           ingress_buffer_valid;
  logic                           buffer_ingress_ready;
  logic                           ingress_buffer_write;
  logic [ROW_W-1:0]               ingress_buffer_row;
  logic [2*FLIT_W-1:0]            ingress_buffer_data;
  logic                           ingress_buffer_last;
  logic [STREAM_W-1:0]            ingress_buffer_stream;
  logic                           buffer_slots_complete_valid;
  logic [STREAM_W-1:0]            buffer_slots_complete_stream;
  logic                           buffer_read_phase;
  logic                           inject_buffer_read;
  logic [ROW_W-1:0]               inject_buffer_row;
  logic [2*FLIT_W-1:0]            buffer_inject_data;

  logic [STREAMS-1:0]             sched_slots_grant;
  logic [STREAMS-1:0]             sched_pace_start;
  logic [STREAMS-1:0]             sched_pace_add;
  logic [2:0]                     sched_pace_add_words;
  logic [STREAMS-1:0]             pace_sched_ok;
  logic                           sched_inject_valid;
  logic                           inject_sched_ready;
  logic [DESC_W-1:0]              sched_inject_desc;
  logic [STREAMS-1:0]             sched_end_sent;
  logic [STREAMS-1:0]             sched_abort_pending;
  logic [STREAMS-1:0]             number_busy;

  logic                           inject_slots_free_valid;
  logic [STREAM_W-1:0]            inject_slots_free_stream;
  logic                           inject_setup_valid;
  logic [STREAM_W-1:0]            inject_setup_stream;
  logic                           inject_resume_valid;
  logic [STREAM_W-1:0]            inject_resume_stream;
  logic                           inject_link_valid;
  logic                           link_inject_ready;
  logic                           inject_link_head;
  logic                           inject_link_tail;
  logic [FLIT_W-1:0]              inject_link_data;
  logic [3:0]                     inject_queue_count;
  logic [31:0]                    inject_stats_packets;
  logic [31:0]                    inject_stats_flits;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] link_credits;
  logic [2:0]                     stats_event_count;
  logic [1:0]                     slice_in_valid;
  logic [1:0]                     slice_in_ready;
  logic [1:0][FLIT_W+1:0]         slice_in_flit;
  logic [1:0]                     slice_out_valid;
  logic [1:0]                     slice_out_ready;
  logic [1:0][FLIT_W+1:0]         slice_out_flit;
  logic                           slice_bridge_head;
  logic                           slice_bridge_tail;
  logic [FLIT_W-1:0]              slice_bridge_data;
  logic                           slice_dist_head;
  logic                           slice_dist_tail;
  logic [FLIT_W-1:0]              slice_dist_data;

  // Commands and data intake
  fz_stream_ingress u_ingress (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .bridge_stream_valid       (bridge_stream_valid),
    .stream_bridge_ready       (stream_bridge_ready),
    .bridge_stream_data        (bridge_stream_data),
    .bridge_stream_head        (bridge_stream_head),
    .bridge_stream_tail        (bridge_stream_tail),
    .slots_ingress_room        (slots_room),
    .slots_ingress_slot        (slots_write_slot),
    .ingress_slots_alloc_valid (ingress_slots_alloc_valid),
    .ingress_slots_alloc_stream(ingress_slots_alloc_stream),
    .ingress_slots_alloc_length(ingress_slots_alloc_length),
    .ingress_buffer_valid      (ingress_buffer_valid),
    .buffer_ingress_ready      (buffer_ingress_ready),
    .ingress_buffer_write      (ingress_buffer_write),
    .ingress_buffer_row        (ingress_buffer_row),
    .ingress_buffer_data       (ingress_buffer_data),
    .ingress_buffer_last       (ingress_buffer_last),
    .ingress_buffer_stream     (ingress_buffer_stream),
    .table_addr                (table_addr),
    .table_word0               (table_word0),
    .table_word1               (table_word1),
    .table_allocated           (table_allocated),
    .table_closed              (table_closed),
    .ingress_open_valid        (ingress_open_valid),
    .ingress_open_stream       (ingress_open_stream),
    .ingress_reject_valid      (ingress_reject_valid),
    .ingress_reject_stream     (ingress_reject_stream),
    .stream_regs_errors        (stream_regs_errors),
    .msg_ingress_busy          (number_busy),
    .gov_stream_release_valid  (gov_stream_release_valid),
    .gov_stream_release_stream (gov_stream_release_stream)
  );

  // Slot bookkeeping
  fz_stream_slots u_slots (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .ingress_open_valid          (ingress_open_valid),
    .ingress_open_stream         (ingress_open_stream),
    .ingress_slots_alloc_valid   (ingress_slots_alloc_valid),
    .ingress_slots_alloc_stream  (ingress_slots_alloc_stream),
    .ingress_slots_alloc_length  (ingress_slots_alloc_length),
    .buffer_slots_complete_valid (buffer_slots_complete_valid),
    .buffer_slots_complete_stream(buffer_slots_complete_stream),
    .sched_slots_grant           (sched_slots_grant),
    .inject_slots_free_valid     (inject_slots_free_valid),
    .inject_slots_free_stream    (inject_slots_free_stream),
    .slots_room                  (slots_room),
    .slots_write_slot            (slots_write_slot),
    .slots_ready                 (slots_ready),
    .slots_empty                 (slots_empty),
    .slots_head_slot             (slots_head_slot),
    .slots_head_length           (slots_head_length),
    .slots_used                  (slots_used)
  );

  // Buffer banks
  fz_stream_buffer u_buffer (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .ingress_buffer_valid        (ingress_buffer_valid),
    .buffer_ingress_ready        (buffer_ingress_ready),
    .ingress_buffer_write        (ingress_buffer_write),
    .ingress_buffer_row          (ingress_buffer_row),
    .ingress_buffer_data         (ingress_buffer_data),
    .ingress_buffer_last         (ingress_buffer_last),
    .ingress_buffer_stream       (ingress_buffer_stream),
    .buffer_slots_complete_valid (buffer_slots_complete_valid),
    .buffer_slots_complete_stream(buffer_slots_complete_stream),
    .buffer_read_phase           (buffer_read_phase),
    .inject_buffer_read          (inject_buffer_read),
    .inject_buffer_row           (inject_buffer_row),
    .buffer_inject_data          (buffer_inject_data)
  );

  // Pacing
  fz_stream_pace u_pace (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .table_word0            (table_word0),
    .table_word1            (table_word1),
    .ingress_open_valid     (ingress_open_valid),
    .ingress_open_stream    (ingress_open_stream),
    .sched_pace_start       (sched_pace_start),
    .sched_pace_add         (sched_pace_add),
    .sched_pace_add_words   (sched_pace_add_words),
    .pace_sched_ok          (pace_sched_ok)
  );

  // Scheduler
  fz_stream_sched u_sched (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ingress_open_valid       (ingress_open_valid),
    .ingress_open_stream      (ingress_open_stream),
    .gov_stream_admit_valid   (gov_stream_admit_valid),
    .gov_stream_admit_stream  (gov_stream_admit_stream),
    .gov_stream_abort_valid   (gov_stream_abort_valid),
    .gov_stream_abort_stream  (gov_stream_abort_stream),
    .gov_stream_release_valid (gov_stream_release_valid),
    .gov_stream_release_stream(gov_stream_release_stream),
    .gov_stream_pause_valid   (gov_stream_pause_valid),
    .gov_stream_pause_stream  (gov_stream_pause_stream),
    .gov_stream_resume_valid  (gov_stream_resume_valid),
    .gov_stream_resume_stream (gov_stream_resume_stream),
    .table_closed             (table_closed),
    .table_mbist              (table_mbist),
    .slots_ready              (slots_ready),
    .slots_empty              (slots_empty),
    .slots_head_slot          (slots_head_slot),
    .slots_head_length        (slots_head_length),
    .pace_sched_ok            (pace_sched_ok),
    .sched_slots_grant        (sched_slots_grant),
    .sched_pace_start         (sched_pace_start),
    .sched_pace_add           (sched_pace_add),
    .sched_pace_add_words     (sched_pace_add_words),
    .sched_inject_valid       (sched_inject_valid),
    .inject_sched_ready       (inject_sched_ready),
    .sched_inject_desc        (sched_inject_desc),
    .sched_end_sent           (sched_end_sent),
    .sched_abort_pending      (sched_abort_pending)
  );

  // Packet assembly
  fz_stream_inject u_inject (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ingress_open_valid      (ingress_open_valid),
    .ingress_open_stream     (ingress_open_stream),
    .sched_inject_valid      (sched_inject_valid),
    .inject_sched_ready      (inject_sched_ready),
    .sched_inject_desc       (sched_inject_desc),
    .table_addr              (table_addr),
    .table_word0             (table_word0),
    .table_word1             (table_word1),
    .buffer_read_phase       (buffer_read_phase),
    .inject_buffer_read      (inject_buffer_read),
    .inject_buffer_row       (inject_buffer_row),
    .buffer_inject_data      (buffer_inject_data),
    .inject_slots_free_valid (inject_slots_free_valid),
    .inject_slots_free_stream(inject_slots_free_stream),
    .inject_setup_valid      (inject_setup_valid),
    .inject_setup_stream     (inject_setup_stream),
    .inject_resume_valid     (inject_resume_valid),
    .inject_resume_stream    (inject_resume_stream),
    .inject_end_valid        (stream_gov_end_valid),
    .inject_end_stream       (stream_gov_end_stream),
    .inject_link_valid       (inject_link_valid),
    .link_inject_ready       (link_inject_ready),
    .inject_link_head        (inject_link_head),
    .inject_link_tail        (inject_link_tail),
    .inject_link_data        (inject_link_data),
    .inject_queue_count      (inject_queue_count),
    .stats_stream            (stats_stream),
    .inject_stats_packets    (inject_stats_packets),
    .inject_stats_flits      (inject_stats_flits)
  );

  // Register the packets of the bridge and the distributor before the link, each in a
  // two-word queue. Its ready comes from a flop, a word can pass in every cycle, and the
  // link's send only moves the read side, never the stored words.
  assign slice_in_valid = {dist_inject_valid, bridge_inject_valid};
  assign slice_in_flit = {{dist_inject_head, dist_inject_tail, dist_inject_data},
                          {bridge_inject_head, bridge_inject_tail, bridge_inject_data}};

  for (genvar slice = 0; slice < 2; slice++) begin : g_slice
    logic [FLIT_W+1:0] word_q [2];
    logic              write_q;
    logic              read_q;
    logic [1:0]        count_q;
    logic              accept;
    logic              take;

    assign accept = slice_in_valid[slice] && (count_q != 2'd2);
    assign take = (count_q != 2'd0) && slice_out_ready[slice];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_q[0] <= '0;
        word_q[1] <= '0;
      end else if (accept) begin
        word_q[write_q] <= slice_in_flit[slice];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q <= 1'b0;
        read_q <= 1'b0;
        count_q <= '0;
      end else begin
        write_q <= write_q ^ accept;
        read_q <= read_q ^ take;
        count_q <= count_q + 2'(accept) - 2'(take);
      end
    end

    assign slice_in_ready[slice] = (count_q != 2'd2);
    assign slice_out_valid[slice] = (count_q != 2'd0);
    assign slice_out_flit[slice] = word_q[read_q];
  end

  assign inject_bridge_ready = slice_in_ready[0];
  assign inject_dist_ready = slice_in_ready[1];
  assign {slice_bridge_head, slice_bridge_tail, slice_bridge_data} = slice_out_flit[0];
  assign {slice_dist_head, slice_dist_tail, slice_dist_data} = slice_out_flit[1];

  // Link into the mesh
  fz_stream_link u_link (
    .clk                (clk),
    .rst_n              (rst_n),
    .inject_link_valid  (inject_link_valid),
    .link_inject_ready  (link_inject_ready),
    .inject_link_head   (inject_link_head),
    .inject_link_tail   (inject_link_tail),
    .inject_link_data   (inject_link_data),
    .bridge_inject_valid(slice_out_valid[0]),
    .inject_bridge_ready(slice_out_ready[0]),
    .bridge_inject_data (slice_bridge_data),
    .bridge_inject_head (slice_bridge_head),
    .bridge_inject_tail (slice_bridge_tail),
    .dist_inject_valid  (slice_out_valid[1]),
    .inject_dist_ready  (slice_out_ready[1]),
    .dist_inject_data   (slice_dist_data),
    .dist_inject_head   (slice_dist_head),
    .dist_inject_tail   (slice_dist_tail),
    .ctrl_mesh_flit     (ctrl_mesh_flit),
    .mesh_ctrl_credit   (mesh_ctrl_credit),
    .link_credits       (link_credits)
  );

  // Credits and events
  fz_stream_msg u_msg (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .inject_setup_valid      (inject_setup_valid),
    .inject_setup_stream     (inject_setup_stream),
    .inject_resume_valid     (inject_resume_valid),
    .inject_resume_stream    (inject_resume_stream),
    .gov_paused_valid        (gov_paused_valid),
    .gov_paused_stream       (gov_paused_stream),
    .inject_slots_free_valid (inject_slots_free_valid),
    .inject_slots_free_stream(inject_slots_free_stream),
    .ingress_reject_valid    (ingress_reject_valid),
    .ingress_reject_stream   (ingress_reject_stream),
    .gov_done_valid          (gov_done_valid),
    .gov_done_stream         (gov_done_stream),
    .gov_error_valid         (gov_error_valid),
    .gov_error_stream        (gov_error_stream),
    .msg_egress_valid        (msg_egress_valid),
    .egress_msg_ready        (egress_msg_ready),
    .msg_egress_msg          (msg_egress_msg),
    .egress_msg_held         (egress_msg_held),
    .msg_ingress_busy        (msg_ingress_busy),
    .msg_gov_paused_busy     (msg_gov_paused_busy)
  );

  // Statistics and register window
  fz_stream_stats u_stats (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_stream_req       (regs_stream_req),
    .stream_regs_rsp       (stream_regs_rsp),
    .ingress_open_valid    (ingress_open_valid),
    .ingress_open_stream   (ingress_open_stream),
    .sink_stats_valid      (sink_stats_valid),
    .sink_stats_stream     (sink_stats_stream),
    .sink_stats_drop       (sink_stats_drop),
    .sink_stats_counts     (sink_stats_counts),
    .stats_stream          (stats_stream),
    .table_closed          (table_closed),
    .sched_end_sent        (sched_end_sent),
    .slots_used            (slots_used),
    .inject_stats_packets  (inject_stats_packets),
    .inject_stats_flits    (inject_stats_flits),
    .gov_stats_state       (gov_stats_state),
    .gov_stats_held        (gov_stats_held),
    .gov_stats_done_left   (gov_stats_done_left),
    .gov_stats_admit_stamp (gov_stats_admit_stamp),
    .gov_stats_end_stamp   (gov_stats_end_stamp),
    .gov_stats_now         (gov_stats_now),
    .gov_stats_weight      (gov_stats_weight),
    .gov_stats_paused_cycles(gov_stats_paused_cycles),
    .gov_stats_flagged     (gov_stats_flagged),
    .stats_gov_clear_valid (stats_gov_clear_valid),
    .stats_gov_clear_stream(stats_gov_clear_stream),
    .stats_event_count     (stats_event_count)
  );

  // A stream number stays taken while its messages wait for egress or its abort marker waits
  assign number_busy = msg_ingress_busy | sched_abort_pending;

  // Open request to the governor
  assign stream_gov_open_valid = ingress_open_valid;
  assign stream_gov_open_stream = ingress_open_stream;
  assign stream_gov_open_addr = table_addr[ingress_open_stream];
  assign stream_gov_open_weight = table_word0[ingress_open_stream].weight;
  assign stream_gov_open_mbist = (table_word0[ingress_open_stream].mode == MODE_MBIST);

  // Mode of each stream for the pause rule
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_mode
    assign table_mbist[stream] = (table_word0[stream].mode == MODE_MBIST);
  end

endmodule
