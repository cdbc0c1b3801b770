// Single-clock wrapper for the mesh harness

module fz_mesh2x2_single #(
  parameter QUIET = 0
) (
  input         clk,
  input         rst_n,
  input [3:0]   inject_valid,
  input [7:0]   inject_vc,
  input [127:0] inject_data
);

  // Choose the watched tag, exit and flit once per trace
  (* anyconst *) reg [5:0] watch_tag;
  (* anyconst *) reg [1:0] watch_exit;
  (* anyconst *) reg [2:0] watch_index;

  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  // Reset in the first cycle only
  always @* assume (rst_n == started_q);

  fz_mesh2x2_formal u_mesh (
    .clk         (clk),
    .rst_n       (rst_n),
    .quiet       (QUIET != 0),
    .inject_valid(inject_valid),
    .inject_vc   (inject_vc),
    .inject_data (inject_data),
    .watch_tag   (watch_tag),
    .watch_exit  (watch_exit),
    .watch_index (watch_index)
  );

endmodule
