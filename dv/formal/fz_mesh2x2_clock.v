// Formal clock for the mesh harness

module fz_mesh2x2_clock (
  input [3:0]   inject_valid,
  input [7:0]   inject_vc,
  input [127:0] inject_data
);

  // Choose the watched tag, exit and flit once per trace
  (* anyconst *) reg [5:0] watch_tag;
  (* anyconst *) reg [1:0] watch_exit;
  (* anyconst *) reg [2:0] watch_index;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always @($global_clock) clk <= !clk;

  // Release reset at the second rising edge
  always @(posedge clk) rst_n <= 1'b1;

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
