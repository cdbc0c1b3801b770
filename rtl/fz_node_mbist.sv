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
    input logic shifter_mbist_start,
    input logic shifter_mbist_pause,
    input logic shifter_mbist_resume,
    input logic shifter_mbist_abort,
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

  localparam int unsigned ROW_W = $clog2(MEM_ROWS_MAX);
  localparam int unsigned COLUMN_W = 3;
  localparam int unsigned IO_W = $clog2(MEM_DATA_W);
  localparam int unsigned FIELD_W = $clog2(MEM_DATA_W + 1);
  localparam int unsigned ENTRIES = 8;
  localparam int unsigned SPARES = 2;
  localparam int unsigned ELEMENT_ADDR_W = $clog2(MARCH_ELEMENTS);
  localparam int unsigned MEMORY_ADDR_W = $clog2(MEMS_PER_TILE);

  // Reset program: one r0 per element, one element, one row of one bit
  localparam fz_march_element_t ELEMENT_RESET = fz_march_element_t'(32'h0000_0004);
  localparam fz_mbist_control_t CONTROL_RESET = fz_mbist_control_t'(32'h0000_0001);
  localparam fz_mem_geometry_t GEOMETRY_RESET = fz_mem_geometry_t'(32'h0000_1001);

  fz_march_element_t [MARCH_ELEMENTS-1:0]                        element_q;
  fz_mbist_control_t                                             control_q;
  fz_mem_geometry_t  [ MEMS_PER_TILE-1:0]                        geometry_q;

  fz_march_element_t                                             element_write;
  fz_mbist_control_t                                             control_write;
  fz_mem_geometry_t                                              geometry_write;
  logic                                                          program_write;
  logic              [              12:0]                        rows_limit;

  // Engine
  logic                                                          engine_address_load;
  logic                                                          engine_address_step;
  logic                                                          engine_address_descending;
  logic                                                          engine_address_fast_row;
  logic              [         ROW_W-1:0]                        engine_address_row_last;
  logic              [      COLUMN_W-1:0]                        engine_address_column_last;
  logic              [               1:0]                        engine_address_column_bits;
  logic                                                          engine_data_issue;
  fz_march_op_e                                                  engine_data_op;
  logic              [    MEM_DATA_W-1:0]                        engine_data_width_mask;
  logic              [  MEM_SELECT_W-1:0]                        engine_data_memory;
  logic                                                          engine_ra_clear;
  logic              [               1:0]                        engine_ra_free_rows;
  logic              [               1:0]                        engine_ra_free_cols;
  logic                                                          engine_cover_start;
  logic                                                          engine_signature_clear;
  logic                                                          engine_signature_write;
  logic                                                          engine_signature_failed;
  logic              [              31:0]                        engine_operations;
  logic              [  MEM_SELECT_W-1:0]                        engine_memory;
  logic                                                          engine_paused;
  logic                                                          engine_ended;
  logic                                                          engine_aborted;

  // Address and data
  logic              [         ROW_W-1:0]                        address_row;
  logic                                                          address_column_odd;
  logic              [    MEM_ADDR_W-1:0]                        address_word;
  logic                                                          address_last;
  logic                                                          data_ra_fail_valid;
  logic              [         ROW_W-1:0]                        data_ra_fail_row;
  logic              [    MEM_DATA_W-1:0]                        data_ra_fail_bits;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                          data_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Redundancy analysis
  logic              [       ENTRIES-1:0]                        cam_entry_valid;
  logic              [       ENTRIES-1:0][  ROW_W-1:0]           cam_entry_row;
  logic              [       ENTRIES-1:0][ SPARES-1:0]           cam_entry_col_valid;
  logic              [       ENTRIES-1:0][ SPARES-1:0][IO_W-1:0] cam_entry_col;
  logic              [               1:0]                        cam_must_row_count;
  logic              [        SPARES-1:0][  ROW_W-1:0]           cam_must_row;
  logic              [               1:0]                        cam_must_col_count;
  logic              [        SPARES-1:0][   IO_W-1:0]           cam_must_col;
  logic              [               1:0]                        cam_free_rows;
  logic              [               1:0]                        cam_free_cols;
  logic                                                          cam_unrepairable;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                          cam_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                          cover_done;
  logic                                                          cover_unrepairable;
  logic              [        SPARES-1:0]                        cover_row_valid;
  logic              [        SPARES-1:0][  ROW_W-1:0]           cover_row;
  logic              [        SPARES-1:0][FIELD_W-1:0]           cover_col;
  fz_repair_record_t                                             cover_record;

  logic              [              31:0]                        signature_read_data;
  logic              [              31:0]                        status_read_data;

  // Clamp written fields to their ranges
  always_comb begin
    element_write = fz_march_element_t'(regs_mbist_wdata);
    element_write.reserved = '0;
    if (element_write.op_count == 3'd0) begin
      element_write.op_count = 3'd1;
    end else if (element_write.op_count > 3'(MARCH_OPS)) begin
      element_write.op_count = 3'(MARCH_OPS);
    end

    control_write = fz_mbist_control_t'(regs_mbist_wdata);
    control_write.reserved = '0;
    if (control_write.element_count == 5'd0) begin
      control_write.element_count = 5'd1;
    end else if (control_write.element_count > 5'(MARCH_ELEMENTS)) begin
      control_write.element_count = 5'(MARCH_ELEMENTS);
    end

    geometry_write = fz_mem_geometry_t'(regs_mbist_wdata);
    geometry_write.reserved_hi = '0;
    geometry_write.reserved_mid = '0;
    geometry_write.reserved_lo = '0;
    if (geometry_write.width == 7'd0) begin
      geometry_write.width = 7'd1;
    end else if (geometry_write.width > 7'(MEM_DATA_W)) begin
      geometry_write.width = 7'(MEM_DATA_W);
    end
    rows_limit = 13'(MEM_ROWS_MAX) >> geometry_write.column_bits;
    if (geometry_write.rows == 13'd0) begin
      geometry_write.rows = 13'd1;
    end else if (geometry_write.rows > rows_limit) begin
      geometry_write.rows = rows_limit;
    end
  end

  // Program registers, held while a run is active
  assign program_write = regs_mbist_write && !mbist_busy;

  for (genvar element = 0; element < MARCH_ELEMENTS; element++) begin : g_element
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        element_q[element] <= ELEMENT_RESET;
      end else if (program_write && (regs_mbist_addr == NODE_REG_MARCH_BASE + 8'(element))) begin
        element_q[element] <= element_write;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_q <= CONTROL_RESET;
    end else if (program_write && (regs_mbist_addr == NODE_REG_MBIST_CONTROL)) begin
      control_q <= control_write;
    end
  end

  for (genvar memory = 0; memory < MEMS_PER_TILE; memory++) begin : g_geometry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        geometry_q[memory] <= GEOMETRY_RESET;
      end else if (program_write && (regs_mbist_addr == NODE_REG_GEOMETRY_BASE + 8'(memory))) begin
        geometry_q[memory] <= geometry_write;
      end
    end
  end

  // Read one register
  assign status_read_data = {
    24'd0, engine_memory, engine_aborted, engine_ended, engine_paused, mbist_busy
  };

  always_comb begin
    mbist_regs_read_data = '0;
    if (resp_mbist_read_addr[7:4] == NODE_REG_MARCH_BASE[7:4]) begin
      mbist_regs_read_data = element_q[resp_mbist_read_addr[ELEMENT_ADDR_W-1:0]];
    end else if (resp_mbist_read_addr == NODE_REG_MBIST_CONTROL) begin
      mbist_regs_read_data = control_q;
    end else if (resp_mbist_read_addr == NODE_REG_MBIST_STATUS) begin
      mbist_regs_read_data = status_read_data;
    end else if (resp_mbist_read_addr == NODE_REG_MBIST_OPS_LO) begin
      mbist_regs_read_data = engine_operations;
    end else if (resp_mbist_read_addr[7:4] == NODE_REG_GEOMETRY_BASE[7:4]) begin
      mbist_regs_read_data = geometry_q[resp_mbist_read_addr[MEMORY_ADDR_W-1:0]];
    end else if ((resp_mbist_read_addr >= NODE_REG_SIGNATURE_BASE) &&
                 (resp_mbist_read_addr <= NODE_REG_MBIST_LAST)) begin
      mbist_regs_read_data = signature_read_data;
    end
  end

  fz_node_mbist_engine u_engine (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_engine_element       (element_q),
      .regs_engine_control       (control_q),
      .regs_engine_geometry      (geometry_q),
      .shifter_mbist_start       (shifter_mbist_start),
      .shifter_mbist_pause       (shifter_mbist_pause),
      .shifter_mbist_resume      (shifter_mbist_resume),
      .shifter_mbist_abort       (shifter_mbist_abort),
      .mbist_shifter_paused      (mbist_shifter_paused),
      .mbist_shifter_done        (mbist_shifter_done),
      .mbist_repair_readback     (mbist_repair_readback),
      .repair_mbist_readback_done(repair_mbist_readback_done),
      .repair_mbist_field        (repair_mbist_field),
      .engine_address_load       (engine_address_load),
      .engine_address_step       (engine_address_step),
      .engine_address_descending (engine_address_descending),
      .engine_address_fast_row   (engine_address_fast_row),
      .engine_address_row_last   (engine_address_row_last),
      .engine_address_column_last(engine_address_column_last),
      .engine_address_column_bits(engine_address_column_bits),
      .address_last              (address_last),
      .engine_data_issue         (engine_data_issue),
      .engine_data_op            (engine_data_op),
      .engine_data_width_mask    (engine_data_width_mask),
      .engine_data_memory        (engine_data_memory),
      .data_ra_fail_valid        (data_ra_fail_valid),
      .engine_ra_clear           (engine_ra_clear),
      .engine_ra_free_rows       (engine_ra_free_rows),
      .engine_ra_free_cols       (engine_ra_free_cols),
      .engine_cover_start        (engine_cover_start),
      .cover_done                (cover_done),
      .engine_signature_clear    (engine_signature_clear),
      .engine_signature_write    (engine_signature_write),
      .engine_signature_failed   (engine_signature_failed),
      .engine_operations         (engine_operations),
      .engine_memory             (engine_memory),
      .engine_paused             (engine_paused),
      .engine_ended              (engine_ended),
      .engine_aborted            (engine_aborted),
      .mbist_busy                (mbist_busy)
  );

  fz_node_mbist_address u_address (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .engine_address_row_last   (engine_address_row_last),
      .engine_address_column_last(engine_address_column_last),
      .engine_address_column_bits(engine_address_column_bits),
      .engine_address_load       (engine_address_load),
      .engine_address_step       (engine_address_step),
      .engine_address_descending (engine_address_descending),
      .engine_address_fast_row   (engine_address_fast_row),
      .address_row               (address_row),
      .address_column_odd        (address_column_odd),
      .address_word              (address_word),
      .address_last              (address_last)
  );

  fz_node_mbist_data u_data (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .engine_data_issue     (engine_data_issue),
      .engine_data_op        (engine_data_op),
      .engine_data_background(control_q.background),
      .engine_data_width_mask(engine_data_width_mask),
      .engine_data_memory    (engine_data_memory),
      .address_row           (address_row),
      .address_column_odd    (address_column_odd),
      .address_word          (address_word),
      .mbist_tile_mem_select (mbist_tile_mem_select),
      .mbist_tile_mem_addr   (mbist_tile_mem_addr),
      .mbist_tile_mem_wdata  (mbist_tile_mem_wdata),
      .mbist_tile_mem_read   (mbist_tile_mem_read),
      .mbist_tile_mem_write  (mbist_tile_mem_write),
      .tile_mem_rdata        (tile_mem_rdata),
      .data_ra_fail_valid    (data_ra_fail_valid),
      .data_ra_fail_row      (data_ra_fail_row),
      .data_ra_fail_bits     (data_ra_fail_bits),
      .data_busy             (data_busy)
  );

  fz_node_ra_cam #(
      .ROW_W  (ROW_W),
      .DATA_W (MEM_DATA_W),
      .ENTRIES(ENTRIES)
  ) u_ra_cam (
      .clk                  (clk),
      .rst_n                (rst_n),
      .engine_ra_clear      (engine_ra_clear),
      .engine_ra_free_rows  (engine_ra_free_rows),
      .engine_ra_free_cols  (engine_ra_free_cols),
      .compare_ra_fail_valid(data_ra_fail_valid),
      .compare_ra_fail_row  (data_ra_fail_row),
      .compare_ra_fail_bits (data_ra_fail_bits),
      .cam_entry_valid      (cam_entry_valid),
      .cam_entry_row        (cam_entry_row),
      .cam_entry_col_valid  (cam_entry_col_valid),
      .cam_entry_col        (cam_entry_col),
      .cam_must_row_count   (cam_must_row_count),
      .cam_must_row         (cam_must_row),
      .cam_must_col_count   (cam_must_col_count),
      .cam_must_col         (cam_must_col),
      .cam_free_rows        (cam_free_rows),
      .cam_free_cols        (cam_free_cols),
      .cam_unrepairable     (cam_unrepairable),
      .cam_busy             (cam_busy)
  );

  fz_node_ra_cover #(
      .ROW_W  (ROW_W),
      .DATA_W (MEM_DATA_W),
      .ENTRIES(ENTRIES)
  ) u_ra_cover (
      .clk                (clk),
      .rst_n              (rst_n),
      .engine_cover_start (engine_cover_start),
      .cam_entry_valid    (cam_entry_valid),
      .cam_entry_row      (cam_entry_row),
      .cam_entry_col_valid(cam_entry_col_valid),
      .cam_entry_col      (cam_entry_col),
      .cam_must_row_count (cam_must_row_count),
      .cam_must_row       (cam_must_row),
      .cam_must_col_count (cam_must_col_count),
      .cam_must_col       (cam_must_col),
      .cam_free_rows      (cam_free_rows),
      .cam_free_cols      (cam_free_cols),
      .cam_unrepairable   (cam_unrepairable),
      .cover_done         (cover_done),
      .cover_unrepairable (cover_unrepairable),
      .cover_row_valid    (cover_row_valid),
      .cover_row          (cover_row),
      .cover_col          (cover_col)
  );

  // Pack the record
  always_comb begin
    cover_record = '0;
    cover_record.row0_valid = cover_row_valid[0];
    cover_record.row0 = cover_row[0];
    cover_record.row1_valid = cover_row_valid[1];
    cover_record.row1 = cover_row[1];
    cover_record.col0 = cover_col[0];
    cover_record.col1 = cover_col[1];
  end

  fz_node_mbist_signature u_signature (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .engine_signature_clear  (engine_signature_clear),
      .engine_signature_write  (engine_signature_write),
      .engine_memory           (engine_memory),
      .engine_signature_failed (engine_signature_failed),
      .cover_unrepairable      (cover_unrepairable),
      .cover_record            (cover_record),
      .signature_word          (5'(resp_mbist_read_addr - NODE_REG_SIGNATURE_BASE)),
      .signature_read_data     (signature_read_data),
      .mbist_tested_count      (mbist_tested_count),
      .mbist_failed_count      (mbist_failed_count),
      .mbist_unrepairable_count(mbist_unrepairable_count)
  );

endmodule
