// MBIST data background, test port and read compare

module fz_node_mbist_data
  import fz_pkg::*;
#(
    localparam int unsigned ROW_W = $clog2(MEM_ROWS_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Operation issued this cycle
    input logic                              engine_data_issue,
    input fz_march_op_e                      engine_data_op,
    input fz_background_e                    engine_data_background,
    input logic           [  MEM_DATA_W-1:0] engine_data_width_mask,
    input logic           [MEM_SELECT_W-1:0] engine_data_memory,
    input logic           [       ROW_W-1:0] address_row,
    input logic                              address_column_odd,
    input logic           [  MEM_ADDR_W-1:0] address_word,

    // SRAM test port
    output logic [MEM_SELECT_W-1:0] mbist_tile_mem_select,
    output logic [  MEM_ADDR_W-1:0] mbist_tile_mem_addr,
    output logic [  MEM_DATA_W-1:0] mbist_tile_mem_wdata,
    output logic                    mbist_tile_mem_read,
    output logic                    mbist_tile_mem_write,
    input  logic [  MEM_DATA_W-1:0] tile_mem_rdata,

    // Fails to redundancy analysis
    output logic                  data_ra_fail_valid,
    output logic [     ROW_W-1:0] data_ra_fail_row,
    output logic [MEM_DATA_W-1:0] data_ra_fail_bits,
    output logic                  data_busy
);

  // The first stage lines up with the port, so the last one is valid in the sampling cycle
  localparam int unsigned WAIT_STAGES = MEM_READ_LATENCY + 1;

  logic [  MEM_DATA_W-1:0]                 background;
  logic [  MEM_DATA_W-1:0]                 op_data;
  logic                                    op_read;
  logic                                    op_inverted;

  logic [MEM_SELECT_W-1:0]                 select_q;
  logic [  MEM_ADDR_W-1:0]                 addr_q;
  logic [  MEM_DATA_W-1:0]                 wdata_q;
  logic                                    read_q;
  logic                                    write_q;

  logic [ WAIT_STAGES-1:0]                 wait_valid_q;
  logic [ WAIT_STAGES-1:0][     ROW_W-1:0] wait_row_q;
  logic [ WAIT_STAGES-1:0][MEM_DATA_W-1:0] wait_expected_q;
  logic                                    sample_valid_q;
  logic [       ROW_W-1:0]                 sample_row_q;
  logic [  MEM_DATA_W-1:0]                 sample_expected_q;
  logic [  MEM_DATA_W-1:0]                 sample_rdata_q;
  logic                                    fail_valid_q;
  logic [       ROW_W-1:0]                 fail_row_q;
  logic [  MEM_DATA_W-1:0]                 fail_bits_q;
  logic [  MEM_DATA_W-1:0]                 difference;

  // Background bit i at row r and column address c
  always_comb begin
    for (int bit_index = 0; bit_index < MEM_DATA_W; bit_index++) begin
      case (engine_data_background)
        BACKGROUND_CHECKERBOARD:
        background[bit_index] = address_row[0] ^ address_column_odd ^ bit_index[0];
        BACKGROUND_ROW_STRIPE: background[bit_index] = address_row[0];
        BACKGROUND_COLUMN_STRIPE: background[bit_index] = bit_index[0];
        default: background[bit_index] = 1'b0;
      endcase
    end
  end

  assign op_read = (engine_data_op == MARCH_R0) || (engine_data_op == MARCH_R1);
  assign op_inverted = (engine_data_op == MARCH_R1) || (engine_data_op == MARCH_W1);
  assign op_data = (background ^ {MEM_DATA_W{op_inverted}}) & engine_data_width_mask;

  // Drive the test port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
      addr_q   <= '0;
      wdata_q  <= '0;
      read_q   <= 1'b0;
      write_q  <= 1'b0;
    end else begin
      read_q  <= engine_data_issue && op_read;
      write_q <= engine_data_issue && !op_read;
      if (engine_data_issue) begin
        select_q <= engine_data_memory;
        addr_q   <= address_word;
        wdata_q  <= op_read ? '0 : op_data;
      end
    end
  end

  // Carry the expected data over the read latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
      wait_row_q <= '0;
      wait_expected_q <= '0;
    end else begin
      wait_valid_q[0] <= engine_data_issue && op_read;
      for (int stage = 1; stage < WAIT_STAGES; stage++) begin
        wait_valid_q[stage] <= wait_valid_q[stage-1];
      end
      if (engine_data_issue && op_read) begin
        wait_row_q[0] <= address_row;
        wait_expected_q[0] <= op_data;
      end
      for (int stage = 1; stage < WAIT_STAGES; stage++) begin
        if (wait_valid_q[stage-1]) begin
          wait_row_q[stage] <= wait_row_q[stage-1];
          wait_expected_q[stage] <= wait_expected_q[stage-1];
        end
      end
    end
  end

  // Sample the read data at the end of the latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q <= 1'b0;
      sample_row_q <= '0;
      sample_expected_q <= '0;
      sample_rdata_q <= '0;
    end else begin
      sample_valid_q <= wait_valid_q[WAIT_STAGES-1];
      if (wait_valid_q[WAIT_STAGES-1]) begin
        sample_row_q <= wait_row_q[WAIT_STAGES-1];
        sample_expected_q <= wait_expected_q[WAIT_STAGES-1];
        sample_rdata_q <= tile_mem_rdata;
      end
    end
  end

  // Compare the bits inside the width
  assign difference = (sample_rdata_q ^ sample_expected_q) & engine_data_width_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid_q <= 1'b0;
      fail_row_q   <= '0;
      fail_bits_q  <= '0;
    end else begin
      fail_valid_q <= sample_valid_q && (difference != '0);
      if (sample_valid_q) begin
        fail_row_q  <= sample_row_q;
        fail_bits_q <= difference;
      end
    end
  end

  assign mbist_tile_mem_select = select_q;
  assign mbist_tile_mem_addr = addr_q;
  assign mbist_tile_mem_wdata = wdata_q;
  assign mbist_tile_mem_read = read_q;
  assign mbist_tile_mem_write = write_q;
  assign data_ra_fail_valid = fail_valid_q;
  assign data_ra_fail_row = fail_row_q;
  assign data_ra_fail_bits = fail_bits_q;
  assign data_busy = read_q || (wait_valid_q != '0) || sample_valid_q || fail_valid_q;

endmodule
