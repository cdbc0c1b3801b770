// MBIST run sequencing

module fz_node_mbist_engine
  import fz_pkg::*;
#(
    localparam int unsigned ROW_W = $clog2(MEM_ROWS_MAX),
    localparam int unsigned COLUMN_W = 3,
    localparam int unsigned ELEMENT_W = $clog2(MARCH_ELEMENTS),
    localparam int unsigned OP_W = $clog2(MARCH_OPS),
    localparam int unsigned MEMORY_W = MEM_SELECT_W + 1,
    localparam int unsigned DRAIN_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Program
    input fz_march_element_t [MARCH_ELEMENTS-1:0] regs_engine_element,
    input fz_mbist_control_t                      regs_engine_control,
    input fz_mem_geometry_t  [ MEMS_PER_TILE-1:0] regs_engine_geometry,

    // Stream markers
    input  logic shifter_mbist_start,
    input  logic shifter_mbist_pause,
    input  logic shifter_mbist_resume,
    input  logic shifter_mbist_abort,
    output logic mbist_shifter_paused,
    output logic mbist_shifter_done,

    // Repair chain read-back
    output logic                         mbist_repair_readback,
    input  logic                         repair_mbist_readback_done,
    input  logic [REPAIR_FIELD_BITS-1:0] repair_mbist_field,

    // Address and data
    output logic                            engine_address_load,
    output logic                            engine_address_step,
    output logic                            engine_address_descending,
    output logic                            engine_address_fast_row,
    output logic         [       ROW_W-1:0] engine_address_row_last,
    output logic         [    COLUMN_W-1:0] engine_address_column_last,
    output logic         [             1:0] engine_address_column_bits,
    input  logic                            address_last,
    output logic                            engine_data_issue,
    output fz_march_op_e                    engine_data_op,
    output logic         [  MEM_DATA_W-1:0] engine_data_width_mask,
    output logic         [MEM_SELECT_W-1:0] engine_data_memory,
    input  logic                            data_ra_fail_valid,

    // Redundancy analysis
    output logic       engine_ra_clear,
    output logic [1:0] engine_ra_free_rows,
    output logic [1:0] engine_ra_free_cols,
    output logic       engine_cover_start,
    input  logic       cover_done,

    // Signature
    output logic engine_signature_clear,
    output logic engine_signature_write,
    output logic engine_signature_failed,

    // Status
    output logic [            31:0] engine_operations,
    output logic [MEM_SELECT_W-1:0] engine_memory,
    output logic                    engine_paused,
    output logic                    engine_ended,
    output logic                    engine_aborted,
    output logic                    mbist_busy
);

  localparam int unsigned DRAIN_CYCLES = MEM_READ_LATENCY + 6;

  typedef enum logic [3:0] {
    ENGINE_IDLE     = 4'd0,
    ENGINE_READBACK = 4'd1,
    ENGINE_SELECT   = 4'd2,
    ENGINE_LOAD     = 4'd3,
    ENGINE_RUN      = 4'd4,
    ENGINE_DRAIN    = 4'd5,
    ENGINE_COVER    = 4'd6,
    ENGINE_HALT     = 4'd7,
    ENGINE_PAUSED   = 4'd8,
    ENGINE_FINISH   = 4'd9
  } fz_engine_state_e;

  fz_engine_state_e                      state_q;
  logic              [     MEMORY_W-1:0] memory_q;
  logic              [ MEM_SELECT_W-1:0] memory_current_q;
  logic              [    ELEMENT_W-1:0] element_q;
  logic              [         OP_W-1:0] op_q;
  logic              [        ROW_W-1:0] row_last_q;
  logic              [     COLUMN_W-1:0] column_last_q;
  logic              [              1:0] column_bits_q;
  logic              [   MEM_DATA_W-1:0] width_mask_q;
  logic                                  failed_q;
  logic                                  pause_pending_q;
  logic                                  abort_pending_q;
  logic                                  paused_pulse_q;
  logic                                  done_pulse_q;
  logic              [             31:0] operations_q;
  logic                                  ended_q;
  logic                                  aborted_q;

  logic              [      DRAIN_W-1:0] drain_q;
  logic                                  active;
  logic                                  halt_request;
  logic                                  pipes_empty;
  logic              [MEMS_PER_TILE-1:0] remaining;
  logic                                  memory_found;
  logic              [ MEM_SELECT_W-1:0] memory_next;
  // Each of these is read only for some of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  fz_mem_geometry_t                      geometry;
  fz_march_element_t                     element;
  fz_march_element_t                     element_next;
  fz_repair_record_t                     used_record;
  fz_mbist_control_t                     control;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  last_op;
  logic                                  last_element;
  logic                                  run_issue;

  assign control = regs_engine_control;
  assign active = (state_q != ENGINE_IDLE);
  assign halt_request = pause_pending_q || abort_pending_q;
  // Wait out the compare and CAM pipeline for a fixed time after the last operation,
  // so the cycles of a memory do not depend on where its last read falls
  assign pipes_empty = (drain_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else if ((state_q == ENGINE_DRAIN) || (state_q == ENGINE_HALT)) begin
      if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end
    end else begin
      drain_q <= DRAIN_W'(DRAIN_CYCLES - 1);
    end
  end


  // Find the next enabled memory
  always_comb begin
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      remaining[memory] = control.mem_enable[memory] && (MEMORY_W'(memory) >= memory_q);
    end
    memory_found = |remaining;
    memory_next  = '0;
    for (int memory = MEMS_PER_TILE - 1; memory >= 0; memory--) begin
      if (remaining[memory]) begin
        memory_next = MEM_SELECT_W'(memory);
      end
    end
    geometry = regs_engine_geometry[memory_next];
  end

  // Current and next march element
  assign element = regs_engine_element[element_q];
  assign element_next = regs_engine_element[element_q+1'b1];
  assign last_op = ({1'b0, op_q} == (OP_W + 1)'(element.op_count) - 1'b1);
  assign last_element = ({1'b0, element_q} == (ELEMENT_W + 1)'(control.element_count) - 1'b1);
  assign run_issue = (state_q == ENGINE_RUN) && !halt_request;

  // Run state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENGINE_IDLE;
      memory_q <= '0;
      element_q <= '0;
      op_q <= '0;
    end else begin
      case (state_q)
        ENGINE_IDLE: begin
          if (shifter_mbist_start) begin
            state_q  <= ENGINE_READBACK;
            memory_q <= '0;
          end
        end
        ENGINE_READBACK: begin
          if (repair_mbist_readback_done) begin
            state_q <= ENGINE_SELECT;
          end
        end
        ENGINE_SELECT: begin
          if (abort_pending_q || !memory_found) begin
            state_q <= ENGINE_FINISH;
          end else begin
            state_q  <= ENGINE_LOAD;
            memory_q <= {1'b0, memory_next};
          end
        end
        ENGINE_LOAD: begin
          state_q <= ENGINE_RUN;
          element_q <= '0;
          op_q <= '0;
        end
        ENGINE_RUN: begin
          if (halt_request) begin
            state_q <= ENGINE_HALT;
          end else if (last_op) begin
            op_q <= '0;
            if (address_last) begin
              element_q <= element_q + 1'b1;
              if (last_element) begin
                state_q <= ENGINE_DRAIN;
              end
            end
          end else begin
            op_q <= op_q + 1'b1;
          end
        end
        ENGINE_DRAIN: begin
          if (pipes_empty) begin
            state_q <= ENGINE_COVER;
          end
        end
        ENGINE_COVER: begin
          if (cover_done) begin
            state_q  <= ENGINE_SELECT;
            memory_q <= memory_q + 1'b1;
          end
        end
        ENGINE_HALT: begin
          if (pipes_empty) begin
            state_q <= abort_pending_q ? ENGINE_FINISH : ENGINE_PAUSED;
          end
        end
        ENGINE_PAUSED: begin
          if (abort_pending_q) begin
            state_q <= ENGINE_FINISH;
          end else if (shifter_mbist_resume) begin
            state_q <= ENGINE_RUN;
          end
        end
        default: begin
          state_q <= ENGINE_IDLE;
        end
      endcase
    end
  end

  // Memory under test or last tested. memory_q moves past the last memory before the
  // search that ends the run, so the status field keeps its own copy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_current_q <= '0;
    end else if ((state_q == ENGINE_IDLE) && shifter_mbist_start) begin
      memory_current_q <= '0;
    end else if ((state_q == ENGINE_SELECT) && !abort_pending_q && memory_found) begin
      memory_current_q <= memory_next;
    end
  end

  // Geometry of the selected memory
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_last_q <= '0;
      column_last_q <= '0;
      column_bits_q <= '0;
      width_mask_q <= '0;
    end else if ((state_q == ENGINE_SELECT) && memory_found) begin
      row_last_q <= ROW_W'(geometry.rows - 1'b1);
      column_last_q <= COLUMN_W'((4'd1 << geometry.column_bits) - 1'b1);
      column_bits_q <= geometry.column_bits;
      for (int bit_index = 0; bit_index < MEM_DATA_W; bit_index++) begin
        width_mask_q[bit_index] <= (7'(bit_index) < geometry.width);
      end
    end
  end

  // Markers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_pending_q <= 1'b0;
      abort_pending_q <= 1'b0;
    end else if (!active) begin
      pause_pending_q <= 1'b0;
      abort_pending_q <= 1'b0;
    end else begin
      if (shifter_mbist_abort) begin
        abort_pending_q <= 1'b1;
      end
      if ((state_q == ENGINE_PAUSED) && shifter_mbist_resume) begin
        pause_pending_q <= 1'b0;
      end else if (shifter_mbist_pause && (state_q != ENGINE_PAUSED)) begin
        pause_pending_q <= 1'b1;
      end
      if (state_q == ENGINE_FINISH) begin
        pause_pending_q <= 1'b0;
        abort_pending_q <= 1'b0;
      end
    end
  end

  // Failing memory flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= 1'b0;
    end else if (state_q == ENGINE_LOAD) begin
      failed_q <= 1'b0;
    end else if (data_ra_fail_valid) begin
      failed_q <= 1'b1;
    end
  end

  // Responses and run status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paused_pulse_q <= 1'b0;
      done_pulse_q <= 1'b0;
      operations_q <= '0;
      ended_q <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      paused_pulse_q <= (state_q == ENGINE_HALT) && pipes_empty && !abort_pending_q;
      done_pulse_q   <= (state_q == ENGINE_FINISH);
      if ((state_q == ENGINE_IDLE) && shifter_mbist_start) begin
        operations_q <= '0;
        ended_q <= 1'b0;
        aborted_q <= 1'b0;
      end else if (run_issue) begin
        operations_q <= operations_q + 1'b1;
      end else if (state_q == ENGINE_FINISH) begin
        ended_q   <= 1'b1;
        aborted_q <= abort_pending_q;
      end
    end
  end

  // Free spares of the selected memory from the chain read back
  assign used_record = fz_repair_record_t'(repair_mbist_field[memory_q[MEM_SELECT_W-1:0]*REPAIR_RECORD_BITS+:REPAIR_RECORD_BITS]);
  assign engine_ra_free_rows = 2'd2 - 2'(used_record.row0_valid) - 2'(used_record.row1_valid);
  assign engine_ra_free_cols = 2'd2 - 2'(used_record.col0 != '0) - 2'(used_record.col1 != '0);
  assign engine_ra_clear = (state_q == ENGINE_LOAD);

  assign mbist_repair_readback = (state_q == ENGINE_READBACK);

  assign engine_address_load = (state_q == ENGINE_LOAD) || (run_issue && last_op && address_last);
  assign engine_address_step = run_issue && last_op && !address_last;
  assign engine_address_descending = (state_q == ENGINE_LOAD) ? regs_engine_element[0].descending :
                                                                 element_next.descending;
  assign engine_address_fast_row = (state_q == ENGINE_LOAD) ? regs_engine_element[0].fast_row :
                                                               element_next.fast_row;
  assign engine_address_row_last = row_last_q;
  assign engine_address_column_last = column_last_q;
  assign engine_address_column_bits = column_bits_q;

  assign engine_data_issue = run_issue;
  assign engine_data_op = element.ops[op_q];
  assign engine_data_width_mask = width_mask_q;
  assign engine_data_memory = memory_q[MEM_SELECT_W-1:0];

  assign engine_cover_start = (state_q == ENGINE_DRAIN) && pipes_empty;
  assign engine_signature_clear = (state_q == ENGINE_IDLE) && shifter_mbist_start;
  assign engine_signature_write = (state_q == ENGINE_COVER) && cover_done;
  assign engine_signature_failed = failed_q;

  assign mbist_shifter_paused = paused_pulse_q;
  assign mbist_shifter_done = done_pulse_q;
  assign engine_operations = operations_q;
  assign engine_memory = memory_current_q;
  assign engine_paused = (state_q == ENGINE_PAUSED);
  assign engine_ended = ended_q;
  assign engine_aborted = aborted_q;
  assign mbist_busy = active || done_pulse_q;

endmodule
