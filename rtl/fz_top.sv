// Fitzroy-PSN top level

module fz_top
  import fz_pkg::*;
#(
  parameter fz_boot_table_t BOOT_TABLE = BUILD_BOOT_TABLE
) (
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
  logic tap_rst_n;

  fz_flit_t   ctrl_mesh_flit;
  fz_credit_t mesh_ctrl_credit;
  fz_flit_t   mesh_ctrl_flit;
  fz_credit_t ctrl_mesh_credit;

`ifdef SYNTHESIS
  // Refuse a boot table that synthesis would not build
  if (BOOT_TABLE != BUILD_BOOT_TABLE) begin : g_table_override
    $error("fz_top: synthesis builds only the build's boot table");
  end
`endif

  // Reset synchronizers
  fz_reset_sync u_core_reset_sync (
    .clk        (clk),
    .async_rst_n(rst_n),
    .sync_rst_n (core_rst_n)
  );

  fz_reset_sync u_tap_reset_sync (
    .clk        (tck),
    .async_rst_n(trst_n),
    .sync_rst_n (tap_rst_n)
  );

  // Controller. A block's netlist takes no parameters, so synthesis leaves the
  // controller and the cluster tiles at the build's boot table.
  fz_ctrl #(
`ifndef SYNTHESIS
    .BOOT_TABLE(BOOT_TABLE)
`endif
  ) u_ctrl (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .boot_test       (boot_test),
    .tck             (tck),
    .trst_n          (tap_rst_n),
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
    .tms             (tms),
    .tdi             (tdi),
    .tdo             (tdo),
    .tdo_en          (tdo_en),
    .fuse_read_en    (fuse_read_en),
    .fuse_read_addr  (fuse_read_addr),
    .fuse_read_data  (fuse_read_data),
    .fuse_prog_pulse (fuse_prog_pulse),
    .fuse_prog_addr  (fuse_prog_addr),
    .ctrl_mesh_flit  (ctrl_mesh_flit),
    .mesh_ctrl_credit(mesh_ctrl_credit),
    .mesh_ctrl_flit  (mesh_ctrl_flit),
    .ctrl_mesh_credit(ctrl_mesh_credit)
  );

  // Mesh of cluster tiles
  fz_mesh #(
    .BOOT_TABLE(BOOT_TABLE)
  ) u_mesh (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .ctrl_mesh_flit  (ctrl_mesh_flit),
    .mesh_ctrl_credit(mesh_ctrl_credit),
    .mesh_ctrl_flit  (mesh_ctrl_flit),
    .ctrl_mesh_credit(ctrl_mesh_credit),
    .tile_ctl        (tile_ctl),
    .tile_sts        (tile_sts)
  );

endmodule
