// Fuse reader checker

`ifndef SYNTHESIS

module fz_fuse_reader_checker
  import fz_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    reader_fuse_read_en,
  input logic                    reader_busy,
  input logic                    reader_dist_valid,
  input logic                    dist_reader_ready,
  input logic [TILE_INDEX_W-1:0] reader_dist_tile,
  input logic [FLIT_W-1:0]       reader_dist_data,
  input logic                    reader_dist_end,
  input logic                    reader_prog_valid,
  input fz_reg_req_t             regs_reader_req,
  input fz_reg_rsp_t             reader_regs_rsp,
  input logic                    walk_checked
);

  logic [TILE_INDEX_W-1:0] last_tile_q;
  logic                    sent_q;

  // Skip the first clock edge: a start with the reset already low gives the flops
  // no reset event before it. Testbench code, so the start value is declared.
  logic started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Fuse reads only while the port is owned, and never in reset
  a_read_owned: assert property (@(posedge clk) disable iff (!rst_n)
    reader_fuse_read_en |-> reader_busy);
  a_read_reset: assert property (@(posedge clk) !rst_n && started_q |-> !reader_fuse_read_en);

  // The port is given back once, for good
  a_busy_sticky: assert property (@(posedge clk) disable iff (!rst_n)
    !reader_busy |=> !reader_busy);
  a_prog_sticky: assert property (@(posedge clk) disable iff (!rst_n)
    reader_prog_valid |=> reader_prog_valid);

  // Nothing reaches the distributor before every session's CRC is checked
  a_checked_first: assert property (@(posedge clk) disable iff (!rst_n)
    reader_dist_valid || reader_dist_end |-> walk_checked);

  // Merged words hold until taken, tiles never go back
  a_dist_hold: assert property (@(posedge clk) disable iff (!rst_n)
    reader_dist_valid && !dist_reader_ready
    |=> reader_dist_valid && $stable(reader_dist_tile) && $stable(reader_dist_data));
  a_end_sticky: assert property (@(posedge clk) disable iff (!rst_n)
    reader_dist_end |=> reader_dist_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tile_q <= '0;
      sent_q <= 1'b0;
    end else if (reader_dist_valid && dist_reader_ready) begin
      last_tile_q <= reader_dist_tile;
      sent_q <= 1'b1;
    end
  end

  a_tile_order: assert property (@(posedge clk) disable iff (!rst_n)
    reader_dist_valid && sent_q |-> (reader_dist_tile >= last_tile_q));

  // Register answers last one cycle and only answer a request
  a_rsp_request: assert property (@(posedge clk) disable iff (!rst_n)
    reader_regs_rsp.ready |-> regs_reader_req.valid);
  a_rsp_pulse: assert property (@(posedge clk) disable iff (!rst_n)
    reader_regs_rsp.ready |=> !reader_regs_rsp.ready);
  a_rsp_reset: assert property (@(posedge clk) !rst_n && started_q |-> !reader_regs_rsp.ready);

endmodule

bind fz_fuse_reader fz_fuse_reader_checker u_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .reader_fuse_read_en(reader_fuse_read_en),
  .reader_busy        (reader_busy),
  .reader_dist_valid  (reader_dist_valid),
  .dist_reader_ready  (dist_reader_ready),
  .reader_dist_tile   (reader_dist_tile),
  .reader_dist_data   (reader_dist_data),
  .reader_dist_end    (reader_dist_end),
  .reader_prog_valid  (reader_prog_valid),
  .regs_reader_req    (regs_reader_req),
  .reader_regs_rsp    (reader_regs_rsp),
  .walk_checked       (walk_checked)
);

`endif
