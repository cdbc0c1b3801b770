// Router link properties

`ifndef SYNTHESIS

module fz_router_link_props
  import fz_pkg::*;
#(
  parameter int unsigned MESH_X = MESH_DIM,
  parameter int unsigned MESH_Y = MESH_DIM,
  parameter int unsigned SPAN = ROUTER_SPAN,
  localparam int unsigned ROOM_W = MCAST_DEPTH,
  localparam int unsigned COUNT_W = CREDIT_W + 1,
  localparam int unsigned LENGTH_W = 3
) (
  input logic                                         clk,
  input logic                                         rst_n,
  input logic       [ROUTER_COORD_W-1:0]              mesh_router_x,
  input logic       [ROUTER_COORD_W-1:0]              mesh_router_y,
  input fz_flit_t   [NUM_PORTS-1:0]                   link_router_flit,
  input fz_credit_t [NUM_PORTS-1:0]                   router_link_credit,
  input fz_flit_t   [NUM_PORTS-1:0]                   router_link_flit,
  input fz_credit_t [NUM_PORTS-1:0]                   link_router_credit,
  input logic       [NUM_PORTS-1:0][NUM_VCS-1:0][ROOM_W-1:0] room_q,
  input logic       [NUM_PORTS-1:0]                   staged_valid_q,
  input logic       [NUM_PORTS-1:0][VC_W-1:0]         staged_vc_q,
  input logic       [NUM_PORTS-1:0][$clog2(UNICAST_DEPTH+1)-1:0] unicast_count_q,
  input logic       [NUM_PORTS-1:0][$clog2(ESCAPE_DEPTH+1)-1:0]  escape_count_q,
  input logic       [NUM_PORTS-1:0][$clog2(MCAST_DEPTH+1)-1:0]   mcast_count_q,
  input logic       [NUM_PORTS-1:0][$clog2(RESP_DEPTH+1)-1:0]    resp_count_q,
  input logic       [NUM_PORTS-1:0][NUM_PORTS-1:0]  unicast_request_q,
  input logic       [NUM_PORTS-1:0][NUM_PORTS-1:0]  escape_request_q,
  input logic       [NUM_PORTS-1:0][NUM_PORTS-1:0]  resp_request_q
);

  localparam int unsigned LAST_X = MESH_X * SPAN - 1;
  localparam int unsigned LAST_Y = MESH_Y * SPAN - 1;

  int unsigned                                     low_x;
  int unsigned                                     high_x;
  int unsigned                                     low_y;
  int unsigned                                     high_y;
  logic                                            has_north;
  logic                                            has_east;
  logic                                            has_south;
  logic                                            has_west;
  logic                                            controller_west;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0]  sent_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0]  held_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]               open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][LENGTH_W:0]   index_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][LENGTH_W-1:0] length_q;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0][COUNT_W-1:0]  buffered;
  // Only the length and the addressing field of an output header are checked.
  /* verilator lint_off UNUSEDSIGNAL */
  fz_header_t [NUM_PORTS-1:0]                      out_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]               credits_exact;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]               buffers_exact;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]               framing_ok;
  logic [NUM_PORTS-1:0]                            request_held;
  logic [NUM_PORTS-1:0]                            edge_quiet;
  logic                                            exit_ok;

  // Tiles and neighbours of the watched router
  assign low_x = 32'(mesh_router_x) * SPAN;
  assign high_x = low_x + SPAN - 1;
  assign low_y = 32'(mesh_router_y) * SPAN;
  assign high_y = low_y + SPAN - 1;
  assign has_north = (32'(mesh_router_y) + 1 < MESH_Y);
  assign has_east = (32'(mesh_router_x) + 1 < MESH_X);
  assign has_south = (32'(mesh_router_y) > 0);
  assign has_west = (32'(mesh_router_x) > 0);
  assign controller_west = (mesh_router_x == '0) && (mesh_router_y == '0);

  // Input buffer fill by VC, and output headers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_fill
    assign out_header[p] = fz_header_t'(router_link_flit[p].data);
    assign buffered[p][VC_UNICAST] = COUNT_W'(unicast_count_q[p]);
    assign buffered[p][VC_ESCAPE] = COUNT_W'(escape_count_q[p]);
    assign buffered[p][VC_MCAST] = COUNT_W'(mcast_count_q[p]);
    assign buffered[p][VC_RESP] = COUNT_W'(resp_count_q[p]);
  end

  // Count flits sent and not yet credited on each output, and flits held by each input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      held_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          sent_q[p][v] <= sent_q[p][v]
                        + COUNT_W'(router_link_flit[p].valid && (router_link_flit[p].vc == VC_W'(v)))
                        - COUNT_W'(link_router_credit[p][v]);
          held_q[p][v] <= held_q[p][v]
                        + COUNT_W'(link_router_flit[p].valid && (link_router_flit[p].vc == VC_W'(v)))
                        - COUNT_W'(router_link_credit[p][v]);
        end
      end
    end
  end

  // Follow each packet on each output VC from head to tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      index_q <= '0;
      length_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (router_link_flit[p].valid) begin
          open_q[p][router_link_flit[p].vc] <= !router_link_flit[p].tail;
          index_q[p][router_link_flit[p].vc] <= index_q[p][router_link_flit[p].vc] + 1'b1;
          if (router_link_flit[p].head) begin
            index_q[p][router_link_flit[p].vc] <= (LENGTH_W + 1)'(1);
            length_q[p][router_link_flit[p].vc] <= out_header[p].length;
          end
        end
      end
    end
  end

  // Credits plus flits in flight equal the depth, and input buffers hold what arrived
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic staged;
      logic on_link;

      assign staged = staged_valid_q[p] && (staged_vc_q[p] == VC_W'(v));
      assign on_link = router_link_flit[p].valid && (router_link_flit[p].vc == VC_W'(v));
      assign credits_exact[p][v] = (32'($countones(room_q[p][v])) + 32'(staged) + 32'(on_link)
                                    + 32'(sent_q[p][v]) == vc_depth(v))
                                && ((room_q[p][v] & (room_q[p][v] + 1'b1)) == '0);
      assign buffers_exact[p][v] = (buffered[p][v] + COUNT_W'(router_link_credit[p][v]) == held_q[p][v])
                                && (32'(held_q[p][v]) <= vc_depth(v));

      // Head only between packets, tail on flit length + 1
      always_comb begin
        framing_ok[p][v] = 1'b1;
        if (on_link) begin
          if (router_link_flit[p].head) begin
            framing_ok[p][v] = !open_q[p][v]
                            && (router_link_flit[p].tail
                                == (out_header[p].length == '0));
          end else begin
            framing_ok[p][v] = open_q[p][v]
                            && (router_link_flit[p].tail
                                == (index_q[p][v] == (LENGTH_W + 1)'(length_q[p][v])));
          end
        end
      end
    end
  end

  // A wormhole VC buffer requests an output only while it holds a flit
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_request
    assign request_held[p] = ((unicast_request_q[p] == '0) || (unicast_count_q[p] != '0))
                          && ((escape_request_q[p] == '0) || (escape_count_q[p] != '0))
                          && ((resp_request_q[p] == '0) || (resp_count_q[p] != '0));
  end

  // Nothing leaves through a port without a neighbour, except the controller port
  assign edge_quiet[PORT_NORTH] = has_north || !router_link_flit[PORT_NORTH].valid;
  assign edge_quiet[PORT_EAST] = has_east || !router_link_flit[PORT_EAST].valid;
  assign edge_quiet[PORT_SOUTH] = has_south || !router_link_flit[PORT_SOUTH].valid;
  assign edge_quiet[PORT_WEST] = has_west || controller_west || !router_link_flit[PORT_WEST].valid;
  assign edge_quiet[PORT_LOCAL] = 1'b1;

  // A head leaves the Local port only at a router it is addressed to, and responses
  // leave only toward the controller
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    fz_ucast_addr_t target;
    fz_mcast_addr_t rect;
    int unsigned    target_x;
    int unsigned    target_y;
    target = fz_ucast_addr_t'(out_header[PORT_LOCAL].addressing);
    rect = fz_mcast_addr_t'(out_header[PORT_LOCAL].addressing);
    target_x = (32'(target.tx) > LAST_X) ? LAST_X : 32'(target.tx);
    target_y = (32'(target.ty) > LAST_Y) ? LAST_Y : 32'(target.ty);
    exit_ok = 1'b1;
    if (router_link_flit[PORT_LOCAL].valid && router_link_flit[PORT_LOCAL].head) begin
      unique case (router_link_flit[PORT_LOCAL].vc)
        VC_RESP: exit_ok = 1'b0;
        VC_MCAST: exit_ok = (32'(rect.tx0) <= high_x) && (32'(rect.tx1) >= low_x)
                         && (32'(rect.ty0) <= high_y) && (32'(rect.ty1) >= low_y);
        default: exit_ok = (target_x >= low_x) && (target_x <= high_x)
                        && (target_y >= low_y) && (target_y <= high_y);
      endcase
    end
    if (controller_west && router_link_flit[PORT_WEST].valid
        && (router_link_flit[PORT_WEST].vc != VC_RESP)) begin
      exit_ok = 1'b0;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

`ifdef FORMAL
  always @* begin
    if (rst_n) begin
      f_credits_exact: assert (&credits_exact);
      f_buffers_exact: assert (&buffers_exact);
      f_framing: assert (&framing_ok);
      f_request_held: assert (&request_held);
      f_edges: assert (&edge_quiet);
      f_exit: assert (exit_ok);
    end
  end
