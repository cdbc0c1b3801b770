// Repair distributor checker

`ifndef SYNTHESIS

module fz_repair_dist_checker
  import fz_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               reader_dist_valid,
  input logic               dist_reader_ready,
  input logic               dist_inject_valid,
  input logic               inject_dist_ready,
  input logic [FLIT_W-1:0]  dist_inject_data,
  input logic               dist_inject_head,
  input logic               dist_repair_done
);

  // Reader words are taken only when offered
  a_reader_ready: assert property (@(posedge clk) disable iff (!rst_n)
    dist_reader_ready |-> reader_dist_valid);

  // Offered flits hold until taken
  a_inject_hold: assert property (@(posedge clk) disable iff (!rst_n)
    dist_inject_valid && !inject_dist_ready |=> dist_inject_valid && $stable(dist_inject_data));

  // Heads are repair packets of 7 or 6 payload words
  a_repair_head: assert property (@(posedge clk) disable iff (!rst_n)
    dist_inject_valid && dist_inject_head
    |-> (dist_inject_data[31:29] == CLASS_REPAIR)
        && ((dist_inject_data[28:26] == 3'd7) || (dist_inject_data[28:26] == 3'd6)));

  // Repair-done stays until the next reset
  a_done_sticky: assert property (@(posedge clk) disable iff (!rst_n)
    dist_repair_done |=> dist_repair_done);

endmodule

bind fz_repair_dist fz_repair_dist_checker u_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .reader_dist_valid(reader_dist_valid),
  .dist_reader_ready(dist_reader_ready),
  .dist_inject_valid(dist_inject_valid),
  .inject_dist_ready(inject_dist_ready),
  .dist_inject_data (dist_inject_data),
  .dist_inject_head (dist_inject_head),
  .dist_repair_done (dist_repair_done)
);

`endif
