// Tile SRAM model check

// Testbench code mixes int and packed fields on purpose, so widths are not linted here.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module fz_sram_tb;
  import fz_pkg::*;

  localparam int unsigned CASE_WORDS = 1 << 18;
  localparam logic [31:0] CASE_MAGIC = 32'h465A5331;
  localparam int unsigned OP_END = 0;
  localparam int unsigned OP_CONFIG = 1;
  localparam int unsigned OP_FAULT = 2;
  localparam int unsigned OP_REPAIR = 3;
  localparam int unsigned OP_WRITE = 4;
  localparam int unsigned OP_READ = 5;
  localparam int unsigned OP_IDLE = 6;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  typedef struct {
    longint unsigned         due;
    logic [MEM_DATA_W-1:0]   expected;
    int unsigned             memory;
    int unsigned             address;
  } read_t;

  logic                         clk;
  logic                         rst_n;
  logic [MEM_SELECT_W-1:0]      mem_select;
  logic [MEM_ADDR_W-1:0]        mem_addr;
  logic [MEM_DATA_W-1:0]        mem_wdata;
  logic                         mem_read;
  logic                         mem_write;
  logic [REPAIR_FIELD_BITS-1:0] repair_bits;
  logic [MEM_DATA_W-1:0]        mem_rdata;
  logic [MEM_DATA_W-1:0]        read_expected;

  logic [31:0]     case_words[CASE_WORDS];
  read_t           pending[$];
  longint unsigned cycle;
  int unsigned     checks;
  int unsigned     errors;
  int unsigned     reads_checked;

  fz_tile_sram dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .mem_select (mem_select),
    .mem_addr   (mem_addr),
    .mem_wdata  (mem_wdata),
    .mem_read   (mem_read),
    .mem_write  (mem_write),
    .repair_bits(repair_bits),
    .mem_rdata  (mem_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 50) $display("ERROR [cycle %0d] %s", cycle, what);
    end
  endfunction

  // Read data is due at the end of the second cycle after the read
  always @(posedge clk) begin
    while (pending.size() != 0 && pending[0].due == cycle) begin
      read_t read;
      read = pending.pop_front();
      check(mem_rdata === read.expected,
            $sformatf("memory %0d address %0d read %018h, expected %018h", read.memory,
                      read.address, mem_rdata, read.expected));
      reads_checked++;
    end
    if (rst_n === 1'b1 && mem_read === 1'b1) begin
      read_t read;
      read.due = cycle + 2;
      read.expected = read_expected;
      read.memory = mem_select;
      read.address = mem_addr;
      pending.push_back(read);
    end
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL (watchdog)");
      $fatal(1, "watchdog");
    end
  end

  function automatic logic [MEM_DATA_W-1:0] data_at(int unsigned index);
    return {case_words[index+2][7:0], case_words[index+1], case_words[index]};
  endfunction

  initial begin
    string       case_path;
    int unsigned pc;
    bit          done;
    cycle = 0;
    checks = 0;
    errors = 0;
    reads_checked = 0;
    rst_n = 1'b0;
    mem_select = '0;
    mem_addr = '0;
    mem_wdata = '0;
    mem_read = 1'b0;
    mem_write = 1'b0;
    read_expected = '0;
    repair_bits = '0;
    if (!$value$plusargs("case=%s", case_path)) begin
      $display("RESULT: FAIL (no +case= file given)");
      $fatal(1, "no case file");
    end
    $readmemh(case_path, case_words);
    check(case_words[0] === CASE_MAGIC, "case file has no magic word");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    pc = 1;
    done = (case_words[0] !== CASE_MAGIC);
    while (!done) begin
      int unsigned op;
      int unsigned count;
      if (pc >= CASE_WORDS || $isunknown(case_words[pc])) begin
        check(0, "case file ends without an end step");
        break;
      end
      op = case_words[pc][31:24];
      count = case_words[pc][23:0];
      case (op)
        OP_END: done = 1;
        OP_CONFIG:
        dut.configure(case_words[pc+1], case_words[pc+2], case_words[pc+3], case_words[pc+4]);
        OP_FAULT:
        dut.add_fault(case_words[pc+1], case_words[pc+2], case_words[pc+3], case_words[pc+4],
                      case_words[pc+5], case_words[pc+6][0]);
        OP_REPAIR: begin
          for (int w = 0; w < REPAIR_FIELD_WORDS; w++)
            repair_bits[32*w+:32] = case_words[pc+1+w];
        end
        OP_WRITE, OP_READ: begin
          mem_select = case_words[pc+1];
          mem_addr = case_words[pc+2];
          mem_write = (op == OP_WRITE);
          mem_read = (op == OP_READ);
          mem_wdata = (op == OP_WRITE) ? data_at(pc + 3) : '0;
          read_expected = (op == OP_READ) ? data_at(pc + 3) : '0;
          @(negedge clk);
          mem_write = 1'b0;
          mem_read = 1'b0;
        end
        OP_IDLE: repeat (case_words[pc+1]) @(negedge clk);
        default: begin
          check(0, $sformatf("unknown step %0d", op));
          done = 1;
        end
      endcase
      pc += count + 1;
    end
    repeat (4) @(negedge clk);
    check(pending.size() == 0, "reads left without data");
    $display("reads checked: %0d, writes: %0d", reads_checked, dut.writes);
    if (errors == 0 && reads_checked != 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", errors, checks);
      $fatal(1, "test failed");
    end
  end

endmodule

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
