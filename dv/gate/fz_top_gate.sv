// Small-build netlist in the place of the RTL top

// The top-level testbench watches the core reset inside the RTL top. The flat
// netlist has no such net, so a copy of the core reset synchronizer on the same
// pins gives the testbench that reset.
module fz_top
  import fz_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,

  // Power-up memory test strap
  input  logic                                boot_test,

  // Test port ingress
  input  logic                                s_axis_tvalid,
  output logic                                s_axis_tready,
  input  logic [FLIT_W-1:0]                   s_axis_tdata,
  input  logic                                s_axis_tlast,

  // Test port egress
  output logic                                m_axis_tvalid,
  input  logic                                m_axis_tready,
  output logic [FLIT_W-1:0]                   m_axis_tdata,
  output logic                                m_axis_tlast,

  // Register port
  input  logic                                psel,
  input  logic                                penable,
  input  logic                                pwrite,
  input  logic [APB_ADDR_W-1:0]               paddr,
  input  logic [31:0]                         pwdata,
  input  logic [3:0]                          pstrb,
  input  logic [2:0]                          pprot,
  output logic [31:0]                         prdata,
  output logic                                pready,
  output logic                                pslverr,
  output logic                                irq,

  // TAP
  input  logic                                tck,
  input  logic                                trst_n,
  input  logic                                tms,
  input  logic                                tdi,
  output logic                                tdo,
  output logic                                tdo_en,

  // Fuse macro
  output logic                                fuse_read_en,
  output logic [FUSE_ADDR_W-1:0]              fuse_read_addr,
  input  logic [31:0]                         fuse_read_data,
  output logic                                fuse_prog_pulse,
  output logic [FUSE_BIT_ADDR_W-1:0]          fuse_prog_addr,

  // Tiles, indexed by ty * TILE_GRID_DIM + tx
  output fz_tile_ctl_t [NUM_TILES-1:0]        tile_ctl,
  input  fz_tile_sts_t [NUM_TILES-1:0]        tile_sts
);

  logic core_rst_n;

  fz_reset_sync u_core_reset_sync (
    .clk        (clk),
    .async_rst_n(rst_n),
    .sync_rst_n (core_rst_n)
  );

  // Check the program address while the program pulse is high
  int unsigned prog_pulse_cycles;

  always @(posedge clk) begin
    if (core_rst_n === 1'b1 && fuse_prog_pulse === 1'b1) begin
      prog_pulse_cycles++;
      if ($isunknown(fuse_prog_addr)) begin
        $error("gate: fuse_prog_addr is %h while the program pulse is high", fuse_prog_addr);
      end
    end
  end

  final $display("gate: %0d cycles with the fuse program pulse high", prog_pulse_cycles);

  fz_top_gates u_gates (
    .clk             (clk),
    .rst_n           (rst_n),
    .boot_test       (boot_test),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tlast    (s_axis_tlast),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tlast    (m_axis_tlast),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .pprot           (pprot),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .tck             (tck),
    .trst_n          (trst_n),
    .tms             (tms),
    .tdi             (tdi),
    .tdo             (tdo),
    .tdo_en          (tdo_en),
    .fuse_read_en    (fuse_read_en),
    .fuse_read_addr  (fuse_read_addr),
    .fuse_read_data  (fuse_read_data),
    .fuse_prog_pulse (fuse_prog_pulse),
    .fuse_prog_addr  (fuse_prog_addr),
    .tile_ctl        (tile_ctl),
    .tile_sts        (tile_sts)
  );

endmodule
