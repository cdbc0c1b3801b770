// Stream intake cover points

module fz_stream_ingress_cover
  import fz_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               input_valid,
    input logic [        1:0] intake_state_q,
    input logic               flit_head,
    input fz_header_t         flit_header,
    input logic [STREAMS-1:0] allocated_q,
    input logic [STREAMS-1:0] closed_q,
    input logic [STREAMS-1:0] slots_ingress_room,
    input logic               ingress_reject_valid,
    input fz_stream_errors_t  stream_regs_errors
);

  logic reset_done;

  // Count nothing before the first reset ends, because every flop starts from a random value
  initial reset_done = 1'b0;
  always @(posedge rst_n) begin
    if ($time > 0) begin
      reset_done <= 1'b1;
    end
  end

  // Idle intake state, as the intake numbers it
  localparam logic [1:0] INTAKE_IDLE = 2'd0;

  logic data_head_waiting;
  logic stream_open;

  assign data_head_waiting = input_valid && (intake_state_q == INTAKE_IDLE) && flit_head &&
                             (flit_header.pkt_class == CLASS_SCAN);
  assign stream_open = allocated_q[flit_header.stream] && !closed_q[flit_header.stream];

  // Data packet held without a credit
  cover_held_without_credit: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    data_head_waiting && stream_open && !slots_ingress_room[flit_header.stream]);

  // OPEN rejected
  cover_open_rejected: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    ingress_reject_valid);

  // Ingress error causes of stream control
  cover_error_bad_command: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    stream_regs_errors.bad_command);
  cover_error_no_stream: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    stream_regs_errors.no_stream);

endmodule

bind fz_stream_ingress fz_stream_ingress_cover u_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .input_valid         (input_valid),
    .intake_state_q      (intake_state_q),
    .flit_head           (flit_head),
    .flit_header         (flit_header),
    .allocated_q         (allocated_q),
    .closed_q            (closed_q),
    .slots_ingress_room  (slots_ingress_room),
    .ingress_reject_valid(ingress_reject_valid),
    .stream_regs_errors  (stream_regs_errors)
);