`else
  p_credits_exact: assert property (@(posedge clk) disable iff (!rst_n) &credits_exact)
  else $error("router (%0d,%0d): credits and flits in flight differ from the depth",
              mesh_router_x, mesh_router_y);
  p_buffers_exact: assert property (@(posedge clk) disable iff (!rst_n) &buffers_exact)
  else $error("router (%0d,%0d): input buffer count differs from the flits held",
              mesh_router_x, mesh_router_y);
  p_framing: assert property (@(posedge clk) disable iff (!rst_n) &framing_ok)
  else $error("router (%0d,%0d): packet framing or length broken on an output",
              mesh_router_x, mesh_router_y);
  p_request_held: assert property (@(posedge clk) disable iff (!rst_n) &request_held)
  else $error("router (%0d,%0d): wormhole VC requests with an empty buffer",
              mesh_router_x, mesh_router_y);
  p_edges: assert property (@(posedge clk) disable iff (!rst_n) &edge_quiet)
  else $error("router (%0d,%0d): flit sent through an edge port",
              mesh_router_x, mesh_router_y);
  p_exit: assert property (@(posedge clk) disable iff (!rst_n) exit_ok)
  else $error("router (%0d,%0d): head left at a router it is not addressed to",
              mesh_router_x, mesh_router_y);
`endif

