// Egress fail log printer

// Prints every fail entry that leaves egress, so that the diagnosis runner sees the
// whole log even where the scoreboard stops printing errors.
module fz_diag_egress_log (
    input logic        clk,
    input logic        rst_n,
    input logic        tvalid,
    input logic        tready,
    input logic [31:0] tdata,
    input logic        tlast
);

  localparam logic [2:0] CLASS_RESPONSE = 3'd6;
  localparam logic [3:0] RESP_FAIL = 4'd0;

  logic [31:0] words[$];
  int unsigned entries;

  initial entries = 0;

  // Collect packets and print the fail entries
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      words.delete();
    end else if (tvalid === 1'b1 && tready === 1'b1) begin
      words.push_back(tdata);
      if (tlast === 1'b1) begin
        if (words.size() == 3 && words[0][31:29] == CLASS_RESPONSE
            && words[0][17:14] == RESP_FAIL) begin
          entries++;
          $display("diag fail: stream %0d tile %0d %0d pattern %0d cycle %0d channels %02h",
                   words[0][5:0], words[0][25:22], words[0][21:18], words[1], words[2][31:16],
                   words[2][7:0]);
        end
        words.delete();
      end
    end
  end

endmodule
