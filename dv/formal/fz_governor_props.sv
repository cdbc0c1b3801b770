// Governor budget properties

`ifndef SYNTHESIS

module fz_governor_props
  import fz_pkg::*;
#(
  localparam int unsigned SUM_W = BUDGET_W + STREAM_W + 1,
  localparam int unsigned QUEUE_PTR_W = $clog2(STREAMS),
  localparam int unsigned WEIGHT_STAGES = 4
) (
  input logic                             clk,
  input logic                             rst_n,
  // Only the budget fields of the status are checked.
  /* verilator lint_off UNUSEDSIGNAL */
  input fz_ctrl_status_t                  ctrl_regs_status,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [BUDGET_W:0]                charged_q,
  input logic [BUDGET_W:0]                pausing_q,
  input logic [BUDGET_W:0]                total_q,
  input logic [BUDGET_W-1:0]              live_q,
  input fz_stream_state_e                 state_q [STREAMS],
  input logic [STREAMS-1:0]               held_q,
  input logic [STREAMS-1:0][BUDGET_W-1:0] weight_q,
  input logic                             complete_pick_valid_q,
  input logic [STREAM_W-1:0]              complete_pick_stream_q,
  input logic [BUDGET_W-1:0]              complete_pick_weight_q,
  input logic                             clear_pick_valid_q,
  input logic [STREAM_W-1:0]              clear_pick_stream_q,
  input logic [BUDGET_W-1:0]              clear_pick_weight_q,
  input logic [STREAMS-1:0]               listed_q,
  input logic                             check_valid_q,
  input logic [STREAM_W-1:0]              check_stream_q,
  input logic [BUDGET_W-1:0]              check_weight_q,
  input logic [WEIGHT_STAGES-1:0]         weight_stage_valid_q,
  input logic [STREAM_W-1:0]              weight_stage_stream_q [WEIGHT_STAGES],
  input logic [STREAM_W-1:0]              queue_storage_q [STREAMS],
  input logic [QUEUE_PTR_W-1:0]           queue_write_ptr_q,
  input logic [QUEUE_PTR_W-1:0]           queue_read_ptr_q,
  input logic [STREAM_W:0]                queue_count_q
);

  logic [STREAMS-1:0] charged;
  logic [STREAMS-1:0] paused_or_pausing;
  logic [SUM_W-1:0]   charged_sum;
  logic [SUM_W-1:0]   pausing_sum;
  logic               pausing_is_sum;
  logic               total_is_both;
  logic [STREAMS-1:0] placed_once;
  logic [STREAMS-1:0] placed_queued;
  logic               budget_held;
  logic               total_in_live;
  logic               total_is_sum;
  logic               complete_charged;
  logic               held_in_error;
  logic               check_weight_current;
  logic               queue_pointers;
  logic               streams_placed;

  // Count charged and pausing streams
  always_comb begin
    charged_sum = '0;
    pausing_sum = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      charged[stream] = (state_q[stream] == STREAM_ADMITTED)
                     || ((state_q[stream] == STREAM_ERROR) && held_q[stream]);
      if (charged[stream]) begin
        charged_sum += SUM_W'(weight_q[stream]);
      end
      if (state_q[stream] == STREAM_PAUSING) begin
        pausing_sum += SUM_W'(weight_q[stream]);
      end
    end
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_pause_class
    assign paused_or_pausing[stream] = (state_q[stream] == STREAM_PAUSING)
                                    || (state_q[stream] == STREAM_PAUSED);
  end

  // Mark live entries of the weight queue
  logic [STREAMS-1:0] queue_live;

  always_comb begin
    for (int entry = 0; entry < STREAMS; entry++) begin
      logic [QUEUE_PTR_W-1:0] offset;
      offset = QUEUE_PTR_W'(entry) - queue_read_ptr_q;
      queue_live[entry] = ((STREAM_W + 1)'(offset) < queue_count_q);
    end
  end

  // Find each queued stream in the weight queue, the weight pipeline or the admission list
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_place
    logic [STREAM_W+1:0] places;

    always_comb begin
      places = '0;
      for (int entry = 0; entry < STREAMS; entry++) begin
        if (queue_live[entry] && (queue_storage_q[entry] == STREAM_W'(stream))) begin
          places++;
        end
      end
      for (int stage = 0; stage < WEIGHT_STAGES; stage++) begin
        if (weight_stage_valid_q[stage] && (weight_stage_stream_q[stage] == STREAM_W'(stream))) begin
          places++;
        end
      end
      if (listed_q[stream]) begin
        places++;
      end
    end

    assign placed_once[stream] = (places <= 1);
    assign placed_queued[stream] = (places == 0) || (state_q[stream] == STREAM_QUEUED);
  end

  // Budget invariant on the status the register file reads
  assign budget_held = (32'(ctrl_regs_status.admitted_weight) + 32'(ctrl_regs_status.pausing_weight)
                        <= 32'(ctrl_regs_status.live_budget));
  assign total_in_live = (32'(charged_q) + 32'(pausing_q) <= 32'(live_q));

  // Supporting invariants for induction
  assign total_is_sum = (SUM_W'(charged_q) == charged_sum);
  assign pausing_is_sum = (SUM_W'(pausing_q) == pausing_sum);
  assign total_is_both = (32'(total_q) == 32'(charged_q) + 32'(pausing_q));
  assign complete_charged = (!complete_pick_valid_q
                          || ((charged[complete_pick_stream_q] || paused_or_pausing[complete_pick_stream_q])
                              && (complete_pick_weight_q == weight_q[complete_pick_stream_q])))
                         && (!clear_pick_valid_q
                             || (!complete_pick_valid_q
                                 && (state_q[clear_pick_stream_q] == STREAM_ERROR)
                                 && held_q[clear_pick_stream_q]
                                 && (clear_pick_weight_q == weight_q[clear_pick_stream_q])));
  assign held_in_error = (held_q & ~charged) == '0;
  assign check_weight_current = !(check_valid_q && listed_q[check_stream_q])
                             || (check_weight_q == weight_q[check_stream_q]);
  assign queue_pointers = (queue_count_q <= (STREAM_W + 1)'(STREAMS))
                       && (queue_write_ptr_q == queue_read_ptr_q + QUEUE_PTR_W'(queue_count_q));
  assign streams_placed = (&placed_once) && (&placed_queued);

`ifdef FORMAL
  // Check the current state, so the induction step assumes the invariants on it
  always @* begin
    if (rst_n) begin
      f_budget: assert (budget_held);
      f_total_in_live: assert (total_in_live);
      f_total_is_sum: assert (total_is_sum);
      f_pausing_is_sum: assert (pausing_is_sum);
      f_total_is_both: assert (total_is_both);
      f_complete_charged: assert (complete_charged);
      f_streams_placed: assert (streams_placed);
      f_held_in_error: assert (held_in_error);
      f_check_weight: assert (check_weight_current);
      f_queue_pointers: assert (queue_pointers);
    end
  end
