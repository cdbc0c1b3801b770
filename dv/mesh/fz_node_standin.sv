// Test node stand-in for mesh tests

module fz_node
  import fz_pkg::*;
  import tb_mesh_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  input  logic [COORD_W-1:0] tile_x,
  input  logic [COORD_W-1:0] tile_y,
  input  fz_boot_program_t   boot_program,
  input  fz_flit_t           hub_node_flit,
  output logic               node_hub_ready,
  output fz_flit_t           node_hub_flit,
  input  logic               hub_node_ready,
  output fz_tile_ctl_t       node_tile_ctl,
  input  fz_tile_sts_t       tile_node_sts
);

  int unsigned tile;

  logic        in_packet_q;
  logic        accept_q;
  logic [31:0] rx_words[$];
  mesh_packet  resp_queue[$];
  mesh_packet  resp_current;
  int unsigned resp_index;

  assign tile = int'(tile_y) * TILE_GRID_DIM + int'(tile_x);
  assign node_tile_ctl = '0;
  assign node_hub_ready = in_packet_q || accept_q;

  // Check a delivered packet against the expected ones
  task automatic check_packet();
    logic [2:0] pkt_class;
    bit found;

    pkt_class = rx_words[0][31:29];
    checks++;
    delivered++;
    if (pkt_class <= 3'(CLASS_MC_WRITE)) begin
      if ((expect_mcast[tile].size() == 0) || !same_words(expect_mcast[tile][0].words, rx_words)) begin
        report_error($sformatf("tile %0d got an unexpected multicast packet, header %08h", tile,
                               rx_words[0]));
      end else begin
        void'(expect_mcast[tile].pop_front());
      end
      return;
    end
    found = 1'b0;
    for (int index = 0; index < expect_ucast[tile].size(); index++) begin
      if (!found && same_words(expect_ucast[tile][index].words, rx_words)) begin
        expect_ucast[tile].delete(index);
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      report_error($sformatf("tile %0d got an unexpected unicast packet, header %08h", tile,
                             rx_words[0]));
    end
  endtask

  // Answer reads and acknowledged writes
  task automatic make_response();
    mesh_packet response;
    logic [2:0] pkt_class;
    logic [7:0] addr;
    logic [2:0] count;
    logic [5:0] tag;

    pkt_class = rx_words[0][31:29];
    addr = rx_words[0][13:6];
    count = rx_words[0][16:14];
    tag = rx_words[0][5:0];
    if (pkt_class == 3'(CLASS_UC_READ)) begin
      response = new();
      response.words.push_back({3'(CLASS_RESPONSE), count + 3'd1, tile_x, tile_y,
                                4'(RESP_READ_DATA), addr, tag});
      for (int word = 0; word <= int'(count); word++) begin
        response.words.push_back(standin_read_word(tile, addr + 8'(word)));
      end
      resp_queue.push_back(response);
    end else if ((pkt_class == 3'(CLASS_UC_WRITE)) && rx_words[0][17]) begin
      response = new();
      response.words.push_back({3'(CLASS_RESPONSE), 3'd0, tile_x, tile_y, 4'(RESP_WRITE_ACK),
                                addr, tag});
      resp_queue.push_back(response);
    end
  endtask

  // Receive packets with random ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      accept_q <= 1'b0;
      rx_words.delete();
    end else begin
      accept_q <= ($urandom_range(0, 99) < ready_percent);
      if (hub_node_flit.valid && node_hub_ready) begin
        if (hub_node_flit.head) begin
          if (in_packet_q) begin
            report_error($sformatf("tile %0d got a head inside a packet", tile));
          end
          rx_words.delete();
        end else if (!in_packet_q) begin
          report_error($sformatf("tile %0d got a body flit outside a packet", tile));
        end
        rx_words.push_back(hub_node_flit.data);
        if (hub_node_flit.tail) begin
          check_packet();
          make_response();
        end
        in_packet_q <= !hub_node_flit.tail;
      end
    end
  end

  // Send responses on consecutive cycles once the head is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_hub_flit <= '0;
      resp_queue.delete();
      resp_current = null;
      resp_index = 0;
    end else begin
      fz_flit_t flit;

      if (resp_current != null) begin
        if (node_hub_flit.valid && hub_node_ready) begin
          resp_index++;
        end else if (resp_index != 0) begin
          report_error($sformatf("hub refused tile %0d inside a response", tile));
        end
        if (resp_index == resp_current.words.size()) begin
          resp_current = null;
        end
      end
      if ((resp_current == null) && (resp_queue.size() != 0)) begin
        resp_current = resp_queue.pop_front();
        resp_index = 0;
      end

      flit = '0;
      if (resp_current != null) begin
        flit.valid = 1'b1;
        flit.vc = VC_RESP;
        flit.head = (resp_index == 0);
        flit.tail = (resp_index == resp_current.words.size() - 1);
        flit.data = resp_current.words[resp_index];
      end
      node_hub_flit <= flit;
    end
  end

endmodule
