// Tile model testbench

module fz_tile_model_tb;
  import fz_pkg::*;
  import fz_tile_pkg::*;

  localparam logic [3:0] TILE_TYPE = 4'd5;
  localparam int unsigned RANDOM_PATTERNS = 1500;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned ACK_TIMEOUT = 200;
  localparam int unsigned REPAIR_BITS = 640;

  // Scan cell offsets as documented in the tile model chapter
  localparam int unsigned CHAINS = 8;
  localparam int unsigned LENGTH = 38;
  localparam int unsigned CELLS = CHAINS * LENGTH;
  localparam int unsigned OFF_ADD_A = 0;
  localparam int unsigned OFF_ADD_B = 32;
  localparam int unsigned OFF_ADD_CARRY_IN = 64;
  localparam int unsigned OFF_ADD_INVERT_B = 65;
  localparam int unsigned OFF_ADD_SUM = 66;
  localparam int unsigned OFF_ADD_CARRY_OUT = 98;
  localparam int unsigned OFF_ADD_OVERFLOW = 99;
  localparam int unsigned OFF_ADD_ZERO = 100;
  localparam int unsigned OFF_SHIFT_DATA = 101;
  localparam int unsigned OFF_SHIFT_AMOUNT = 165;
  localparam int unsigned OFF_SHIFT_MODE = 171;
  localparam int unsigned OFF_SHIFT_RESULT = 174;
  localparam int unsigned OFF_MUL_A = 238;
  localparam int unsigned OFF_MUL_B = 254;
  localparam int unsigned OFF_MUL_A_SIGNED = 270;
  localparam int unsigned OFF_MUL_B_SIGNED = 271;
  localparam int unsigned OFF_MUL_PRODUCT = 272;

  typedef logic [CELLS-1:0] cells_t;

  typedef struct {
    logic [31:0] add_a;
    logic [31:0] add_b;
    logic        add_carry_in;
    logic        add_invert_b;
    logic [63:0] shift_data;
    logic [5:0]  shift_amount;
    logic [2:0]  shift_mode;
    logic [15:0] mul_a;
    logic [15:0] mul_b;
    logic        mul_a_signed;
    logic        mul_b_signed;
  } operands_t;

  logic            clk;
  logic            rst_n;
  fz_tile_ctl_t    ctl;
  fz_tile_sts_t    sts;

  int unsigned     checks;
  int unsigned     errors;
  longint unsigned cycle;
  cells_t          unload_expected;
  bit              unload_check;

  fz_tile_model #(
      .TILE_TYPE    (TILE_TYPE),
      .CAPTURE_MODE (CAPTURE_NORMAL),
      .CAPTURE_DELAY(3)
  ) u_tile (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .sts  (sts)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(WATCHDOG_CYCLES)) begin
      $display("RESULT: FAIL (watchdog after %0d cycles)", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: %s", cycle, message);
      end
    end
  endtask

  // Reference arithmetic on plain operators
  function automatic logic [31:0] random_word();
    case ($urandom_range(
        7
    ))
      0: return 32'h0;
      1: return 32'hffff_ffff;
      2: return 32'h8000_0000;
      3: return 32'h7fff_ffff;
      default: return $urandom();
    endcase
  endfunction

  function automatic logic [15:0] random_half();
    case ($urandom_range(
        7
    ))
      0: return 16'h0;
      1: return 16'hffff;
      2: return 16'h8000;
      3: return 16'h7fff;
      default: return 16'($urandom());
    endcase
  endfunction

  function automatic operands_t random_operands();
    operands_t operands;
    operands.add_a = random_word();
    operands.add_b = random_word();
    operands.add_carry_in = 1'($urandom());
    operands.add_invert_b = 1'($urandom());
    operands.shift_data = {random_word(), random_word()};
    operands.shift_amount = 6'($urandom());
    operands.shift_mode = 3'($urandom());
    operands.mul_a = random_half();
    operands.mul_b = random_half();
    operands.mul_a_signed = 1'($urandom());
    operands.mul_b_signed = 1'($urandom());
    return operands;
  endfunction

  function automatic logic [63:0] reference_shift(input logic [63:0] data, input logic [5:0] amount,
                                                  input logic [2:0] mode);
    int unsigned distance = 32'(amount);
    logic [127:0] doubled = {data, data};
    if (mode[1]) begin
      if (mode[0]) begin
        return doubled[distance+:64];
      end
      return doubled[64-distance+:64];
    end
    if (mode[0]) begin
      if (mode[2]) begin
        return 64'($signed(data) >>> distance);
      end
      return data >> distance;
    end
    if (mode[2] && data[0]) begin
      return (data << distance) | ((64'd1 << distance) - 64'd1);
    end
    return data << distance;
  endfunction

  function automatic cells_t expected_cells(input operands_t operands, input bit captured);
    cells_t        cells = '0;
    logic   [31:0] operand_b;
    logic   [32:0] total;
    longint        factor_a;
    longint        factor_b;

    cells[OFF_ADD_A+:32] = operands.add_a;
    cells[OFF_ADD_B+:32] = operands.add_b;
    cells[OFF_ADD_CARRY_IN] = operands.add_carry_in;
    cells[OFF_ADD_INVERT_B] = operands.add_invert_b;
    cells[OFF_SHIFT_DATA+:64] = operands.shift_data;
    cells[OFF_SHIFT_AMOUNT+:6] = operands.shift_amount;
    cells[OFF_SHIFT_MODE+:3] = operands.shift_mode;
    cells[OFF_MUL_A+:16] = operands.mul_a;
    cells[OFF_MUL_B+:16] = operands.mul_b;
    cells[OFF_MUL_A_SIGNED] = operands.mul_a_signed;
    cells[OFF_MUL_B_SIGNED] = operands.mul_b_signed;
    if (!captured) begin
      return cells;
    end

    operand_b = operands.add_invert_b ? ~operands.add_b : operands.add_b;
    total = {1'b0, operands.add_a} + {1'b0, operand_b} + 33'(operands.add_carry_in);
    cells[OFF_ADD_SUM+:32] = total[31:0];
    cells[OFF_ADD_CARRY_OUT] = total[32];
    cells[OFF_ADD_OVERFLOW] = (operands.add_a[31] == operand_b[31])
                              && (total[31] != operands.add_a[31]);
    cells[OFF_ADD_ZERO] = (total[31:0] == 32'd0);

    cells[OFF_SHIFT_RESULT+:64] =
        reference_shift(operands.shift_data, operands.shift_amount, operands.shift_mode);

    factor_a = operands.mul_a_signed ? longint'($signed(operands.mul_a)) : longint'(operands.mul_a);
    factor_b = operands.mul_b_signed ? longint'($signed(operands.mul_b)) : longint'(operands.mul_b);
    cells[OFF_MUL_PRODUCT+:32] = 32'(factor_a * factor_b);
    return cells;
  endfunction

  function automatic cells_t random_cells();
    cells_t cells;
    for (int unsigned index = 0; index < CELLS; index++) begin
      cells[index] = 1'($urandom());
    end
    return cells;
  endfunction

  // Keep only the result cells, to load random bits into them
  function automatic cells_t output_bits(input cells_t source);
    cells_t result = '0;
    result[OFF_ADD_SUM+:35] = source[OFF_ADD_SUM+:35];
    result[OFF_SHIFT_RESULT+:64] = source[OFF_SHIFT_RESULT+:64];
    result[OFF_MUL_PRODUCT+:32] = source[OFF_MUL_PRODUCT+:32];
    return result;
  endfunction

  // Shift one pattern in while the previous one comes out
  task automatic scan_pattern(input cells_t load, input int unsigned max_gap);
    for (int unsigned slot = 0; slot < LENGTH; slot++) begin
      // Idle with the strobe low, or with scan enable low, which must not shift either
      repeat ($urandom_range(
          max_gap
      )) begin
        @(negedge clk);
        ctl.scan_enable = 1'($urandom());
        ctl.shift_strobe = !ctl.scan_enable && 1'($urandom());
        ctl.scan_in = 8'($urandom());
      end
      @(negedge clk);
      for (int unsigned chain = 0; chain < CHAINS; chain++) begin
        ctl.scan_in[chain] = load[chain*LENGTH+slot];
        if (unload_check) begin
          check(sts.scan_out[chain] == unload_expected[chain*LENGTH+slot], $sformatf(
                "chain %0d slot %0d unloaded %0b, expected %0b",
                chain,
                slot,
                sts.scan_out[chain],
                unload_expected[chain*LENGTH+slot]
                ));
        end
      end
      ctl.scan_enable  = 1'b1;
      ctl.shift_strobe = 1'b1;
    end
    @(negedge clk);
    ctl.shift_strobe = 1'b0;
    ctl.scan_in = '0;
  endtask

  // Run one four-phase handshake and check its timing for a normal answer
  task automatic capture_normal(input int unsigned delay);
    int unsigned edges = 0;
    int unsigned hold;
    ctl.scan_enable = 1'b0;
    repeat ($urandom_range(3)) @(negedge clk);
    ctl.capture_req = 1'b1;
    while (!sts.capture_ack && edges < ACK_TIMEOUT) begin
      @(negedge clk);
      edges++;
    end
    check(edges == delay + 3, $sformatf("ack after %0d edges, expected %0d", edges, delay + 3));
    hold = $urandom_range(4);
    repeat (hold) begin
      @(negedge clk);
      check(sts.capture_ack, "ack fell while req was high");
    end
    ctl.capture_req = 1'b0;
    @(negedge clk);
    check(!sts.capture_ack, "ack did not fall on the first edge with req low");
  endtask

  // Run the scan phases
  task automatic run_scan(input int unsigned patterns, input bit directed);
    operands_t operands;
    cells_t    load;
    int unsigned delay;
    int unsigned captures_before;
    for (int unsigned pattern = 0; pattern < patterns; pattern++) begin
      operands = random_operands();
      if (directed) begin
        operands.shift_amount = 6'(pattern % 64);
        operands.shift_mode   = 3'((pattern / 64) % 8);
      end
      load = expected_cells(operands, 1'b0) | output_bits(random_cells());
      scan_pattern(load, (pattern % 4 == 0) ? 3 : 0);
      delay = $urandom_range(12);
      u_tile.configure_capture(CAPTURE_NORMAL, delay);
      captures_before = u_tile.capture_count;
      capture_normal(delay);
      check(u_tile.capture_count == captures_before + 1, "capture count did not step by one");
      unload_expected = expected_cells(operands, 1'b1);
      unload_check = 1'b1;
    end
  endtask

  // Check requests that get no answer or a late one
  task automatic run_capture_faults();
    operands_t operands;
    cells_t    load;
    int unsigned delay;
    int unsigned edges;
    int unsigned dropped_before;
    int unsigned captures_before;

    $display("[tile tb] capture request never answered");
    u_tile.configure_capture(CAPTURE_NEVER, 0);
    captures_before = u_tile.capture_count;
    operands = random_operands();
    load = expected_cells(operands, 1'b0) | output_bits(random_cells());
    scan_pattern(load, 0);
    ctl.scan_enable = 1'b0;
    ctl.capture_req = 1'b1;
    repeat (150) begin
      @(negedge clk);
      check(!sts.capture_ack, "ack raised in never-answer mode");
    end
    ctl.capture_req = 1'b0;
    repeat (20) begin
      @(negedge clk);
      check(!sts.capture_ack, "ack raised after the request in never-answer mode");
    end
    check(u_tile.capture_count == captures_before, "capture taken in never-answer mode");
    unload_expected = load;

    $display("[tile tb] late answer with scan enable low");
    delay = $urandom_range(1, 10);
    u_tile.configure_capture(CAPTURE_LATE, delay);
    operands = random_operands();
    load = expected_cells(operands, 1'b0);
    scan_pattern(load, 0);
    ctl.scan_enable = 1'b0;
    ctl.capture_req = 1'b1;
    repeat (40) begin
      @(negedge clk);
      check(!sts.capture_ack, "late mode answered while req was high");
    end
    ctl.capture_req = 1'b0;
    edges = 0;
    while (!sts.capture_ack && edges < ACK_TIMEOUT) begin
      @(negedge clk);
      edges++;
    end
    check(edges == delay + 3, $sformatf("late ack after %0d edges, expected %0d", edges, delay + 3
          ));
    @(negedge clk);
    check(!sts.capture_ack, "late ack lasted more than one cycle");
    unload_expected = expected_cells(operands, 1'b1);

    $display("[tile tb] late answer during the next shift");
    delay = $urandom_range(2, 20);
    u_tile.configure_capture(CAPTURE_LATE, delay);
    operands = random_operands();
    load = expected_cells(operands, 1'b0) | output_bits(random_cells());
    scan_pattern(load, 0);
    ctl.scan_enable = 1'b0;
    ctl.capture_req = 1'b1;
    repeat (30) @(negedge clk);
    ctl.capture_req = 1'b0;
    dropped_before = u_tile.capture_dropped_count;
    unload_expected = load;
    operands = random_operands();
    load = expected_cells(operands, 1'b0);
    scan_pattern(load, 0);
    check(u_tile.capture_dropped_count == dropped_before + 1,
          "late capture during shift not dropped");
    u_tile.configure_capture(CAPTURE_NORMAL, 2);
    capture_normal(2);
    unload_expected = expected_cells(operands, 1'b1);
  endtask

  // Load, apply and read back the repair chain
  task automatic run_repair(input int unsigned round);
    logic [REPAIR_BITS-1:0] field;
    logic [REPAIR_BITS-1:0] readback;
    logic [REPAIR_BITS-1:0] applied_before;
    logic [           31:0] updates_before;

    for (int unsigned word = 0; word < REPAIR_BITS / 32; word++) begin
      field[word*32+:32] = $urandom();
    end
    applied_before = u_tile.repair_applied;
    updates_before = u_tile.repair_update_count;

    // Shift the field in, bit 0 first
    for (int unsigned index = 0; index < REPAIR_BITS; index++) begin
      repeat ($urandom_range(2)) @(negedge clk);
      @(negedge clk);
      ctl.repair_si = field[index];
      ctl.repair_shift = 1'b1;
      @(negedge clk);
      ctl.repair_shift = 1'b0;
    end
    check(u_tile.repair_applied == applied_before, "repair contents changed before update");
    check(sts.repair_so == field[0], "repair_so is not field bit 0 after loading");

    @(negedge clk);
    ctl.repair_update = 1'b1;
    @(negedge clk);
    ctl.repair_update = 1'b0;
    check(u_tile.repair_applied == field, $sformatf("repair round %0d contents differ", round));
    check(u_tile.repair_update_count == updates_before + 1, "repair update count did not step");

    // Read back circularly and apply again
    for (int unsigned index = 0; index < REPAIR_BITS; index++) begin
      @(negedge clk);
      readback[index] = sts.repair_so;
      ctl.repair_si = sts.repair_so;
      ctl.repair_shift = 1'b1;
    end
    @(negedge clk);
    ctl.repair_shift = 1'b0;
    check(readback == field, "circular read-back differs from the loaded field");
    ctl.repair_update = 1'b1;
    @(negedge clk);
    ctl.repair_update = 1'b0;
    check(u_tile.repair_applied == field, "chain changed by the circular read-back");
    check(u_tile.repair_update_count == updates_before + 2, "second repair update not counted");

    // Update on the same edge as a shift applies the chain before that shift
    for (int unsigned index = 0; index < REPAIR_BITS; index++) begin
      @(negedge clk);
      ctl.repair_si = ~field[index];
      ctl.repair_shift = 1'b1;
      ctl.repair_update = (index == REPAIR_BITS - 1);
    end
    @(negedge clk);
    ctl.repair_shift  = 1'b0;
    ctl.repair_update = 1'b0;
    check(u_tile.repair_applied == {~field[REPAIR_BITS-2:0], field[REPAIR_BITS-1]},
          "update with a shift did not apply the earlier chain");
    check(sts.repair_so == ~field[0], "repair_so wrong after inverted load");
  endtask

  // Reset in the middle of a load and shift on the first edge after it
  task automatic run_reset_mid_scan();
    operands_t operands;
    cells_t    load;

    unload_check = 1'b0;
    for (int unsigned slot = 0; slot < LENGTH / 2; slot++) begin
      @(negedge clk);
      ctl.scan_in = 8'($urandom());
      ctl.scan_enable = 1'b1;
      ctl.shift_strobe = 1'b1;
      ctl.repair_si = 1'($urandom());
      ctl.repair_shift = 1'b1;
    end
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(sts.scan_out == '0, "scan_out not cleared in reset");
      check(!sts.capture_ack, "ack high in reset");
      check(sts.repair_so == 1'b0, "repair_so not cleared in reset");
    end
    check(u_tile.repair_update_count == 0, "repair update count not cleared by reset");
    check(u_tile.repair_applied == '0, "repair contents not cleared by reset");
    ctl = '0;

    @(posedge clk);
    #1;
    rst_n = 1'b1;
    unload_expected = '0;
    unload_check = 1'b1;
    operands = random_operands();
    load = expected_cells(operands, 1'b0);
    scan_pattern(load, 0);
    u_tile.configure_capture(CAPTURE_NORMAL, 1);
    capture_normal(1);
    unload_expected = expected_cells(operands, 1'b1);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    checks = 0;
    errors = 0;
    cycle = 0;
    unload_check = 1'b0;
    ctl = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);

    $display("[tile tb] reset values");
    check(sts.tile_type == TILE_TYPE, "tile_type does not follow the parameter");
    check(sts.mem_rdata == '0, "mem_rdata not zero");
    check(sts.scan_out == '0, "scan_out not zero in reset");
    rst_n = 1'b1;
    @(negedge clk);
    unload_expected = '0;
    unload_check = 1'b1;

    $display("[tile tb] every shift amount and mode, 512 patterns");
    run_scan(512, 1'b1);
    $display("[tile tb] random patterns, %0d", RANDOM_PATTERNS);
    run_scan(RANDOM_PATTERNS, 1'b0);
    $display("[tile tb] %0d checks so far, %0d errors", checks, errors);

    run_capture_faults();
    run_scan(20, 1'b0);

    $display("[tile tb] repair chain");
    run_repair(0);
    run_repair(1);

    $display("[tile tb] reset in the middle of a load");
    run_reset_mid_scan();
    run_scan(20, 1'b0);

    // Unload the last pattern
    scan_pattern('0, 0);
    check(sts.mem_rdata == '0, "mem_rdata not zero");

    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d of %0d checks failed)", errors, checks);
      $fatal(1, "tile model test failed");
    end
  end

endmodule
