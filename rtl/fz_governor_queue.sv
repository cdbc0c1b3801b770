// Governor weight queue

module fz_governor_queue
  import fz_pkg::*;
#(
  localparam int unsigned PTR_W = $clog2(STREAMS)
) (
  input  logic                clk,
  input  logic                rst_n,

  // Opened streams
  input  logic                in_valid,
  output logic                in_ready,
  input  logic [STREAM_W-1:0] in_stream,

  // Oldest stream waiting for its weight
  output logic                out_valid,
  input  logic                out_ready,
  output logic [STREAM_W-1:0] out_stream,
  output logic [STREAM_W:0]   count
);

  localparam logic [STREAM_W:0] FULL_COUNT = (STREAM_W + 1)'(STREAMS);

  logic [STREAM_W-1:0] storage_q [STREAMS];
  logic [PTR_W-1:0]    write_ptr_q;
  logic [PTR_W-1:0]    read_ptr_q;
  logic [STREAM_W:0]   count_q;
  logic                push;
  logic                pop;

  // Take a stream from the first cycle after reset. Only the count gates the push, because
  // stream control is held in the same reset and sends no OPEN while it is low.
  assign in_ready = (count_q != FULL_COUNT);
  assign out_valid = (count_q != '0);
  assign out_stream = storage_q[read_ptr_q];
  assign count = count_q;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Store the pushed stream
  always_ff @(posedge clk) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_stream;
    end
  end

  // Advance the pointers and the count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule
