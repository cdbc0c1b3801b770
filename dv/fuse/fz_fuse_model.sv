// Fuse macro model

// Testbench code mixes int and packed fields on purpose, so widths are not linted here.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module fz_fuse_model
  import fz_pkg::*;
#(
    parameter int unsigned WORDS = FUSE_WORDS,
    parameter int unsigned ADDR_W = $clog2(WORDS),
    parameter int unsigned LATENCY_MAX = 15
) (
    input  logic                clk,
    input  logic                fuse_read_en,
    input  logic [  ADDR_W-1:0] fuse_read_addr,
    output logic [        31:0] fuse_read_data,
    input  logic                fuse_prog_pulse,
    input  logic [ADDR_W+5-1:0] fuse_prog_addr
);

  localparam int unsigned BITS = WORDS * 32;

  logic [31:0] array_q[WORDS];
  bit          stuck_zero[BITS];
  int unsigned weak_left[BITS];
  bit          read_valid_q[LATENCY_MAX];
  logic [ADDR_W-1:0] read_addr_q[LATENCY_MAX];

  int unsigned read_latency = FUSE_BOOT_READ_LATENCY;
  int unsigned pulse_width = 1;
  bit          cut_value = 1'b0;
  int unsigned pulses_good;
  int unsigned pulses_bad;
  int unsigned pulses_weak;
  int unsigned errors;

  bit                pulse_on;
  int unsigned       resets_seen;
  int unsigned       pulse_resets;
  int unsigned       pulses_cut;
  int unsigned       pulse_cycles;
  logic [ADDR_W+4:0] pulse_addr;

  // Set the read latency and the pulse width the macro accepts
  task automatic set_timing(input int unsigned latency, input int unsigned width);
    if ((latency < 1) || (latency > LATENCY_MAX)) begin
      $error("fuse model: read latency %0d is outside 1 to %0d", latency, LATENCY_MAX);
      errors++;
    end
    read_latency = latency;
    pulse_width = width;
  endtask

  // Blank the array and forget every seeded fault
  task automatic clear();
    for (int word = 0; word < WORDS; word++) array_q[word] = '0;
    for (int index = 0; index < BITS; index++) begin
      stuck_zero[index] = 1'b0;
      weak_left[index] = 0;
    end
  endtask

  // Start from an image file, one hex word a line
  task automatic load(input string path);
    clear();
    $readmemh(path, array_q);
    for (int word = 0; word < WORDS; word++) begin
      if ($isunknown(array_q[word])) array_q[word] = '0;
    end
  endtask

  task automatic dump(input string path);
    $writememh(path, array_q);
  endtask

  function automatic logic [31:0] peek(input int unsigned word);
    return array_q[word];
  endfunction

  task automatic poke(input int unsigned word, input logic [31:0] value);
    array_q[word] = value;
  endtask

  // Seeded faults
  task automatic add_weak(input int unsigned bit_addr, input int unsigned extra_pulses);
    weak_left[bit_addr] = extra_pulses;
  endtask

  task automatic add_stuck_zero(input int unsigned bit_addr);
    stuck_zero[bit_addr] = 1'b1;
  endtask

  // A core reset drops the pulse port at once, so a pulse in flight ends short without error
  task automatic cut_pulse();
    resets_seen++;
  endtask

  // Choose the value left in a bit whose pulse a core reset cut short
  task automatic set_cut_value(input bit value);
    cut_value = value;
  endtask

  task automatic add_one(input int unsigned bit_addr);
    array_q[bit_addr/32][bit_addr%32] = 1'b1;
  endtask

  task automatic seed_weak_bits(input int unsigned seed, input int unsigned count, input int unsigned first_word,
                                input int unsigned last_word);
    int unsigned state;
    state = seed;
    for (int index = 0; index < count; index++) begin
      state = state * 1103515245 + 12345;
      weak_left[first_word*32 + (state >> 8) % ((last_word - first_word + 1) * 32)] = 1;
    end
  endtask

  // Read port: data of a read is valid read_latency cycles after it is issued
  always @(posedge clk) begin
    for (int stage = LATENCY_MAX - 1; stage > 0; stage--) begin
      read_valid_q[stage] <= read_valid_q[stage-1];
      read_addr_q[stage] <= read_addr_q[stage-1];
    end
    read_valid_q[0] <= (fuse_read_en === 1'b1);
    read_addr_q[0] <= fuse_read_addr;
  end

  always_comb begin
    if (read_valid_q[read_latency-1]) begin
      fuse_read_data = array_q[read_addr_q[read_latency-1]];
    end else begin
      fuse_read_data = 'x;
    end
  end

  // Program port: a bit is blown only by a pulse of the set width on a steady address
  always @(posedge clk) begin
    if (fuse_prog_pulse === 1'b1) begin
      if (!pulse_on) begin
        pulse_on <= 1'b1;
        pulse_resets <= resets_seen;
        pulse_cycles <= 1;
        pulse_addr <= fuse_prog_addr;
      end else begin
        pulse_cycles <= pulse_cycles + 1;
        if (fuse_prog_addr !== pulse_addr) begin
          $error("fuse model: program address moved from %0d to %0d during a pulse", pulse_addr, fuse_prog_addr);
          errors++;
        end
      end
    end else if (pulse_on) begin
      pulse_on <= 1'b0;

      // A real macro may or may not blow the bit of a cut pulse, so the test chooses
      if ((pulse_resets != resets_seen) && (pulse_cycles < pulse_width)) begin
        $display("fuse model: pulse on bit %0d cut after %0d of %0d cycles by a core reset, bit left at %0d",
                 pulse_addr, pulse_cycles, pulse_width, cut_value);
        pulses_cut++;
        if (cut_value && (pulse_addr < BITS) && !stuck_zero[pulse_addr])
          array_q[pulse_addr/32][pulse_addr%32] <= 1'b1;
      end else if (pulse_cycles != pulse_width) begin
        $error("fuse model: pulse of %0d cycles on bit %0d, width %0d expected", pulse_cycles, pulse_addr,
               pulse_width);
        errors++;
        pulses_bad++;
      end else if (pulse_addr >= BITS) begin
        $error("fuse model: pulse on bit %0d outside the array", pulse_addr);
        errors++;
        pulses_bad++;
      end else begin
        pulses_good++;
        if (stuck_zero[pulse_addr]) begin
          pulses_weak++;
        end else if (weak_left[pulse_addr] != 0) begin
          weak_left[pulse_addr]--;
          pulses_weak++;
        end else begin
          array_q[pulse_addr/32][pulse_addr%32] <= 1'b1;
        end
      end
    end
  end

  initial begin
    string path;
    int unsigned value;
    pulse_on = 1'b0;
    resets_seen = 0;
    pulse_resets = 0;
    pulses_cut = 0;
    for (int stage = 0; stage < LATENCY_MAX; stage++) begin
      read_valid_q[stage] = 1'b0;
      read_addr_q[stage] = '0;
    end
    if ($value$plusargs("fuse_image=%s", path)) begin
      load(path);
    end else begin
      clear();
    end
    if ($value$plusargs("fuse_latency=%d", value)) read_latency = value;
    if ($value$plusargs("fuse_pulse_width=%d", value)) pulse_width = value;
    if ($value$plusargs("fuse_cut_value=%d", value)) cut_value = (value != 0);
  end

endmodule

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
