// Clock cycles of a coverage run

module fz_coverage_cycles (
    input logic clk
);

  // Count every rising edge, from time 0
  coverage_cycles: cover property (@(posedge clk) 1'b1);

endmodule

// Bind to the core clock of each testbench. The asynchronous FIFO's testbench gets
// one counter on each of its two clocks.
bind fz_sram_tb fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind fz_tile_model_tb fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind fz_top_tb fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_fuse_prog fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_fuse_reader fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_fz_async_fifo fz_coverage_cycles u_coverage_cycles_write (.clk(wr_clk));
bind tb_fz_async_fifo fz_coverage_cycles u_coverage_cycles_read (.clk(rd_clk));
bind tb_fz_clock_reset fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_fz_fifo fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_fz_ram_sp fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_fz_rr_arb fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_governor fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_hub fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_lz_decoder fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_lz_encoder fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_lz_roundtrip fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_mbist fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_mesh fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_mesh2x2_props fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_node fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_port_bridge fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_ra fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_regs fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_resp_sink fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_router_mesh fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_router_order fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_stream_ctrl fz_coverage_cycles u_coverage_cycles (.clk(clk));
bind tb_tap fz_coverage_cycles u_coverage_cycles (.clk(clk));
