// Repair compressor checker

`ifndef SYNTHESIS

module fz_compressor_checker
  import fz_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              comp_inject_valid,
    input logic              inject_comp_ready,
    input logic [FLIT_W-1:0] comp_inject_data,
    input logic              comp_prog_word_valid,
    input logic              prog_comp_word_ready,
    input logic [      31:0] comp_prog_word,
    input logic              comp_prog_end_valid,
    input logic              prog_comp_end_ready,
    input logic              comp_prog_busy,
    input logic              comp_prog_timeout
);

  // Read requests and token words hold until taken
  a_inject_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_inject_valid && !inject_comp_ready |=> comp_inject_valid && $stable(
      comp_inject_data
  ));
  a_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_prog_word_valid && !prog_comp_word_ready |=> comp_prog_word_valid && $stable(
      comp_prog_word
  ));

  // Read requests are internal single-flit reads
  a_inject_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_inject_valid |-> (comp_inject_data[31:29] == CLASS_UC_READ) && (comp_inject_data[28:26] == 3'd0)
                          && ((comp_inject_data[STREAM_W-1:0] & TAG_INTERNAL) != '0));

  // The summary comes after the last word, and only in a session
  a_end_after_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_prog_end_valid |-> !comp_prog_word_valid && comp_prog_busy);
  a_end_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_prog_end_valid && !prog_comp_end_ready |=> comp_prog_end_valid);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !comp_prog_busy |-> !comp_inject_valid && !comp_prog_word_valid);

  // A read timeout comes only in a session and stops the reads
  a_timeout_in_session :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(comp_prog_timeout) |-> comp_prog_busy);
  a_timeout_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) comp_prog_timeout |-> !comp_inject_valid);

endmodule

bind fz_compressor fz_compressor_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .comp_inject_valid   (comp_inject_valid),
    .inject_comp_ready   (inject_comp_ready),
    .comp_inject_data    (comp_inject_data),
    .comp_prog_word_valid(comp_prog_word_valid),
    .prog_comp_word_ready(prog_comp_word_ready),
    .comp_prog_word      (comp_prog_word),
    .comp_prog_end_valid (comp_prog_end_valid),
    .prog_comp_end_ready (prog_comp_end_ready),
    .comp_prog_busy      (comp_prog_busy),
    .comp_prog_timeout   (comp_prog_timeout)
);

`endif
