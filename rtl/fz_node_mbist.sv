// MBIST engine and redundancy analysis

module fz_node_mbist
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Program, geometry and signature registers
    input  logic        regs_mbist_write,
    input  logic [ 7:0] regs_mbist_addr,
    input  logic [31:0] regs_mbist_wdata,
    input  logic [ 7:0] resp_mbist_read_addr,
    output logic [31:0] mbist_regs_read_data,

    // Stream markers of an MBIST stream, one cycle each
    input  logic shifter_mbist_start,
    input  logic shifter_mbist_pause,
    input  logic shifter_mbist_resume,
    input  logic shifter_mbist_abort,
    output logic mbist_shifter_paused,
    output logic mbist_shifter_done,
    output logic [31:0] mbist_tested_count,
    output logic [31:0] mbist_failed_count,
    output logic [31:0] mbist_unrepairable_count,

    // Repair chain read-back before a run
    output logic                         mbist_repair_readback,
    input  logic                         repair_mbist_readback_done,
    input  logic [REPAIR_FIELD_BITS-1:0] repair_mbist_field,

    // SRAM test port
    output logic [MEM_SELECT_W-1:0] mbist_tile_mem_select,
    output logic [  MEM_ADDR_W-1:0] mbist_tile_mem_addr,
    output logic [  MEM_DATA_W-1:0] mbist_tile_mem_wdata,
    output logic                    mbist_tile_mem_read,
    output logic                    mbist_tile_mem_write,
    input  logic [  MEM_DATA_W-1:0] tile_mem_rdata,

    output logic mbist_busy
);

  // SKELETON: an engine that ends every run at once until it is written
  logic unused;
  assign unused = ^{regs_mbist_write, regs_mbist_addr, regs_mbist_wdata, resp_mbist_read_addr,
                    shifter_mbist_pause, shifter_mbist_resume, shifter_mbist_abort,
                    repair_mbist_readback_done, repair_mbist_field, tile_mem_rdata};
  logic done_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_q <= 1'b0;
    else done_q <= shifter_mbist_start;
  end
  assign mbist_regs_read_data = '0;
  assign mbist_shifter_paused = 1'b0;
  assign mbist_shifter_done = done_q;
  assign mbist_tested_count = '0;
  assign mbist_failed_count = '0;
  assign mbist_unrepairable_count = '0;
  assign mbist_repair_readback = 1'b0;
  assign mbist_tile_mem_select = '0;
  assign mbist_tile_mem_addr = '0;
  assign mbist_tile_mem_wdata = '0;
  assign mbist_tile_mem_read = 1'b0;
  assign mbist_tile_mem_write = 1'b0;
  assign mbist_busy = done_q;

endmodule
