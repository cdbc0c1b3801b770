// Top-level testbench

// Forces into the design need the RTL in the four-state simulator: Verilator builds
// the node as a library of its own, and a netlist has no such nets
`ifdef VERILATOR
`define FZ_TB_NO_FORCE
`endif
`ifdef FZ_GATE_LEVEL
`define FZ_TB_NO_FORCE
`endif

// Testbench code mixes int and packed fields on purpose, so widths are not linted here.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off SIDEEFFECT */

module fz_top_tb;
  import fz_pkg::*;
  import fz_top_tb_pkg::*;

  localparam int unsigned CASE_WORDS = 1 << 21;

  logic clk;
  logic tck;

  fz_axis_if   ingress (.clk(clk));
  fz_axis_if   egress (.clk(clk));
  fz_apb_if    apb (.clk(clk));
  fz_tb_ctl_if ctl (.clk(clk));
  fz_tap_if    tap_bus (.tck(tck));

  fz_tile_ctl_t [NUM_TILES-1:0] tile_ctl;
  fz_tile_sts_t [NUM_TILES-1:0] tile_sts;
  fz_tile_sts_t [NUM_TILES-1:0] model_sts;

  logic                       irq;
  logic                       fuse_read_en;
  logic [FUSE_ADDR_W-1:0]     fuse_read_addr;
  logic [31:0]                fuse_read_data;
  logic                       fuse_prog_pulse;
  logic [FUSE_BIT_ADDR_W-1:0] fuse_prog_addr;

  logic [31:0] case_words[CASE_WORDS];

  fz_tester            tester;
  fz_apb_driver        apb_driver;
  fz_egress_scoreboard egress_board;
  fz_tile_scoreboard   tile_board;
  fz_case_runner       runner;
  fz_tap_driver        tap_driver;

  // Clocks
  // Start the clock after the reset pins have fallen, so that a random start state meets a
  // real asynchronous reset edge before the first clock edge.
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  // Under Verilator a net that starts low gives the flops it clears no falling edge. A
  // block's reset retiming flop whose input starts low keeps its random start value until
  // the first clock edge clears it, so the block's checkers would see a random state at that
  // edge. Assertions start at the second edge; every flop is cleared by then.