`else
  p_budget: assert property (@(posedge clk) disable iff (!rst_n) budget_held);
  p_total_in_live: assert property (@(posedge clk) disable iff (!rst_n) total_in_live);
  p_total_is_sum: assert property (@(posedge clk) disable iff (!rst_n) total_is_sum);
  p_pausing_is_sum: assert property (@(posedge clk) disable iff (!rst_n) pausing_is_sum);
  p_total_is_both: assert property (@(posedge clk) disable iff (!rst_n) total_is_both);
  p_complete_charged: assert property (@(posedge clk) disable iff (!rst_n) complete_charged);
  p_streams_placed: assert property (@(posedge clk) disable iff (!rst_n) streams_placed);
  p_held_in_error: assert property (@(posedge clk) disable iff (!rst_n) held_in_error);
  p_check_weight: assert property (@(posedge clk) disable iff (!rst_n) check_weight_current);
  p_queue_pointers: assert property (@(posedge clk) disable iff (!rst_n) queue_pointers);
`endif

endmodule

bind fz_governor fz_governor_props u_props (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .ctrl_regs_status      (ctrl_regs_status),
  .charged_q             (charged_q),
  .pausing_q             (pausing_q),
  .total_q               (total_q),
  .live_q                (live_q),
  .state_q               (state_q),
  .held_q                (held_q),
  .weight_q              (weight_q),
  .complete_pick_valid_q (complete_pick_valid_q),
  .complete_pick_stream_q(complete_pick_stream_q),
  .complete_pick_weight_q(complete_pick_weight_q),
  .clear_pick_valid_q    (clear_pick_valid_q),
  .clear_pick_stream_q   (clear_pick_stream_q),
  .clear_pick_weight_q   (clear_pick_weight_q),
  .listed_q              (u_admit.listed_q),
  .check_valid_q         (u_admit.check_valid_q),
  .check_stream_q        (u_admit.check_stream_q),
  .check_weight_q        (u_admit.check_weight_q),
  .weight_stage_valid_q  (u_weight.stage_valid_q),
  .weight_stage_stream_q (u_weight.stage_stream_q),
  .queue_storage_q       (u_weight.u_queue.storage_q),
  .queue_write_ptr_q     (u_weight.u_queue.write_ptr_q),
  .queue_read_ptr_q      (u_weight.u_queue.read_ptr_q),
  .queue_count_q         (u_weight.u_queue.count_q)
);

`endif
