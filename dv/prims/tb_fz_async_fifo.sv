// Dual-clock FIFO unit test

module tb_fz_async_fifo;

  localparam int unsigned WIDTH = 24;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned PHASE_WRITES = 600;
  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam int unsigned DRAIN_CYCLES = 200;

  logic wr_clk;
  logic wr_rst_n;
  logic wr_valid;
  logic wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic rd_clk;
  logic rd_rst_n;
  logic rd_valid;
  logic rd_ready;
  logic [WIDTH-1:0] rd_data;

  int unsigned wr_half_period = 0;
  int unsigned rd_half_period = 0;
  int unsigned wr_percent;
  int unsigned rd_percent;
  int unsigned wr_cycle;
  int unsigned rd_cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned writes;
  int unsigned reads;
  logic [WIDTH-1:0] model_q[$];
  logic [1:0] resets_at_wr_edge;
  logic [1:0] resets_at_rd_edge;

  fz_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wr_clk       (wr_clk),
      .wr_rst_n     (wr_rst_n),
      .wr_peer_rst_n(rd_rst_n),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .rd_clk       (rd_clk),
      .rd_rst_n     (rd_rst_n),
      .rd_peer_rst_n(wr_rst_n),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_data      (rd_data)
  );

  // Unrelated clocks
  initial begin
    wr_clk = 1'b0;
    wait (wr_half_period != 0);
    forever begin
      repeat (wr_half_period) #1;
      wr_clk = ~wr_clk;
    end
  end

  initial begin
    rd_clk = 1'b0;
    wait (rd_half_period != 0);
    repeat (3) #1;
    forever begin
      repeat (rd_half_period) #1;
      rd_clk = ~rd_clk;
    end
  end

  // Cycle watchdog on the write clock
  always @(posedge wr_clk) begin
    wr_cycle <= wr_cycle + 1;
    if (wr_cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL watchdog expired after %0d write cycles", wr_cycle);
      $fatal(1, "watchdog");
    end
  end

  // Drive both sides away from their sampling edges
  always @(negedge wr_clk) begin
    wr_valid <= ($urandom_range(99) < wr_percent);
    wr_data <= WIDTH'($urandom);
  end

  always @(negedge rd_clk) begin
    rd_ready <= ($urandom_range(99) < rd_percent);
  end

  // Emptied by a reset of either side
  always @(negedge wr_rst_n or negedge rd_rst_n) begin
    if (model_q.size() > 0) begin
      $display("reset drops %0d stored words", model_q.size());
    end
    model_q.delete();
  end

  // Write side against the model
  always @(posedge wr_clk) begin
    // A reset that falls on this edge or held since before time zero is judged from the next edge
    if (!wr_rst_n && !resets_at_wr_edge[0] && wr_ready !== 1'b0) begin
      errors += 1;
      $error("wr_ready high during write reset");
    end
    if (!rd_rst_n && !resets_at_wr_edge[1] && wr_ready !== 1'b0) begin
      errors += 1;
      $error("wr_ready high during read reset");
    end
    resets_at_wr_edge <= {rd_rst_n, wr_rst_n};
    if (wr_rst_n && rd_rst_n && wr_valid && wr_ready) begin
      model_q.push_back(wr_data);
      writes += 1;
      checks += 1;
      if (model_q.size() > DEPTH) begin
        errors += 1;
        $error("write accepted with %0d words stored", model_q.size() - 1);
      end
    end
  end

  // Read side against the model
  always @(posedge rd_clk) begin
    rd_cycle <= rd_cycle + 1;
    if (!rd_rst_n && !resets_at_rd_edge[1] && rd_valid !== 1'b0) begin
      errors += 1;
      $error("rd_valid high during read reset");
    end
    if (!wr_rst_n && !resets_at_rd_edge[0] && rd_valid !== 1'b0) begin
      errors += 1;
      $error("rd_valid high during write reset");
    end
    resets_at_rd_edge <= {rd_rst_n, wr_rst_n};
    if (wr_rst_n && rd_rst_n && rd_valid && rd_ready) begin
      reads += 1;
      checks += 1;
      if (model_q.size() == 0) begin
        errors += 1;
        $error("read of %h with nothing written", rd_data);
      end else begin
        if (rd_data !== model_q[0]) begin
          errors += 1;
          $error("read %h, expected %h", rd_data, model_q[0]);
        end
        void'(model_q.pop_front());
      end
    end
  end

  task automatic run_phase(input string name, input int unsigned wr_chance,
                           input int unsigned rd_chance);
    int unsigned start;
    $display("phase %s: write %0d%%, read %0d%%", name, wr_chance, rd_chance);
    wr_percent = wr_chance;
    rd_percent = rd_chance;
    start = writes;
    while (writes - start < PHASE_WRITES) begin
      @(posedge wr_clk);
    end
  endtask

  // Let the read side empty the FIFO and check that nothing is left behind
  task automatic drain(input string name);
    wr_percent = 0;
    rd_percent = 100;
    repeat (DRAIN_CYCLES) @(posedge rd_clk);
    checks += 1;
    if (model_q.size() != 0 || rd_valid !== 1'b0) begin
      errors += 1;
      $error("%s: %0d words never arrived", name, model_q.size());
    end
  endtask

  task automatic reset_side(input bit write_side, input int unsigned cycles);
    $display("reset of the %s side in mid-traffic", write_side ? "write" : "read");
    wr_percent = 90;
    rd_percent = 20;
    repeat ($urandom_range(40, 10)) @(posedge wr_clk);
    repeat ($urandom_range(wr_half_period) + 1) #1;
    if (write_side) begin
      wr_rst_n = 1'b0;
      repeat (cycles) @(negedge wr_clk);
      wr_rst_n = 1'b1;
    end else begin
      rd_rst_n = 1'b0;
      repeat (cycles) @(negedge rd_clk);
      rd_rst_n = 1'b1;
    end
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    wr_half_period = $urandom_range(9, 2);
    rd_half_period = $urandom_range(9, 2);
    if (rd_half_period == wr_half_period) rd_half_period += 1;
    $display("tb_fz_async_fifo: seed %0d, write period %0d, read period %0d", seed,
             2 * wr_half_period, 2 * rd_half_period);

    wr_cycle = 0;
    rd_cycle = 0;
    resets_at_wr_edge = 2'b11;
    resets_at_rd_edge = 2'b11;
    wr_percent = 0;
    rd_percent = 0;
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    #1;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    repeat (3) @(negedge wr_clk);
    repeat (3) @(negedge rd_clk);
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;

    run_phase("streaming", 100, 100);
    run_phase("write heavy", 90, 30);
    run_phase("read heavy", 30, 90);
    run_phase("random", 50, 50);
    drain("first drain");

    reset_side(1'b1, 1);
    run_phase("after write reset", 80, 60);
    reset_side(1'b0, 1);
    run_phase("after read reset", 80, 60);
    reset_side(1'b1, 4);
    run_phase("after long write reset", 100, 100);
    reset_side(1'b0, 4);
    run_phase("after long read reset", 60, 80);
    drain("final drain");

    $display("%0d words written, %0d read, %0d checks, %0d errors", writes, reads, checks, errors);
    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", errors, checks);
      $fatal(1, "tb_fz_async_fifo failed");
    end
  end

endmodule