`ifdef VERILATOR
  initial begin
    $assertoff;
    @(negedge clk);
    $asserton;
  end
`endif

  // Keep the power-up memory test strap low
  initial ctl.boot_test = 1'b0;

  initial begin
    ctl.rst_n = 1'b1;
    tap_bus.trst_n = 1'b1;
    #1;
    ctl.rst_n = 1'b0;
    tap_bus.trst_n = 1'b0;
  end

  initial begin
    tck = 1'b0;
    forever #10 tck = ~tck;
  end

  // Device under test
  fz_top dut (
    .clk            (clk),
    .rst_n          (ctl.rst_n),
    .boot_test      (ctl.boot_test),
    .s_axis_tvalid  (ingress.tvalid),
    .s_axis_tready  (ingress.tready),
    .s_axis_tdata   (ingress.tdata),
    .s_axis_tlast   (ingress.tlast),
    .m_axis_tvalid  (egress.tvalid),
    .m_axis_tready  (egress.tready),
    .m_axis_tdata   (egress.tdata),
    .m_axis_tlast   (egress.tlast),
    .psel           (apb.psel),
    .penable        (apb.penable),
    .pwrite         (apb.pwrite),
    .paddr          (apb.paddr),
    .pwdata         (apb.pwdata),
    .pstrb          (apb.pstrb),
    .pprot          (apb.pprot),
    .prdata         (apb.prdata),
    .pready         (apb.pready),
    .pslverr        (apb.pslverr),
    .irq            (irq),
    .tck            (tck),
    .trst_n         (tap_bus.trst_n),
    .tms            (tap_bus.tms),
    .tdi            (tap_bus.tdi),
    .tdo            (tap_bus.tdo),
    .tdo_en         (tap_bus.tdo_en),
    .fuse_read_en   (fuse_read_en),
    .fuse_read_addr (fuse_read_addr),
    .fuse_read_data (fuse_read_data),
    .fuse_prog_pulse(fuse_prog_pulse),
    .fuse_prog_addr (fuse_prog_addr),
    .tile_ctl       (tile_ctl),
    .tile_sts       (tile_sts)
  );

  assign ctl.irq = irq;

  // Fuse macro
  fz_fuse_model u_fuse (
    .clk            (clk),
    .fuse_read_en   (fuse_read_en),
    .fuse_read_addr (fuse_read_addr),
    .fuse_read_data (fuse_read_data),
    .fuse_prog_pulse(fuse_prog_pulse),
    .fuse_prog_addr (fuse_prog_addr)
  );

  // Tell the fuse model when a core reset cuts a programming pulse short
  always @(negedge dut.core_rst_n) u_fuse.cut_pulse();

  assign ctl.fuse_prog_pulse = fuse_prog_pulse;
  assign ctl.fuse_prog_addr = fuse_prog_addr;
  assign ctl.fuse_pulses_cut = u_fuse.pulses_cut;

  // Apply the case file's fuse commands and copy the array out when asked
  initial fz_model_bus::fuse_present = 1;

  always @(posedge clk) begin
    while (fz_model_bus::fuse.size() != 0) begin
      fz_model_command_t command;
      command = fz_model_bus::fuse.pop_front();
      case (command.op)
        FUSE_SET_WORD: u_fuse.poke(command.first, command.second);
        FUSE_SET_WEAK: u_fuse.add_weak(command.first, command.second);
        FUSE_SET_STUCK: u_fuse.add_stuck_zero(command.first);
        FUSE_SET_TIMING: u_fuse.set_timing(command.first, command.second);
        FUSE_SET_CUT_VALUE: u_fuse.set_cut_value(command.first[0]);
        default: u_fuse.clear();
      endcase
    end
    if (fz_model_bus::fuse_dump_request) begin
      for (int word = 0; word < FUSE_WORDS; word++)
        fz_model_bus::fuse_image[word] = u_fuse.peek(word);
      fz_model_bus::fuse_dump_request = 0;
    end
  end

  // Count the nodes' capture phase from the reset pin. Edge 1 is the first edge that samples
  // rst_n high, and the nodes count 0 in the cycle that begins at edge 3.
  int unsigned release_edges;
  int unsigned node_cycle;
  always @(posedge clk) release_edges <= (ctl.rst_n === 1'b1) ? release_edges + 1 : 0;
  assign node_cycle = (release_edges >= RESET_RELEASE_EDGES) ? release_edges - RESET_RELEASE_EDGES : 0;

  // Tile (2, 1) runs the gate netlist of the core under FZ_TILE_NETLIST, because the
  // diagnosis cases stream to that tile alone
`ifdef FZ_TILE_NETLIST
  localparam int unsigned NETLIST_TILE = 1 * TILE_GRID_DIM + 2;
`else
  localparam int unsigned NETLIST_TILE = NUM_TILES;
`endif

  // Tiles and their monitors
  for (genvar tile = 0; tile < NUM_TILES; tile++) begin : g_tile
    logic scan_enable_q;
    logic capture_req_q;
    logic repair_update_q;
    logic readback_due_q;
    logic capture_ack_q;
    logic withhold_request;
    logic withheld = 1'b0;
    int unsigned readback_shifts;

    fz_tile_model #(
      .NETLIST(tile == NETLIST_TILE)
    ) u_tile (
      .clk  (clk),
      .rst_n(ctl.rst_n),
      .ctl  (tile_ctl[tile]),
      .sts  (model_sts[tile])
    );

    // Apply the case file's SRAM, clock controller and response commands
    initial withhold_request = 1'b0;

    always @(posedge clk) begin
      while (fz_model_bus::sram[tile].size() != 0) begin
        fz_model_command_t command;
        command = fz_model_bus::sram[tile].pop_front();
        case (command.op)
          SRAM_CONFIGURE:
          u_tile.u_sram.configure(command.memory, command.first, command.second, command.third);
          SRAM_ADD_FAULT:
          u_tile.u_sram.add_fault(command.memory, command.first, command.second, command.third,
                                  command.fourth, command.fifth[0]);
          CLOCK_CONFIGURE:
          u_tile.configure_capture(fz_tile_pkg::fz_capture_mode_e'(command.first), command.second);
          default: withhold_request = command.first[0];
        endcase
      end
    end

    // Withhold the node's responses by forcing its response link idle and not ready. This
    // reaches inside the design, because no port sequence keeps a node from answering. The
    // case sets it only while the node has no response to send, so no packet is cut.
    localparam int unsigned TILE_X = tile % TILE_GRID_DIM;
    localparam int unsigned TILE_Y = tile / TILE_GRID_DIM;

`ifdef FZ_TB_NO_FORCE
    // The Verilator model builds the node as a library of its own, so the force cannot
    // reach it there, and a case that asks for it fails.
    always @(negedge clk) begin
      if (withhold_request && !withheld) begin
        fz_log::check(0, $sformatf("tile %0d: withholding a node needs the RTL in the default simulator",
                                   tile));
        withheld = 1'b1;
      end else if (!withhold_request) begin
        withheld = 1'b0;
      end
    end
`else
    always @(negedge clk) begin
      if (withhold_request && !withheld) begin
        force dut.u_mesh.g_x[TILE_X/ROUTER_SPAN].g_y[TILE_Y/ROUTER_SPAN].u_cluster.g_row[TILE_Y%ROUTER_SPAN].g_col[TILE_X%ROUTER_SPAN].u_node.node_hub_flit = '0;
        force dut.u_mesh.g_x[TILE_X/ROUTER_SPAN].g_y[TILE_Y/ROUTER_SPAN].u_cluster.g_row[TILE_Y%ROUTER_SPAN].g_col[TILE_X%ROUTER_SPAN].u_node.hub_node_ready = 1'b0;
        withheld = 1'b1;
        fz_log::check(dut.u_mesh.g_x[TILE_X/ROUTER_SPAN].g_y[TILE_Y/ROUTER_SPAN].u_cluster.g_row[TILE_Y%ROUTER_SPAN].g_col[TILE_X%ROUTER_SPAN].u_node.tile_x == TILE_X
                      && dut.u_mesh.g_x[TILE_X/ROUTER_SPAN].g_y[TILE_Y/ROUTER_SPAN].u_cluster.g_row[TILE_Y%ROUTER_SPAN].g_col[TILE_X%ROUTER_SPAN].u_node.tile_y == TILE_Y,
                      $sformatf("tile %0d: withheld node has other coordinates", tile));
        fz_log::note($sformatf("tile %0d: node responses withheld", tile));
      end else if (!withhold_request && withheld) begin
        release dut.u_mesh.g_x[TILE_X/ROUTER_SPAN].g_y[TILE_Y/ROUTER_SPAN].u_cluster.g_row[TILE_Y%ROUTER_SPAN].g_col[TILE_X%ROUTER_SPAN].u_node.node_hub_flit;
        release dut.u_mesh.g_x[TILE_X/ROUTER_SPAN].g_y[TILE_Y/ROUTER_SPAN].u_cluster.g_row[TILE_Y%ROUTER_SPAN].g_col[TILE_X%ROUTER_SPAN].u_node.hub_node_ready;
        withheld = 1'b0;
        fz_log::note($sformatf("tile %0d: node responses released", tile));
      end
    end
`endif

    always_comb begin
      tile_sts[tile] = model_sts[tile];
      tile_sts[tile].tile_type = ctl.tile_type[tile];
    end

    always @(posedge clk) begin
      if (tile_board != null && ctl.rst_n === 1'b1) begin
        if (tile_ctl[tile].shift_strobe === 1'b1)
          tile_board.on_strobe(tile, tile_ctl[tile].scan_in, tile_ctl[tile].scan_enable);
        if (scan_enable_q === 1'b1 && tile_ctl[tile].scan_enable === 1'b0)
          tile_board.on_scan_enable_fall(tile);
        if (capture_req_q === 1'b0 && tile_ctl[tile].capture_req === 1'b1)
          tile_board.on_capture_request(tile, node_cycle);
        if (capture_req_q === 1'b1 && tile_ctl[tile].capture_req === 1'b0)
          tile_board.on_request_fall(tile);
        if (capture_ack_q === 1'b0 && tile_sts[tile].capture_ack === 1'b1)
          tile_board.on_capture_ack(tile);
        if (tile_ctl[tile].mem_read === 1'b1 || tile_ctl[tile].mem_write === 1'b1)
          tile_board.on_sram_access(tile);
        if (tile_ctl[tile].scan_enable === 1'b1 || tile_ctl[tile].shift_strobe === 1'b1
            || tile_ctl[tile].capture_req === 1'b1 || tile_ctl[tile].mem_read === 1'b1
            || tile_ctl[tile].mem_write === 1'b1 || tile_ctl[tile].repair_shift === 1'b1)
          tile_board.on_active(tile);
        if (tile_ctl[tile].repair_shift === 1'b1)
          tile_board.on_repair_shift(tile, tile_ctl[tile].repair_si, tile_sts[tile].repair_so);
        if (tile_ctl[tile].repair_update === 1'b1) tile_board.on_repair_update(tile);
        tile_board.on_idle_cycle(tile, tile_ctl[tile].scan_enable, tile_ctl[tile].shift_strobe,
                                 tile_ctl[tile].capture_req, tile_ctl[tile].mem_read,
                                 tile_ctl[tile].mem_write);

        // Compare the applied repair field one cycle after the update
        if (repair_update_q === 1'b1 && tile_board.tiles[tile].repair_expected) begin
          bit same;
          same = 1;
          for (int b = 0; b < REPAIR_FIELD_BITS; b++)
            if (u_tile.repair_applied[b] !== tile_board.tiles[tile].repair_bits[b]) same = 0;
          fz_log::check(same, $sformatf("tile %0d: applied repair field differs from the model",
                                        tile));
        end
      end
      // A whole read-back leaves the chain as it was applied
      if (readback_due_q && ctl.rst_n === 1'b1)
        fz_log::check(u_tile.u_repair_chain.chain_q === u_tile.repair_applied,
                      $sformatf("tile %0d: repair chain changed by its read-back", tile));
      readback_due_q <= 1'b0;
      if (ctl.rst_n !== 1'b1 || tile_ctl[tile].repair_update === 1'b1) begin
        readback_shifts <= 0;
      end else if (tile_ctl[tile].repair_shift === 1'b1 && tile_board != null
                   && tile_board.tiles[tile].shift_was_readback) begin
        readback_shifts <= readback_shifts + 1;
        readback_due_q <= ((readback_shifts + 1) % REPAIR_FIELD_BITS) == 0;
      end
      repair_update_q <= tile_ctl[tile].repair_update;
      scan_enable_q <= tile_ctl[tile].scan_enable;
      capture_req_q <= tile_ctl[tile].capture_req;
      capture_ack_q <= tile_sts[tile].capture_ack;
    end
  end

  // Repair packets from the case file enter the controller's link as if the distributor sent
  // them, between its packets. No port sequence reaches this: the distributor sends repair
  // data only after a core reset, before admission opens. Driving its injection port keeps
  // the controller's VC choice and credit count in charge of the link into router (0,0).
  logic [31:0] repair_inject_data;
  logic        repair_inject_head;
  logic        repair_inject_tail;

`ifdef FZ_TB_NO_FORCE
  initial begin
    forever begin
      @(negedge clk);
      if (fz_model_bus::repair_packets != 0) begin
        fz_log::check(0, "injecting a repair packet needs the RTL in the default simulator");
        fz_model_bus::repair_words.delete();
        fz_model_bus::repair_packets = 0;
      end
    end
  end
`else
  initial begin
    forever begin
      @(negedge clk);
      if (fz_model_bus::repair_packets != 0) begin
        int unsigned length;
        length = fz_model_bus::repair_words[0][28:26] + 1;
        fz_log::check(dut.u_ctrl.u_stream.dist_inject_valid === 1'b0,
                      "repair packet injected while the distributor sends");
        fz_log::note($sformatf("repair packet %08h injected into the controller's link",
                               fz_model_bus::repair_words[0]));
        repair_inject_data = fz_model_bus::repair_words[0];
        repair_inject_head = 1'b1;
        repair_inject_tail = (length == 1);
        force dut.u_ctrl.u_stream.dist_inject_valid = 1'b1;
        force dut.u_ctrl.u_stream.dist_inject_data = repair_inject_data;
        force dut.u_ctrl.u_stream.dist_inject_head = repair_inject_head;
        force dut.u_ctrl.u_stream.dist_inject_tail = repair_inject_tail;
        for (int i = 0; i < length; i++) begin
          do @(posedge clk); while (dut.u_ctrl.u_stream.inject_dist_ready !== 1'b1);
          @(negedge clk);
          if (i + 1 < length) begin
            repair_inject_data = fz_model_bus::repair_words[i+1];
            repair_inject_head = 1'b0;
            repair_inject_tail = (i + 2 == length);
          end
        end
        release dut.u_ctrl.u_stream.dist_inject_valid;
        release dut.u_ctrl.u_stream.dist_inject_data;
        release dut.u_ctrl.u_stream.dist_inject_head;
        release dut.u_ctrl.u_stream.dist_inject_tail;
        repeat (length) void'(fz_model_bus::repair_words.pop_front());
        fz_model_bus::repair_packets--;
      end
    end
  end
`endif

  // Cycle count and watchdog
  always @(posedge clk) begin
    fz_log::cycle <= fz_log::cycle + 1;
    if (runner != null && runner.max_cycles != 0 && fz_log::cycle > runner.max_cycles) begin
      $display("RESULT: FAIL (watchdog at cycle %0d, step %0d, %0d errors)", fz_log::cycle,
               runner.steps, fz_log::errors);
      $fatal(1, "cycle watchdog expired");
    end
  end

  // Outputs held quiet in reset
  int unsigned reset_age;
  always @(posedge clk) begin
    bit in_reset;
    // The logic leaves reset at the third edge after the pin rises. The first edge is
    // skipped because a synchronizer flop that starts at 0 gives the core no reset edge.
    in_reset = ((ctl.rst_n === 1'b0) || (reset_age < RESET_RELEASE_EDGES)) && fz_log::cycle != 0;
    if (in_reset && runner != null) begin
      bit quiet;
      quiet = (ingress.tready === 1'b0) && (egress.tvalid === 1'b0) && (apb.pready === 1'b0)
              && (fuse_read_en === 1'b0) && (fuse_prog_pulse === 1'b0);
      for (int i = 0; i < NUM_TILES; i++) begin
        if (tile_ctl[i].shift_strobe !== 1'b0 || tile_ctl[i].capture_req !== 1'b0
            || tile_ctl[i].mem_read !== 1'b0 || tile_ctl[i].mem_write !== 1'b0
            || tile_ctl[i].repair_shift !== 1'b0 || tile_ctl[i].repair_update !== 1'b0)
          quiet = 0;
      end
      fz_log::check(quiet, $sformatf("a port or tile output is active in core reset (tready %b, tvalid %b, pready %b, fuse %b%b)",
                                     ingress.tready, egress.tvalid, apb.pready, fuse_read_en,
                                     fuse_prog_pulse));
    end
    if (ctl.rst_n !== 1'b1) reset_age <= 0;
    else if (reset_age <= RESET_RELEASE_EDGES) reset_age <= reset_age + 1;
  end

  // Port rules
  logic        egress_stalled_q;
  logic [32:0] egress_beat_q;
  always @(posedge clk) begin
    if (runner != null && ctl.rst_n === 1'b1) begin
      if (egress_stalled_q)
        fz_log::check(egress.tvalid === 1'b1 && {egress.tlast, egress.tdata} === egress_beat_q,
                      "egress beat changed or withdrawn before TREADY");
    end
    egress_stalled_q <= (ctl.rst_n === 1'b1) && egress.tvalid === 1'b1 && egress.tready !== 1'b1;
    egress_beat_q <= {egress.tlast, egress.tdata};
  end

  // TAP outputs change only on the falling edge of tck, or at once when trst_n falls. The
  // start state is not checked before the first reset.
  time tck_fall_time;
  bit  trst_fallen = 1'b0;
  always @(negedge tck) tck_fall_time = $time;
  always @(negedge tap_bus.trst_n) trst_fallen = 1'b1;

  always @(tap_bus.tdo or tap_bus.tdo_en) begin
    if (runner != null && trst_fallen && tap_bus.trst_n === 1'b1 && $time != tck_fall_time)
      fz_log::check(0, $sformatf("tdo %b tdo_en %b changed away from a falling edge of tck",
                                 tap_bus.tdo, tap_bus.tdo_en));
  end

  // Egress monitor
  initial begin
    fz_packet packet;
    packet = new();
    forever begin
      @(posedge clk);
      if (ctl.rst_n !== 1'b1) begin
        packet = new();
      end else if (egress.tvalid === 1'b1 && egress.tready === 1'b1 && egress_board != null) begin
        packet.words.push_back(egress.tdata);
        if (egress.tlast === 1'b1 || packet.words.size() > MAX_PKT_FLITS) begin
          packet.seen_cycle = fz_log::cycle;
          egress_board.observe(packet);
          packet = new();
        end
      end
    end
  end

  // Test sequence
  initial begin
    string case_path;
    int    file;
    string prefixes[3];

    tap_bus.tms = 1'b1;
    tap_bus.tdi = 1'b0;
    foreach (ctl.tile_type[i]) ctl.tile_type[i] = 4'd0;
    ingress.tvalid = 1'b0;
    ingress.tdata = '0;
    ingress.tlast = 1'b0;
    egress.tready = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;

    if (!$value$plusargs("case=%s", case_path)) begin
      $display("RESULT: FAIL (no +case= file given)");
      $fatal(1, "no case file");
    end

    // Put the run's seed in place of {seed}, for suites with one case file per seed
    for (int i = 0; i + 6 <= case_path.len(); i++) begin
      if (case_path.substr(i, i + 5) == "{seed}") begin
        int seed;
        if (!$value$plusargs("seed=%d", seed)) begin
          $display("RESULT: FAIL (case file %s needs +seed=)", case_path);
          $fatal(1, "no seed for the case file");
        end
        case_path = $sformatf("%s%0d%s", case_path.substr(0, i - 1), seed,
                              case_path.substr(i + 6, case_path.len() - 1));
        break;
      end
    end

    // Find the case file from the repository root or from a run folder below it
    prefixes[0] = "";
    prefixes[1] = "../../";
    prefixes[2] = "../../../";
    file = 0;
    foreach (prefixes[i]) begin
      if (file == 0) begin
        file = $fopen({prefixes[i], case_path}, "r");
        if (file != 0) case_path = {prefixes[i], case_path};
      end
    end
    if (file == 0) begin
      $display("RESULT: FAIL (case file %s not found)", case_path);
      $fatal(1, "case file not found");
    end
    $fclose(file);
    $readmemh(case_path, case_words);
    $display("case %s on the %s build, %0d tiles", case_path, IS_SMALL ? "small" : "large",
             NUM_TILES);

    tester = new(ingress, egress);
    apb_driver = new(apb);
    egress_board = new(tester);
    tile_board = new();
    runner = new(ctl, tester, apb_driver, egress_board, tile_board);
    tap_driver = new(tap_bus);
    runner.tap = tap_driver;
    begin
      int unsigned length;
      length = 1;
      while (length < CASE_WORDS && !$isunknown(case_words[length])
             && case_words[length][31:24] != OP_END)
        length += 1 + case_words[length][23:0];
      for (int i = 0; i <= length && i < CASE_WORDS; i++) runner.words.push_back(case_words[i]);
    end

    fork
      tester.run_ready();
      tester.run_queue();
      tap_driver.run();
    join_none
    tap_driver.trst(4);

    runner.run();

    $display("steps run: %0d, fail entries seen: %0d, egress stall cycles: %0d", runner.steps,
             egress_board.fail_entries, tester.stall_cycles);
    fz_log::check(u_fuse.errors == 0, $sformatf("%0d fuse macro errors", u_fuse.errors));
    if (fz_log::errors == 0 && fz_log::checks != 0) begin
      $display("RESULT: PASS (%0d checks)", fz_log::checks);
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors in %0d checks)", fz_log::errors, fz_log::checks);
      $fatal(1, "test failed");
    end
  end

endmodule

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on SIDEEFFECT */
