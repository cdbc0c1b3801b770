// Mesh delivery properties in simulation

module tb_mesh2x2_props;
  import fz_pkg::*;

  localparam int unsigned ROUTERS = 4;
  localparam int unsigned EPISODES = 400;
  localparam int unsigned EPISODE_CYCLES = 160;
  localparam int unsigned WATCH_LATEST = 100;

  logic                       clk;
  logic                       rst_n;
  logic                       quiet;
  logic [3:0]                 inject_valid;
  logic [3:0][VC_W-1:0]       inject_vc;
  logic [3:0][FLIT_W-1:0]     inject_data;
  logic [STREAM_W-1:0]        watch_tag;
  logic [1:0]                 watch_exit;
  logic [2:0]                 watch_index;

  int unsigned                seed;
  int unsigned                watch_cycle;
  int unsigned                watch_router;
  int unsigned                cycle;
  bit                         watch_done;
  int unsigned                quiet_episodes;
  int unsigned                busy_episodes;
  int unsigned                watched_sent;
  int unsigned                watched_expected;
  int unsigned                watched_seen;
  int unsigned                flits_sent;
  int unsigned                failures;
  int unsigned                busy_longest;

  fz_mesh2x2_formal u_mesh (
    .clk         (clk),
    .rst_n       (rst_n),
    .quiet       (quiet),
    .inject_valid(inject_valid),
    .inject_vc   (inject_vc),
    .inject_data (inject_data),
    .watch_tag   (watch_tag),
    .watch_exit  (watch_exit),
    .watch_index (watch_index)
  );

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  int unsigned watchdog;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL (watchdog at cycle %0d)", watchdog);
      $fatal(1, "watchdog expired");
    end
  end

  // Draw a header that the ingress checks would let through
  function automatic logic [FLIT_W-1:0] random_header(input logic [VC_W-1:0] vc,
                                                      input logic [STREAM_W-1:0] stream);
    fz_header_t     header;
    fz_mcast_addr_t rect;
    fz_ucast_addr_t target;
    int unsigned    low;
    int unsigned    high;
    header = '0;
    header.addressing = 20'($urandom);
    header.length = 3'($urandom_range(7));
    header.stream = stream;
    case (vc)
      VC_MCAST: begin
        header.pkt_class = CLASS_MC_WRITE;
        rect = fz_mcast_addr_t'(header.addressing);
        low = $urandom_range(1);
        high = $urandom_range(1, low);
        rect.tx0 = 4'(low);
        rect.tx1 = 4'(high);
        low = $urandom_range(1);
        high = $urandom_range(1, low);
        rect.ty0 = 4'(low);
        rect.ty1 = 4'(high);
        header.addressing = rect;
      end
      VC_RESP: begin
        header.pkt_class = CLASS_RESPONSE;
      end
      default: begin
        header.pkt_class = ($urandom_range(1) == 0) ? CLASS_UC_WRITE : CLASS_UC_READ;
        target = fz_ucast_addr_t'(header.addressing);
        target.tx = 4'($urandom_range(1));
        target.ty = 4'($urandom_range(1));
        header.addressing = target;
      end
    endcase
    return header;
  endfunction

  // Credit left on a VC of an injector, as the harness counts it
  function automatic int unsigned credit_of(input int unsigned r, input int unsigned v);
    return int'(u_mesh.inject_count_q[r][v]) + int'(u_mesh.inject_credit_q[r][v]);
  endfunction

  // Drive the injectors between clock edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always @(negedge clk) begin
    for (int r = 0; r < ROUTERS; r++) begin
      logic [VC_W-1:0]     vc;
      logic [STREAM_W-1:0] stream;
      fz_header_t          header;
      bit                  head;
      bit                  send;
      bit                  watch_now;
      inject_valid[r] = 1'b0;
      inject_vc[r] = '0;
      inject_data[r] = $urandom;
      if (!rst_n) begin
        continue;
      end

      // Start the watched packet at its router once its cycle has come
      watch_now = !watch_done && (r == watch_router) && (cycle >= watch_cycle);
      if (quiet && !watch_now && !(u_mesh.watch_in_open_q && (u_mesh.watch_source_q == 2'(r)))) begin
        continue;
      end

      if (quiet && u_mesh.watch_in_open_q && (u_mesh.watch_source_q == 2'(r))) begin
        vc = u_mesh.watch_vc_q;
      end else begin
        vc = VC_W'($urandom_range(NUM_VCS - 1));
      end
      head = (u_mesh.inject_left_q[r][vc] == '0);
      send = (credit_of(r, int'(vc)) != 0) && ($urandom_range(99) < (quiet ? 80 : 60));
      stream = STREAM_W'($urandom);
      if (head) begin
        if (watch_now) begin
          stream = watch_tag;
        end else if (quiet) begin
          send = 1'b0;
        end else if (stream == watch_tag) begin
          stream = stream + 1'b1;
        end
        inject_data[r] = random_header(vc, stream);
        header = fz_header_t'(inject_data[r]);
        if ((vc == VC_MCAST) && (credit_of(r, int'(vc)) <= int'(header.length))) begin
          send = 1'b0;
        end
      end
      if (send) begin
        inject_valid[r] = 1'b1;
        inject_vc[r] = vc;
        flits_sent <= flits_sent + 1;
        if (head && watch_now) begin
          watch_done = 1'b1;
        end
      end
    end
  end

  // Tally what each episode watched
  task automatic close_episode();
    if (u_mesh.watch_flit_sent_q) begin
      watched_sent++;
    end
    if (u_mesh.watch_flit_sent_q && u_mesh.exit_expected) begin
      watched_expected++;
    end
    if (u_mesh.watch_flit_seen_q) begin
      watched_seen++;
      if (!quiet && (int'(u_mesh.watch_age_q) > busy_longest)) begin
        busy_longest = int'(u_mesh.watch_age_q);
      end
    end
    if (quiet && u_mesh.watch_flit_sent_q && u_mesh.exit_expected && !u_mesh.watch_flit_seen_q) begin
      failures++;
      $error("episode with quiet traffic ended before the watched flit left");
    end
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_mesh2x2_props: seed %0d", seed);
    end
    rst_n = 1'b0;
    inject_valid = '0;
    inject_vc = '0;
    inject_data = '0;
    watch_done = 1'b1;
    for (int episode = 0; episode < EPISODES; episode++) begin
      // Reset and draw the watched packet, exit and flit
      rst_n = 1'b0;
      quiet = (episode % 2 == 0);
      watch_tag = STREAM_W'($urandom);
      watch_exit = 2'($urandom_range(3));
      watch_index = 3'($urandom_range(7));
      watch_router = $urandom_range(ROUTERS - 1);
      watch_cycle = quiet ? $urandom_range(2, 10) : $urandom_range(2, WATCH_LATEST);
      repeat (3) @(posedge clk);
      @(negedge clk);
      watch_done = 1'b0;
      rst_n = 1'b1;

      // Run traffic, then close the episode
      repeat (EPISODE_CYCLES) @(posedge clk);
      close_episode();
      if (quiet) begin
        quiet_episodes++;
      end else begin
        busy_episodes++;
      end
      if (episode % 100 == 99) begin
        $display("tb_mesh2x2_props: %0d episodes, %0d watched flits sent, %0d seen", episode + 1,
                 watched_sent, watched_seen);
      end
    end

    $display("tb_mesh2x2_props: %0d quiet and %0d busy episodes, %0d flits injected",
             quiet_episodes, busy_episodes, flits_sent);
    $display("tb_mesh2x2_props: watched flit sent %0d times, to an addressed exit %0d, seen %0d",
             watched_sent, watched_expected, watched_seen);
    $display("tb_mesh2x2_props: longest wait of a watched flit under busy traffic %0d cycles",
             busy_longest);
    if (failures == 0 && watched_seen > EPISODES / 8) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d failures, %0d watched flits seen)", failures, watched_seen);
    end
    $finish;
  end

endmodule
