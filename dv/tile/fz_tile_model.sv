// Tile model

module fz_tile_model
  import fz_pkg::*;
  import fz_tile_pkg::*;
#(
    parameter logic             [3:0] TILE_TYPE     = 4'd0,
    parameter fz_capture_mode_e       CAPTURE_MODE  = CAPTURE_NORMAL,
    parameter int unsigned            CAPTURE_DELAY = 4,
    parameter bit                     NETLIST       = 1'b0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  fz_tile_ctl_t ctl,
    output fz_tile_sts_t sts
);

  logic                                capture_pulse;
  logic                                capture_ack;
  logic        [      TILE_CHAINS-1:0] scan_out;
  logic                                repair_so;
  logic        [       MEM_DATA_W-1:0] mem_rdata;

  // Repair chain state and capture counts for the testbench
  logic        [REPAIR_CHAIN_BITS-1:0] repair_applied;
  logic        [                 31:0] repair_update_count;
  int unsigned                         capture_count;
  int unsigned                         capture_dropped_count;

  task automatic configure_capture(input fz_capture_mode_e mode, input int unsigned delay);
    u_clock_ctl.configure(mode, delay);
  endtask

  fz_tile_clock_ctl #(
      .CAPTURE_MODE (CAPTURE_MODE),
      .CAPTURE_DELAY(CAPTURE_DELAY)
  ) u_clock_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .capture_req  (ctl.capture_req),
      .capture_pulse(capture_pulse),
      .capture_ack  (capture_ack)
  );

  // Core, as RTL or as its synthesized gate netlist. The two blocks are named apart,
  // because Verilator looks up the forced netlist pins before it knows NETLIST.
  if (NETLIST) begin : g_netlist
    fz_tile_core_gates u_core (
        .clk          (clk),
        .rst_n        (rst_n),
        .scan_in      (ctl.scan_in),
        .scan_enable  (ctl.scan_enable),
        .shift_strobe (ctl.shift_strobe),
        .capture_pulse(capture_pulse),
        .scan_out     (scan_out)
    );
  end else begin : g_rtl
    fz_tile_core u_core (
        .clk          (clk),
        .rst_n        (rst_n),
        .scan_in      (ctl.scan_in),
        .scan_enable  (ctl.scan_enable),
        .shift_strobe (ctl.shift_strobe),
        .capture_pulse(capture_pulse),
        .scan_out     (scan_out)
    );
  end

  fz_tile_repair_chain u_repair_chain (
      .clk          (clk),
      .rst_n        (rst_n),
      .repair_si    (ctl.repair_si),
      .repair_shift (ctl.repair_shift),
      .repair_update(ctl.repair_update),
      .repair_so    (repair_so),
      .applied_bits (repair_applied),
      .update_count (repair_update_count)
  );

  fz_tile_sram u_sram (
      .clk        (clk),
      .rst_n      (rst_n),
      .mem_select (ctl.mem_select),
      .mem_addr   (ctl.mem_addr),
      .mem_wdata  (ctl.mem_wdata),
      .mem_read   (ctl.mem_read),
      .mem_write  (ctl.mem_write),
      .repair_bits(repair_applied),
      .mem_rdata  (mem_rdata)
  );

  // Count capture pulses taken and ignored by the core
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_count <= 0;
      capture_dropped_count <= 0;
    end else if (capture_pulse) begin
      if (ctl.scan_enable) begin
        capture_dropped_count <= capture_dropped_count + 1;
      end else begin
        capture_count <= capture_count + 1;
      end
    end
  end

  // Drive the tile status
  always_comb begin
    sts = '0;
    sts.scan_out = scan_out;
    sts.capture_ack = capture_ack;
    sts.mem_rdata = mem_rdata;
    sts.repair_so = repair_so;
    sts.tile_type = TILE_TYPE;
  end

endmodule
