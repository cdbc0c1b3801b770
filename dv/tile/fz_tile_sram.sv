// Tile SRAM model behind the test port

// Testbench model code mixes int and packed fields and reads part of each record on purpose,
// so widths and unused bits are not linted here.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module fz_tile_sram
  import fz_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [     MEM_SELECT_W-1:0] mem_select,
    input  logic [       MEM_ADDR_W-1:0] mem_addr,
    input  logic [       MEM_DATA_W-1:0] mem_wdata,
    input  logic                         mem_read,
    input  logic                         mem_write,
    input  logic [REPAIR_FIELD_BITS-1:0] repair_bits,
    output logic [       MEM_DATA_W-1:0] mem_rdata
);

  localparam int unsigned MEMORIES = 1 << MEM_SELECT_W;

  // Fault kinds, as in the reference model
  localparam int unsigned FAULT_CELL = 0;
  localparam int unsigned FAULT_ROW = 1;
  localparam int unsigned FAULT_COLUMN = 2;
  localparam int unsigned FAULT_SPARE_ROW = 3;
  localparam int unsigned FAULT_SPARE_COLUMN = 4;

  typedef struct {
    int unsigned kind;
    int unsigned first;
    int unsigned second;
    int unsigned third;
    bit          value;
  } fault_t;

  typedef logic [MEM_DATA_W-1:0] word_t;

  int unsigned     widths         [MEMORIES];
  int unsigned     column_bits    [MEMORIES];
  int unsigned     rows           [MEMORIES];
  fault_t          faults         [MEMORIES]     [$];
  word_t           contents       [int unsigned];

  // Port activity for the testbench
  longint unsigned reads;
  longint unsigned writes;
  int unsigned     stray_accesses;

  word_t           read_stage_q;
  word_t           rdata_q;

  // Configure one memory and forget its contents and faults
  task automatic configure(input int unsigned memory, input int unsigned width,
                           input int unsigned columns_log2, input int unsigned row_count);
    widths[memory] = width;
    column_bits[memory] = columns_log2;
    rows[memory] = row_count;
    faults[memory].delete();
    for (int unsigned address = 0; address < (1 << MEM_ADDR_W); address++)
      if (contents.exists(memory * (1 << MEM_ADDR_W) + address))
        contents.delete(memory * (1 << MEM_ADDR_W) + address);
  endtask

  task automatic add_fault(input int unsigned memory, input int unsigned kind,
                           input int unsigned first, input int unsigned second,
                           input int unsigned third, input bit value);
    fault_t fault;
    fault.kind   = kind;
    fault.first  = first;
    fault.second = second;
    fault.third  = third;
    fault.value  = value;
    faults[memory].push_back(fault);
  endtask

  task automatic clear_faults(input int unsigned memory);
    faults[memory].delete();
  endtask

  // Spare row 0 wins where the chain names one row twice
  function automatic int spare_row_of(int unsigned memory, int unsigned row);
    fz_repair_record_t record;
    record = repair_bits[memory*REPAIR_RECORD_BITS+:REPAIR_RECORD_BITS];
    if (record.row0_valid && record.row0 == row) return 0;
    if (record.row1_valid && record.row1 == row) return 1;
    return -1;
  endfunction

  function automatic int spare_column_of(int unsigned memory, int unsigned io);
    fz_repair_record_t record;
    record = repair_bits[memory*REPAIR_RECORD_BITS+:REPAIR_RECORD_BITS];
    if (record.col0 != 0 && record.col0 == io + 1) return 0;
    if (record.col1 != 0 && record.col1 == io + 1) return 1;
    return -1;
  endfunction

  // Stuck bits of one word; the first fault that names a bit sets it
  function automatic void stuck_bits(input int unsigned memory, input int unsigned row,
                                     input int unsigned column, output word_t mask,
                                     output word_t value);
    word_t full;
    word_t repaired_ios;
    word_t column_spare_bits[2];
    int    spare_row;
    full = '0;
    repaired_ios = '0;
    column_spare_bits[0] = '0;
    column_spare_bits[1] = '0;
    for (int unsigned io = 0; io < widths[memory]; io++) begin
      int spare;
      full[io] = 1'b1;
      spare = spare_column_of(memory, io);
      if (spare >= 0) begin
        repaired_ios[io] = 1'b1;
        column_spare_bits[spare][io] = 1'b1;
      end
    end
    spare_row = spare_row_of(memory, row);
    mask = '0;
    value = '0;
    for (int i = 0; i < faults[memory].size(); i++) begin
      fault_t fault;
      word_t  bits;
      fault = faults[memory][i];
      bits  = '0;
      case (fault.kind)
        FAULT_SPARE_COLUMN:
        if (fault.second == row && fault.third == column && fault.first < 2)
          bits = column_spare_bits[fault.first];
        FAULT_SPARE_ROW:
        if (spare_row >= 0 && fault.first == spare_row && fault.second == column)
          bits = word_t'(1) << fault.third;
        FAULT_CELL:
        if (spare_row < 0 && fault.first == row && fault.second == column)
          bits = word_t'(1) << fault.third;
        FAULT_ROW: if (spare_row < 0 && fault.first == row) bits = full;
        FAULT_COLUMN: if (spare_row < 0) bits = word_t'(1) << fault.first;
        default: bits = '0;
      endcase
      if (fault.kind != FAULT_SPARE_COLUMN) bits &= ~repaired_ios;
      bits &= full & ~mask;
      mask |= bits;
      if (fault.value) value |= bits;
    end
  endfunction

  function automatic bit in_range(int unsigned memory, int unsigned address);
    return widths[memory] != 0 && address < (rows[memory] << column_bits[memory]);
  endfunction

  function automatic word_t read_word(int unsigned memory, int unsigned address);
    word_t stored;
    word_t mask;
    word_t value;
    int unsigned key;
    key = memory * (1 << MEM_ADDR_W) + address;
    stored = contents.exists(key) ? contents[key] : '0;
    stuck_bits(memory, address >> column_bits[memory], address & ((1 << column_bits[memory]) - 1),
               mask, value);
    return (stored & ~mask) | value;
  endfunction

  function automatic word_t width_mask(int unsigned memory);
    word_t full;
    full = '0;
    for (int unsigned io = 0; io < widths[memory]; io++) full[io] = 1'b1;
    return full;
  endfunction

  // Store a write. The contents are an associative array, which takes no nonblocking
  // assignment, and a read never meets a write in one cycle.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (mem_write === 1'b1 && mem_read !== 1'b1 && in_range(mem_select, mem_addr))
      contents[mem_select*(1<<MEM_ADDR_W)+mem_addr] = mem_wdata & width_mask(mem_select);
  end
  /* verilator lint_on BLKSEQ */

  // One operation per cycle; read data is sampled at the end of the second cycle after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stage_q <= '0;
      rdata_q <= '0;
      reads <= 0;
      writes <= 0;
      stray_accesses <= 0;
    end else begin
      if (mem_read && mem_write) begin
        stray_accesses <= stray_accesses + 1;
        $error("tile SRAM: read and write in one cycle");
      end else if (mem_write) begin
        writes <= writes + 1;
        if (!in_range(mem_select, mem_addr)) begin
          stray_accesses <= stray_accesses + 1;
          $error("tile SRAM: write of memory %0d address %0d outside its geometry", mem_select,
                 mem_addr);
        end else begin
          if ((mem_wdata & ~width_mask(mem_select)) != '0)
            $error(
                "tile SRAM: memory %0d written with bits above its width of %0d",
                mem_select,
                widths[mem_select]
            );
        end
      end else if (mem_read) begin
        reads <= reads + 1;
        if (in_range(mem_select, mem_addr)) begin
          read_stage_q <= read_word(mem_select, mem_addr);
        end else begin
          stray_accesses <= stray_accesses + 1;
          read_stage_q   <= '0;
          $error("tile SRAM: read of memory %0d address %0d outside its geometry", mem_select,
                 mem_addr);
        end
      end
      rdata_q <= read_stage_q;
    end
  end

  assign mem_rdata = rdata_q;

endmodule

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on UNUSEDSIGNAL */
