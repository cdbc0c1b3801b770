// Fuse programmer checker

`ifndef SYNTHESIS

module fz_fuse_prog_checker
  import fz_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input fz_ctrl_cfg_t                       regs_ctrl_cfg,
    input fz_reg_req_t                        regs_prog_req,
    input fz_reg_rsp_t                        prog_regs_rsp,
    input logic                               prog_fuse_read_en,
    input logic                               fuse_prog_pulse,
    input logic         [FUSE_BIT_ADDR_W-1:0] fuse_prog_addr,
    input logic                               prog_busy,
    input logic                               comp_prog_timeout,
    input logic                               prog_regs_timeout,
    input logic                               token_word_start,
    input logic                               session_closing,
    input logic                               check_pass
);

  logic [15:0] high_cycles_q;
  logic        check_timeout_q;
  logic [15:0] width;

  assign width = (regs_ctrl_cfg.fuse_pulse_width == '0) ? 16'd1 : regs_ctrl_cfg.fuse_pulse_width;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_cycles_q <= '0;
    end else if (fuse_prog_pulse) begin
      high_cycles_q <= high_cycles_q + 1'b1;
    end else begin
      high_cycles_q <= '0;
    end
  end

  // A pulse lasts exactly the set width on a steady address, then goes low
  a_pulse_short :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      fuse_prog_pulse
  ) |-> (high_cycles_q == width));
  a_pulse_long :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_prog_pulse |-> (high_cycles_q < width));
  a_pulse_address :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_prog_pulse && $past(
      fuse_prog_pulse
  ) |-> $stable(
      fuse_prog_addr
  ));
  a_pulse_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fuse_prog_pulse |-> (32'(fuse_prog_addr) < FUSE_WORDS * 32));

  // The fuse is touched only during a session, and never read while a bit is blown
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !prog_busy |-> !fuse_prog_pulse && !prog_fuse_read_en);
  a_no_read_in_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_prog_pulse |-> !prog_fuse_read_en);

  // After a read timeout no token word starts and nothing more of the session
  // but its length is programmed
  a_timeout_no_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_prog_timeout && prog_busy |-> !token_word_start);
  a_timeout_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_prog_timeout && prog_busy |-> !session_closing);
  a_timeout_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n) prog_regs_timeout |=> !prog_regs_timeout);
  a_timeout_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      comp_prog_timeout
  ) |-> prog_regs_timeout);

  // The check pass programs nothing, and a timeout in it leaves the session unprogrammed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_timeout_q <= 1'b0;
    end else if (!prog_busy) begin
      check_timeout_q <= 1'b0;
    end else if (comp_prog_timeout && check_pass) begin
      check_timeout_q <= 1'b1;
    end
  end

  a_check_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) check_pass |-> !fuse_prog_pulse);
  a_check_timeout_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) check_timeout_q |-> !fuse_prog_pulse);

  // Every register request is answered once, for one cycle
  a_answer_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    prog_regs_rsp.ready |=> !prog_regs_rsp.ready);
  a_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) prog_regs_rsp.ready |-> $past(
      regs_prog_req.valid
  ));

endmodule

bind fz_fuse_prog fz_fuse_prog_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_ctrl_cfg    (regs_ctrl_cfg),
    .regs_prog_req    (regs_prog_req),
    .prog_regs_rsp    (prog_regs_rsp),
    .prog_fuse_read_en(prog_fuse_read_en),
    .fuse_prog_pulse  (fuse_prog_pulse),
    .fuse_prog_addr   (fuse_prog_addr),
    .prog_busy        (prog_busy),
    .comp_prog_timeout(comp_prog_timeout),
    .prog_regs_timeout(prog_regs_timeout),
    .token_word_start (word_start && (state_q == PROG_TOKENS)),
    .session_closing  ((state_q >= PROG_MASK) && (state_q <= PROG_COMMIT)),
    .check_pass       (check_q)
);

`endif
