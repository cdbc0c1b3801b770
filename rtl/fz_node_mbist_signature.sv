// MBIST tile signature

module fz_node_mbist_signature
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Run start and per-memory results
    input logic                                 engine_signature_clear,
    input logic                                 engine_signature_write,
    input logic              [MEM_SELECT_W-1:0] engine_memory,
    input logic                                 engine_signature_failed,
    input logic                                 cover_unrepairable,
    input fz_repair_record_t                    cover_record,

    // Register reads, one 32-bit word of the signature
    input  logic [ 4:0] signature_word,
    output logic [31:0] signature_read_data,

    output logic [31:0] mbist_tested_count,
    output logic [31:0] mbist_failed_count,
    output logic [31:0] mbist_unrepairable_count
);

  localparam int unsigned STATUS_WORD = REPAIR_FIELD_WORDS;

  logic [REPAIR_FIELD_BITS-1:0] field_q;
  logic [    MEMS_PER_TILE-1:0] tested_q;
  logic [    MEMS_PER_TILE-1:0] failed_q;
  logic [    MEMS_PER_TILE-1:0] unrepairable_q;

  // Store the record and status of each tested memory
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_q <= '0;
      tested_q <= '0;
      failed_q <= '0;
      unrepairable_q <= '0;
    end else if (engine_signature_clear) begin
      field_q <= '0;
      tested_q <= '0;
      failed_q <= '0;
      unrepairable_q <= '0;
    end else if (engine_signature_write) begin
      field_q[engine_memory*REPAIR_RECORD_BITS+:REPAIR_RECORD_BITS] <= cover_record;
      tested_q[engine_memory] <= 1'b1;
      failed_q[engine_memory] <= engine_signature_failed;
      unrepairable_q[engine_memory] <= cover_unrepairable;
    end
  end

  // Read one word
  always_comb begin
    signature_read_data = '0;
    if (signature_word < 5'(STATUS_WORD)) begin
      signature_read_data = field_q[signature_word*32+:32];
    end else if (signature_word == 5'(STATUS_WORD)) begin
      signature_read_data = {failed_q, tested_q};
    end else if (signature_word == 5'(STATUS_WORD + 1)) begin
      signature_read_data = {16'd0, unrepairable_q};
    end
  end

  // Count the memories of each mask
  always_comb begin
    mbist_tested_count = '0;
    mbist_failed_count = '0;
    mbist_unrepairable_count = '0;
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      mbist_tested_count = mbist_tested_count + 32'(tested_q[memory]);
      mbist_failed_count = mbist_failed_count + 32'(failed_q[memory]);
      mbist_unrepairable_count = mbist_unrepairable_count + 32'(unrepairable_q[memory]);
    end
  end

endmodule
