// Response sink testbench

module tb_resp_sink;
  import fz_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic                    clk;
  logic                    rst_n;
  fz_flit_t                mesh_flit;
  fz_credit_t              credit;
  logic                    egress_valid;
  logic [FLIT_W-1:0]       egress_data;
  logic                    egress_last;
  logic                    egress_reserved;
  logic [6:0]              egress_free;
  logic                    regs_drop;
  logic                    done_valid;
  logic [STREAM_W-1:0]     done_stream;
  logic                    loaded_valid;
  logic [TILE_INDEX_W-1:0] loaded_tile;
  logic [3:0]              loaded_type;
  logic                    stats_valid;
  logic [STREAM_W-1:0]     stats_stream;
  logic                    stats_drop;
  logic [4:0][31:0]        stats_counts;

  logic                paused_valid;
  logic [STREAM_W-1:0] paused_stream;
  fz_flit_t            comp_flit;

  fz_resp_sink u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .mesh_ctrl_flit      (mesh_flit),
    .ctrl_mesh_credit    (credit),
    .sink_egress_valid   (egress_valid),
    .sink_egress_data    (egress_data),
    .sink_egress_last    (egress_last),
    .sink_egress_reserved(egress_reserved),
    .egress_sink_free    (egress_free),
    .sink_regs_drop      (regs_drop),
    .sink_gov_done_valid (done_valid),
    .sink_gov_done_stream(done_stream),
    .sink_loaded_valid   (loaded_valid),
    .sink_loaded_tile    (loaded_tile),
    .sink_loaded_type    (loaded_type),
    .sink_stats_valid    (stats_valid),
    .sink_stats_stream   (stats_stream),
    .sink_stats_drop     (stats_drop),
    .sink_stats_counts   (stats_counts),
    .sink_gov_paused_valid (paused_valid),
    .sink_gov_paused_stream(paused_stream),
    .sink_comp_flit        (comp_flit)
  );

  typedef logic [31:0] packet_t[$];

  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned seed;
  int unsigned flits_sent;
  int unsigned credits_seen;
  logic [31:0] egress_expected[$];
  logic        egress_reserved_expected[$];
  int unsigned expected_global_drops;
  int unsigned global_drops;
  int unsigned expected_stream_drops[STREAMS];
  int unsigned stream_drops[STREAMS];
  packet_t     done_expected[$];
  int unsigned loaded_expected[$];
  int unsigned loaded_type_expected[$];
  bit          egress_in_packet;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // Monitors
  always @(posedge clk) begin
    if (rst_n) begin
      if (credit != '0) begin
        check(credit == 4'b1000, "credit on the response VC");
        credits_seen++;
      end
      if (egress_valid) begin
        check(egress_expected.size() != 0, "egress word expected");
        if (egress_expected.size() != 0) begin
          check(egress_data == egress_expected[0], $sformatf("egress word %h expected %h", egress_data,
                                                            egress_expected[0]));
          if (!egress_in_packet) begin
            check(egress_reserved == egress_reserved_expected[0], "reserved flag at the head");
          end else begin
            check(!egress_reserved, "reserved flag only at the head");
          end
          void'(egress_expected.pop_front());
          void'(egress_reserved_expected.pop_front());
        end
        egress_in_packet = !egress_last;
      end
      if (regs_drop) global_drops++;
      if (stats_valid && stats_drop) stream_drops[stats_stream]++;
      if (stats_valid && !stats_drop) begin
        packet_t expected;
        check(done_expected.size() != 0, "done sums expected");
        if (done_expected.size() != 0) begin
          expected = done_expected.pop_front();
          check(stats_stream == expected[0][STREAM_W-1:0], "done stream");
          for (int word = 0; word < 5; word++) begin
            check(stats_counts[word] == expected[word + 1], $sformatf("done word %0d", word));
          end
        end
      end
      if (done_valid) begin
        check(stats_valid && !stats_drop && (stats_stream == done_stream), "done pulse with its sums");
      end
      if (loaded_valid) begin
        check(loaded_expected.size() != 0, "repair-loaded expected");
        if (loaded_expected.size() != 0) begin
          check(loaded_tile == TILE_INDEX_W'(loaded_expected[0]), "repair-loaded tile");
          check(loaded_type == 4'(loaded_type_expected[0]), "repair-loaded type");
          void'(loaded_expected.pop_front());
          void'(loaded_type_expected.pop_front());
        end
      end
    end
  end

  function automatic logic [31:0] resp_header(input fz_resp_e subtype, input int length, input int tx,
                                              input int ty, input int aux, input int stream);
    fz_header_t header;
    header.pkt_class = CLASS_RESPONSE;
    header.length = 3'(length);
    header.addressing = {4'(tx), 4'(ty), 4'(subtype), 8'(aux)};
    header.stream = STREAM_W'(stream);
    return header;
  endfunction

  // Send one packet, flits back to back or with random gaps
  task automatic send_packet(input packet_t words, input bit gaps);
    for (int word = 0; word < words.size(); word++) begin
      @(negedge clk);
      mesh_flit.valid = 1'b1;
      mesh_flit.vc = VC_RESP;
      mesh_flit.head = (word == 0);
      mesh_flit.tail = (word == words.size() - 1);
      mesh_flit.data = words[word];
      flits_sent++;
      if (gaps && ($urandom_range(3) == 0)) begin
        @(negedge clk);
        mesh_flit = '0;
      end
    end
    @(negedge clk);
    mesh_flit = '0;
  endtask

  // One random response, with its expected outcome from the free room it sees
  task automatic send_random(input int free, input bit gaps);
    packet_t words;
    int      kind;
    int      stream;
    int      length;
    stream = $urandom_range(31);
    kind = $urandom_range(5);
    @(negedge clk);
    egress_free = 7'(free);
    case (kind)
      0, 1: begin
        words = '{resp_header(RESP_FAIL, 2, $urandom_range(3), $urandom_range(3), 0, stream), $urandom(), $urandom()};
        if (free >= 3) begin
          foreach (words[word]) begin
            egress_expected.push_back(words[word]);
            egress_reserved_expected.push_back(1'b0);
          end
        end else begin
          expected_global_drops++;
          expected_stream_drops[stream]++;
        end
      end
      2: begin
        length = $urandom_range(1, 7);
        words = '{resp_header(RESP_READ_DATA, length, 1, 2, $urandom_range(255), stream)};
        for (int word = 0; word < length; word++) words.push_back($urandom());
        foreach (words[word]) begin
          egress_expected.push_back(words[word]);
          egress_reserved_expected.push_back(1'b1);
        end
      end
      3: begin
        words = '{resp_header(RESP_WRITE_ACK, 0, 2, 1, $urandom_range(255), stream)};
        if (free >= 1) begin
          egress_expected.push_back(words[0]);
          egress_reserved_expected.push_back(1'b0);
        end else begin
          expected_global_drops++;
        end
      end
      4: begin
        packet_t sums;
        words = '{resp_header(RESP_DONE, 5, 1, 1, 0, stream)};
        sums.push_back(stream);
        for (int word = 0; word < 5; word++) begin
          logic [31:0] value;
          value = $urandom();
          words.push_back(value);
          sums.push_back(value);
        end
        done_expected.push_back(sums);
      end
      default: begin
        int tx;
        int ty;
        int tile_type;
        tx = $urandom_range(TILE_GRID_DIM - 1);
        ty = $urandom_range(TILE_GRID_DIM - 1);
        tile_type = $urandom_range(15);
        words = '{resp_header(RESP_REPAIR_LOADED, 0, tx, ty, tile_type, 0)};
        loaded_expected.push_back(ty * TILE_GRID_DIM + tx);
        loaded_type_expected.push_back(tile_type);
      end
    endcase
    send_packet(words, gaps);
    // Internal reads never reach egress
    if ($urandom_range(7) == 0) begin
      send_packet('{resp_header(RESP_READ_DATA, 1, 0, 0, 0, 32 + $urandom_range(31)), $urandom()}, gaps);
    end
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_resp_sink: seed %0d", seed);
    end else begin
      $display("tb_resp_sink: seed from the simulator");
    end
    rst_n = 1'b0;
    mesh_flit = '0;
    egress_free = 7'(EGRESS_WORDS);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    $display("phase 1: egress with room, flits back to back");
    for (int packet = 0; packet < 200; packet++) send_random(EGRESS_WORDS, 1'b0);
    $display("phase 2: egress full, fail entries and acknowledges dropped, reserved reads kept");
    for (int packet = 0; packet < 200; packet++) send_random($urandom_range(0, 2), 1'b1);
    $display("phase 3: egress room changing between packets");
    for (int packet = 0; packet < 400; packet++) send_random($urandom_range(0, 8), 1'($urandom_range(1)));

    repeat (10) @(posedge clk);
    check(egress_expected.size() == 0, $sformatf("%0d egress words missing", egress_expected.size()));
    check(done_expected.size() == 0, "every done response reported");
    check(loaded_expected.size() == 0, "every repair-loaded response reported");
    check(credits_seen == flits_sent, $sformatf("credits %0d for %0d flits", credits_seen, flits_sent));
    check(global_drops == expected_global_drops, $sformatf("global drops %0d expected %0d", global_drops,
                                                           expected_global_drops));
    for (int stream = 0; stream < STREAMS; stream++) begin
      check(stream_drops[stream] == expected_stream_drops[stream], $sformatf("drops of stream %0d", stream));
    end
    if (errors == 0) begin
      $display("RESULT: PASS (%0d checks)", checks);
    end else begin
      $display("RESULT: FAIL (%0d of %0d checks failed)", errors, checks);
      $fatal(1, "tb_resp_sink failed");
    end
    $finish;
  end

endmodule
