// Mesh testbench shared state

package tb_mesh_pkg;
  import fz_pkg::*;

  class mesh_packet;
    int unsigned id;
    int unsigned tile;
    logic [31:0] words[$];
  endclass

  // Expected deliveries at the hub-to-node ports, per tile
  mesh_packet expect_mcast[NUM_TILES][$];
  mesh_packet expect_ucast[NUM_TILES][$];

  // Expected responses at the controller, per source tile
  mesh_packet expect_resp[NUM_TILES][$];

  int unsigned checks;
  int unsigned errors;
  int unsigned delivered;
  int unsigned ready_percent = 70;

  localparam int unsigned MAX_ERRORS = 20;

  // Register read data of the node stand-in
  function automatic logic [31:0] standin_read_word(input int unsigned tile,
                                                    input logic [7:0] addr);
    return {8'h5a, 8'(tile), addr, addr ^ 8'(tile * 3)};
  endfunction

  function automatic bit same_words(input logic [31:0] expected[$], input logic [31:0] actual[$]);
    if (expected.size() != actual.size()) begin
      return 1'b0;
    end
    for (int index = 0; index < expected.size(); index++) begin
      if (expected[index] !== actual[index]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void report_error(input string message);
    errors++;
    $error("%s", message);
    if (errors >= MAX_ERRORS) begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "too many errors");
    end
  endfunction

endpackage
