// Governor weight queue checker

`ifndef SYNTHESIS

module fz_governor_queue_checker
  import fz_pkg::*;
#(
  localparam int unsigned PTR_W = $clog2(STREAMS)
) (
  input logic              clk,
  input logic              rst_n,
  input logic              in_valid,
  input logic              in_ready,
  input logic [PTR_W-1:0]  write_ptr_q,
  input logic [PTR_W-1:0]  read_ptr_q,
  input logic [STREAM_W:0] count_q
);

  // Never refuse a stream, and keep the count within the depth
  a_push_taken: assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_ready);
  a_count_depth: assert property (@(posedge clk) disable iff (!rst_n)
    count_q <= (STREAM_W + 1)'(STREAMS));

  // Pointers apart by the count
  a_pointers: assert property (@(posedge clk) disable iff (!rst_n)
    write_ptr_q == read_ptr_q + PTR_W'(count_q));

endmodule

bind fz_governor_queue fz_governor_queue_checker u_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .in_valid   (in_valid),
  .in_ready   (in_ready),
  .write_ptr_q(write_ptr_q),
  .read_ptr_q (read_ptr_q),
  .count_q    (count_q)
);

`endif
