// Top-level testbench interfaces

interface fz_axis_if (
  input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic        tlast;
endinterface

interface fz_apb_if (
  input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface fz_tb_ctl_if
  import fz_pkg::*;
(
  input logic clk
);
  logic                       rst_n;
  logic                       boot_test;
  logic                       irq;
  logic [3:0]                 tile_type[NUM_TILES];
  logic                       fuse_prog_pulse;
  logic [FUSE_BIT_ADDR_W-1:0] fuse_prog_addr;
  int unsigned                fuse_pulses_cut;
endinterface

interface fz_tap_if (
  input logic tck
);
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;
endinterface
