// Single-clock wrapper for the mesh harness

module fz_mesh2x2_single
  import fz_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic [3:0]             inject_valid,
  input logic [3:0][VC_W-1:0]   inject_vc,
  input logic [3:0][FLIT_W-1:0] inject_data
);

  // Choose the watched tag, exit and flit once per trace
  (* anyconst *) logic [STREAM_W-1:0] watch_tag;
  (* anyconst *) logic [1:0]          watch_exit;
  (* anyconst *) logic [2:0]          watch_index;

  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == started_q);
  end

  fz_mesh2x2_formal u_mesh (
    .clk         (clk),
    .rst_n       (rst_n),
    .inject_valid(inject_valid),
    .inject_vc   (inject_vc),
    .inject_data (inject_data),
    .watch_tag   (watch_tag),
    .watch_exit  (watch_exit),
    .watch_index (watch_index)
  );

endmodule
