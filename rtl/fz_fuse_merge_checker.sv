// Session merge checker

`ifndef SYNTHESIS

module fz_fuse_merge_checker (
  input logic clk,
  input logic rst_n,
  input logic merge_flags_valid,
  input logic m_write,
  input logic issue,
  input logic issue_read,
  input logic gear_push,
  input logic gear_ready,
  input logic merge_walk_done,
  input logic m_valid_q
);

  // The flag store takes an update in at most three cycles
  a_flags_spacing: assert property (@(posedge clk) disable iff (!rst_n)
    merge_flags_valid |=> !merge_flags_valid ##1 !merge_flags_valid);

  // One RAM access a cycle
  a_ram_port: assert property (@(posedge clk) disable iff (!rst_n)
    m_write |-> !(issue && issue_read));

  // Records enter the word packer only with room, and a session ends empty
  a_gear_room: assert property (@(posedge clk) disable iff (!rst_n)
    gear_push |-> gear_ready);
  a_done_empty: assert property (@(posedge clk) disable iff (!rst_n)
    merge_walk_done |-> !m_valid_q);

endmodule

bind fz_fuse_merge fz_fuse_merge_checker u_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .merge_flags_valid(merge_flags_valid),
  .m_write          (m_write),
  .issue            (issue),
  .issue_read       (issue_read),
  .gear_push        (gear_push),
  .gear_ready       (gear_ready),
  .merge_walk_done  (merge_walk_done),
  .m_valid_q        (m_valid_q)
);

`endif
