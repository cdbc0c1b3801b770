// Stream buffer banks

module fz_stream_buffer
  import fz_pkg::*;
#(
  localparam int unsigned ROW_W = 10
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // Payload pairs from intake
  input  logic                    ingress_buffer_valid,
  output logic                    buffer_ingress_ready,
  input  logic                    ingress_buffer_write,
  input  logic [ROW_W-1:0]        ingress_buffer_row,
  input  logic [2*FLIT_W-1:0]     ingress_buffer_data,
  input  logic                    ingress_buffer_last,
  input  logic [STREAM_W-1:0]     ingress_buffer_stream,

  // Packet completely written
  output logic                    buffer_slots_complete_valid,
  output logic [STREAM_W-1:0]     buffer_slots_complete_stream,

  // Pair reads for the injector
  output logic                    buffer_read_phase,
  input  logic                    inject_buffer_read,
  input  logic [ROW_W-1:0]        inject_buffer_row,
  output logic [2*FLIT_W-1:0]     buffer_inject_data
);

  localparam int unsigned ROWS = STREAM_BUF_WORDS / 2;
  localparam int unsigned PAIR_W = 1 + ROW_W + 2 * FLIT_W + 1 + STREAM_W;
  localparam int unsigned PAIR_DEPTH = 4;

  typedef struct packed {
    logic                  write;
    logic [ROW_W-1:0]      row;
    logic [2*FLIT_W-1:0]   data;
    logic                  last;
    logic [STREAM_W-1:0]   stream;
  } pair_t;

  pair_t               pair_in;
  pair_t               pair_out;
  logic                pair_valid;
  logic                pair_pop;
  logic                phase_q;
  logic                bank_enable;
  logic                bank_write;
  logic [ROW_W-1:0]    bank_row;

  assign pair_in.write = ingress_buffer_write;
  assign pair_in.row = ingress_buffer_row;
  assign pair_in.data = ingress_buffer_data;
  assign pair_in.last = ingress_buffer_last;
  assign pair_in.stream = ingress_buffer_stream;

  // Pairs waiting for a write cycle
  fz_fifo #(
    .WIDTH(PAIR_W),
    .DEPTH(PAIR_DEPTH)
  ) u_pair_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (ingress_buffer_valid),
    .in_ready (buffer_ingress_ready),
    .in_data  (pair_in),
    .out_valid(pair_valid),
    .out_ready(pair_pop),
    .out_data (pair_out),
    .count    ()
  );

  // Alternate write and read cycles. Both banks are accessed together at one row, so
  // the write side and the read side each move two words every second cycle and
  // never meet on a bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign buffer_read_phase = phase_q;
  assign pair_pop = pair_valid && !phase_q;

  // Bank access
  assign bank_write = !phase_q && pair_valid && pair_out.write;
  assign bank_enable = bank_write || (phase_q && inject_buffer_read);
  assign bank_row = phase_q ? inject_buffer_row : pair_out.row;

  fz_ram_sp #(
    .WIDTH(FLIT_W),
    .DEPTH(ROWS)
  ) u_even_bank (
    .clk   (clk),
    .enable(bank_enable),
    .write (bank_write),
    .addr  (bank_row),
    .wdata (pair_out.data[FLIT_W-1:0]),
    .rdata (buffer_inject_data[FLIT_W-1:0])
  );

  fz_ram_sp #(
    .WIDTH(FLIT_W),
    .DEPTH(ROWS)
  ) u_odd_bank (
    .clk   (clk),
    .enable(bank_enable),
    .write (bank_write),
    .addr  (bank_row),
    .wdata (pair_out.data[2*FLIT_W-1:FLIT_W]),
    .rdata (buffer_inject_data[2*FLIT_W-1:FLIT_W])
  );

  // Completion after the last pair is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_slots_complete_valid <= 1'b0;
      buffer_slots_complete_stream <= '0;
    end else begin
      buffer_slots_complete_valid <= pair_pop && pair_out.last;
      buffer_slots_complete_stream <= pair_out.stream;
    end
  end

endmodule
