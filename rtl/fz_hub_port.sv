// Hub node port arbiter

module fz_hub_port
  import fz_pkg::*;
#(
  parameter int unsigned SOURCES = 3
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // Buffered sources, one per request VC
  input  logic [SOURCES-1:0]      source_port_valid,
  input  fz_flit_t [SOURCES-1:0]  source_port_flit,
  output logic [SOURCES-1:0]      port_source_take,

  // Node
  output fz_flit_t                port_node_flit,
  input  logic                    node_port_ready
);

  logic                 locked_q;
  logic [SOURCES-1:0]   lock_source_q;

  logic [SOURCES-1:0]   head_request;
  logic [SOURCES-1:0]   grant;
  logic                 arb_advance;
  logic [SOURCES-1:0]   select;
  logic                 port_take;

  // Request with waiting heads
  for (genvar source = 0; source < SOURCES; source++) begin : g_request
    assign head_request[source] = source_port_valid[source] && source_port_flit[source].head;
  end

  // Rotate between heads until one is taken
  // The pointer moves on every offered head, taken or not, so a head that
  // waits for a node slot never blocks a head from another VC.
  assign arb_advance = !locked_q && (|head_request);

  fz_rr_arb #(
    .N(SOURCES)
  ) u_arb (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(head_request),
    .advance(arb_advance),
    .grant  (grant)
  );

  // Select the packet source
  assign select = locked_q ? lock_source_q : grant;

  always_comb begin
    port_node_flit = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (select[source]) begin
        port_node_flit = source_port_flit[source];
      end
    end
    port_node_flit.valid = |(select & source_port_valid);
  end

  assign port_take = port_node_flit.valid && node_port_ready;

  // Take from each source without the OR across sources
  // A granted source always offers a head, so only a held source needs its valid.
  for (genvar source = 0; source < SOURCES; source++) begin : g_take
    assign port_source_take[source] = node_port_ready
                                   && (locked_q ? (lock_source_q[source] && source_port_valid[source])
                                                : grant[source]);
  end

  // Hold the source until the tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      lock_source_q <= '0;
    end else if (port_take) begin
      locked_q <= !port_node_flit.tail;
      lock_source_q <= select;
    end
  end

endmodule
