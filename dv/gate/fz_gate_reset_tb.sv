// Reset from an unknown start, gate netlist

module fz_gate_reset_tb;
  import fz_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned WATCH_CYCLES = 400;

  logic clk;
  logic tck;
  logic rst_n;
  logic trst_n;

  logic                       s_axis_tready;
  logic                       m_axis_tvalid;
  logic [FLIT_W-1:0]          m_axis_tdata;
  logic                       m_axis_tlast;
  logic [31:0]                prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;
  logic                       tdo;
  logic                       tdo_en;
  logic                       fuse_read_en;
  logic [FUSE_ADDR_W-1:0]     fuse_read_addr;
  logic                       fuse_prog_pulse;
  logic [FUSE_BIT_ADDR_W-1:0] fuse_prog_addr;

  fz_tile_ctl_t [NUM_TILES-1:0] tile_ctl;
  fz_tile_sts_t [NUM_TILES-1:0] tile_sts;

  int unsigned unknown_count;
  int unsigned checked_cycles;
  int unsigned fuse_read_cycles;
  int unsigned fuse_prog_cycles;
  int unsigned repair_shift_cycles;
  bit watching;

  // Clocks
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    #2;
    forever #10 tck = ~tck;
  end

  // Quiet inputs, both resets low from the start
  assign tile_sts = '0;

  fz_top_gates dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .boot_test      (1'b0),
    .s_axis_tvalid  (1'b0),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   ('0),
    .s_axis_tlast   (1'b0),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (1'b1),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tlast   (m_axis_tlast),
    .psel           (1'b0),
    .penable        (1'b0),
    .pwrite         (1'b0),
    .paddr          ('0),
    .pwdata         ('0),
    .pstrb          ('0),
    .pprot          ('0),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq            (irq),
    .tck            (tck),
    .trst_n         (trst_n),
    .tms            (1'b1),
    .tdi            (1'b0),
    .tdo            (tdo),
    .tdo_en         (tdo_en),
    .fuse_read_en   (fuse_read_en),
    .fuse_read_addr (fuse_read_addr),
    .fuse_read_data (32'h0),
    .fuse_prog_pulse(fuse_prog_pulse),
    .fuse_prog_addr (fuse_prog_addr),
    .tile_ctl       (tile_ctl),
    .tile_sts       (tile_sts)
  );

  // Report one control output that is not 0 or 1
  function automatic void check_known(string name, logic value);
    if ($isunknown(value)) begin
      unknown_count++;
      if (unknown_count <= 20) $display("reset: %s is %b at %0t", name, value, $time);
    end
  endfunction

  // Report a word that holds a bit other than 0 or 1
  function automatic void check_known_word(string name, logic [63:0] value);
    if ($isunknown(value)) begin
      unknown_count++;
      if (unknown_count <= 20) $display("reset: %s is %h at %0t", name, value, $time);
    end
  endfunction

  // Check every control output on each clock after the release
  always @(posedge clk) begin
    if (watching) begin
      checked_cycles++;
      check_known("s_axis_tready", s_axis_tready);
      check_known("m_axis_tvalid", m_axis_tvalid);
      check_known("pready", pready);
      check_known("pslverr", pslverr);
      check_known("irq", irq);
      check_known("tdo_en", tdo_en);
      check_known("fuse_read_en", fuse_read_en);
      check_known("fuse_prog_pulse", fuse_prog_pulse);

      // Check the fuse addresses while their strobes are high
      if (fuse_read_en === 1'b1) begin
        fuse_read_cycles++;
        check_known_word("fuse_read_addr", 64'(fuse_read_addr));
      end
      if (fuse_prog_pulse === 1'b1) begin
        fuse_prog_cycles++;
        check_known_word("fuse_prog_addr", 64'(fuse_prog_addr));
      end

      for (int tile = 0; tile < NUM_TILES; tile++) begin
        check_known($sformatf("tile %0d scan_enable", tile), tile_ctl[tile].scan_enable);
        check_known($sformatf("tile %0d shift_strobe", tile), tile_ctl[tile].shift_strobe);
        check_known($sformatf("tile %0d capture_req", tile), tile_ctl[tile].capture_req);
        check_known($sformatf("tile %0d mem_read", tile), tile_ctl[tile].mem_read);
        check_known($sformatf("tile %0d mem_write", tile), tile_ctl[tile].mem_write);
        check_known($sformatf("tile %0d repair_shift", tile), tile_ctl[tile].repair_shift);
        check_known($sformatf("tile %0d repair_update", tile), tile_ctl[tile].repair_update);
        if (tile_ctl[tile].repair_shift === 1'b1) begin
          repair_shift_cycles++;
          check_known($sformatf("tile %0d repair_si", tile), tile_ctl[tile].repair_si);
        end
      end
    end
  end

  // Hold both resets, release them and watch the outputs
  initial begin
    rst_n = 1'b0;
    trst_n = 1'b0;
    watching = 1'b0;
    $display("reset: holding both resets for %0d cycles from an unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge tck);
    rst_n = 1'b1;
    trst_n = 1'b1;
    $display("reset: released at %0t, watching %0d cycles", $time, WATCH_CYCLES);
    @(negedge clk);
    watching = 1'b1;
    repeat (WATCH_CYCLES) @(posedge clk);
    #0.5;
    $display("reset: fuse reads in %0d cycles, fuse pulses in %0d, repair shifts in %0d tile cycles",
             fuse_read_cycles, fuse_prog_cycles, repair_shift_cycles);
    if (unknown_count == 0 && checked_cycles == WATCH_CYCLES) begin
      $display("RESULT: PASS (%0d cycles, %0d tiles, every control output known)", checked_cycles,
               NUM_TILES);
    end else begin
      $error("RESULT: FAIL (%0d unknown control values in %0d cycles)", unknown_count, checked_cycles);
    end
    $finish;
  end

endmodule