endmodule

bind fz_router fz_router_link_props #(
  .MESH_X(MESH_X),
  .MESH_Y(MESH_Y),
  .SPAN  (SPAN)
) u_link_props (
  .clk               (clk),
  .rst_n             (rst_n),
  .mesh_router_x     (mesh_router_x),
  .mesh_router_y     (mesh_router_y),
  .link_router_flit  (link_router_flit),
  .router_link_credit(router_link_credit),
  .router_link_flit  (router_link_flit),
  .link_router_credit(link_router_credit),
  .room_q            ({g_output[4].u_output.room_q, g_output[3].u_output.room_q,
                       g_output[2].u_output.room_q, g_output[1].u_output.room_q,
                       g_output[0].u_output.room_q}),
  .staged_valid_q    ({g_output[4].u_output.valid_s2_q, g_output[3].u_output.valid_s2_q,
                       g_output[2].u_output.valid_s2_q, g_output[1].u_output.valid_s2_q,
                       g_output[0].u_output.valid_s2_q}),
  .staged_vc_q       ({g_output[4].u_output.vc_s2_q, g_output[3].u_output.vc_s2_q,
                       g_output[2].u_output.vc_s2_q, g_output[1].u_output.vc_s2_q,
                       g_output[0].u_output.vc_s2_q}),
  .unicast_count_q    ({g_input[4].u_input.u_unicast.count_q, g_input[3].u_input.u_unicast.count_q,
                       g_input[2].u_input.u_unicast.count_q, g_input[1].u_input.u_unicast.count_q,
                       g_input[0].u_input.u_unicast.count_q}),
  .escape_count_q     ({g_input[4].u_input.u_escape.count_q, g_input[3].u_input.u_escape.count_q,
                       g_input[2].u_input.u_escape.count_q, g_input[1].u_input.u_escape.count_q,
                       g_input[0].u_input.u_escape.count_q}),
  .mcast_count_q      ({g_input[4].u_input.u_mcast.count_q, g_input[3].u_input.u_mcast.count_q,
                       g_input[2].u_input.u_mcast.count_q, g_input[1].u_input.u_mcast.count_q,
                       g_input[0].u_input.u_mcast.count_q}),
  .resp_count_q       ({g_input[4].u_input.u_resp.count_q, g_input[3].u_input.u_resp.count_q,
                       g_input[2].u_input.u_resp.count_q, g_input[1].u_input.u_resp.count_q,
                       g_input[0].u_input.u_resp.count_q}),
  .unicast_request_q  ({g_input[4].u_input.u_unicast.request_q, g_input[3].u_input.u_unicast.request_q,
                       g_input[2].u_input.u_unicast.request_q, g_input[1].u_input.u_unicast.request_q,
                       g_input[0].u_input.u_unicast.request_q}),
  .escape_request_q   ({g_input[4].u_input.u_escape.request_q, g_input[3].u_input.u_escape.request_q,
                       g_input[2].u_input.u_escape.request_q, g_input[1].u_input.u_escape.request_q,
                       g_input[0].u_input.u_escape.request_q}),
  .resp_request_q     ({g_input[4].u_input.u_resp.request_q, g_input[3].u_input.u_resp.request_q,
                       g_input[2].u_input.u_resp.request_q, g_input[1].u_input.u_resp.request_q,
                       g_input[0].u_input.u_resp.request_q})
);

`endif
