// Injection link into router (0,0)

module fz_stream_link
  import fz_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,

  // Stream packets, always on the multicast VC
  input  logic                         inject_link_valid,
  output logic                         link_inject_ready,
  input  logic                         inject_link_head,
  input  logic                         inject_link_tail,
  input  logic [FLIT_W-1:0]            inject_link_data,

  // Register packets from the port bridge
  input  logic                         bridge_inject_valid,
  output logic                         inject_bridge_ready,
  input  logic [FLIT_W-1:0]            bridge_inject_data,
  input  logic                         bridge_inject_head,
  input  logic                         bridge_inject_tail,

  // Repair packets
  input  logic                         dist_inject_valid,
  output logic                         inject_dist_ready,
  input  logic [FLIT_W-1:0]            dist_inject_data,
  input  logic                         dist_inject_head,
  input  logic                         dist_inject_tail,

  // Router (0,0) West input
  output fz_flit_t                     ctrl_mesh_flit,
  input  fz_credit_t                   mesh_ctrl_credit,

  // Credit counters for the checker
  output logic [NUM_VCS-1:0][CREDIT_W-1:0] link_credits
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned SOURCE_STREAM = 0;
  localparam int unsigned SOURCE_BRIDGE = 1;
  localparam int unsigned SOURCE_REPAIR = 2;

  logic [SOURCES-1:0]                 source_valid;
  logic [SOURCES-1:0]                 source_head;
  logic [SOURCES-1:0]                 source_tail;
  logic [SOURCES-1:0][FLIT_W-1:0]     source_data;
  logic [SOURCES-1:0][VC_W-1:0]       source_vc;
  logic [SOURCES-1:0]                 source_fits;
  logic [SOURCES-1:0]                 request;
  logic [SOURCES-1:0]                 grant;
  logic [SOURCES-1:0]                 send_source;
  logic [SOURCES-1:0]                 active_source_q;
  logic                               active_q;
  logic                               send;
  logic                               start;
  logic [FLIT_W-1:0]                  send_data;
  logic                               send_head;
  logic                               send_tail;
  logic [VC_W-1:0]                    send_vc;
  logic [VC_W-1:0]                    active_vc_q;
  logic [CREDIT_W-1:0]                credit_q [NUM_VCS];
  fz_credit_t                         credit_return_q;
  fz_flit_t                           flit_q;

  assign source_valid = {dist_inject_valid, bridge_inject_valid, inject_link_valid};
  assign source_head = {dist_inject_head, bridge_inject_head, inject_link_head};
  assign source_tail = {dist_inject_tail, bridge_inject_tail, inject_link_tail};
  assign source_data = {dist_inject_data, bridge_inject_data, inject_link_data};

  // Virtual channel of each source
  assign source_vc[SOURCE_STREAM] = VC_MCAST;
  assign source_vc[SOURCE_BRIDGE] = (bridge_inject_data[31:29] == CLASS_MC_WRITE) ?
                                    VC_MCAST : VC_UNICAST;
  assign source_vc[SOURCE_REPAIR] = VC_UNICAST;

  // A multicast head waits for room for the whole packet, a unicast head for one flit
  for (genvar source = 0; source < SOURCES; source++) begin : g_fit
    logic [CREDIT_W-1:0] needed;
    assign needed = (source_vc[source] == VC_MCAST) ?
                    CREDIT_W'(source_data[source][28:26]) + CREDIT_W'(1) :
                    CREDIT_W'(1);
    assign source_fits[source] = (credit_q[source_vc[source]] >= needed);
  end

  assign request = active_q ? '0 : (source_valid & source_head & source_fits);

  fz_rr_arb #(
    .N(SOURCES)
  ) u_arb (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(start),
    .grant  (grant)
  );

  // Send a flit of the granted or running packet
  // The VC is taken from the head only, because body words are opaque data
  always_comb begin
    send_source = active_q ? active_source_q : grant;
    send_data = '0;
    send_head = 1'b0;
    send_tail = 1'b0;
    send_vc = active_vc_q;
    for (int source = 0; source < SOURCES; source++) begin
      if (send_source[source]) begin
        send_data = source_data[source];
        send_head = source_head[source];
        send_tail = source_tail[source];
        if (!active_q) begin
          send_vc = source_vc[source];
        end
      end
    end
  end

  assign send = ((send_source & source_valid) != '0) && (credit_q[send_vc] != '0)
             && (active_q ? !send_head : 1'b1);
  assign start = !active_q && (grant != '0);

  assign link_inject_ready = send && send_source[SOURCE_STREAM];
  assign inject_bridge_ready = send && send_source[SOURCE_BRIDGE];
  assign inject_dist_ready = send && send_source[SOURCE_REPAIR];

  // Packet ownership of the link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      active_source_q <= '0;
      active_vc_q <= '0;
    end else if (send) begin
      active_q <= !send_tail;
      if (start) begin
        active_source_q <= grant;
        active_vc_q <= send_vc;
      end
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_q <= '0;
    end else begin
      flit_q.valid <= send;
      flit_q.vc <= send_vc;
      flit_q.head <= send_head;
      flit_q.tail <= send_tail;
      flit_q.data <= send_data;
    end
  end

  assign ctrl_mesh_flit = flit_q;

  // Credit counters, returned credits registered once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_return_q <= '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        credit_q[vc] <= CREDIT_W'(vc_depth(vc));
      end
    end else begin
      credit_return_q <= mesh_ctrl_credit;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        credit_q[vc] <= credit_q[vc] + CREDIT_W'(credit_return_q[vc])
                      - CREDIT_W'(send && (send_vc == VC_W'(vc)));
      end
    end
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_credit_out
    assign link_credits[vc] = credit_q[vc];
  end

endmodule
