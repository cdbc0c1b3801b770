// LZ encoder token properties

`ifndef SYNTHESIS

module fz_lz_token_props #(
  parameter int unsigned WINDOW = 8,
  parameter int unsigned BYTES = 12,
  parameter int unsigned BOUND = 19,
  localparam int unsigned MESSAGE_W = 8 * BYTES,
  localparam int unsigned POSITION_W = 7,
  localparam int unsigned CYCLE_W = $clog2(BOUND + 1)
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [MESSAGE_W-1:0] message,
  input logic                 token_valid,
  input logic                 token_ready,
  input logic                 token_match,
  input logic [7:0]           token_literal,
  input logic [4:0]           token_length,
  input logic [7:0]           token_distance,
  input logic                 token_last
);

  logic [POSITION_W-1:0] position_q;
  logic                  ended_q;
  logic [CYCLE_W-1:0]    cycle_q;

  logic                  token_taken;
  logic [POSITION_W-1:0] token_bytes;
  logic [POSITION_W-1:0] token_end;
  logic [8:0]            distance;
  logic                  literal_ok;
  logic                  reach_ok;
  logic                  distance_ok;
  logic                  copy_ok;
  logic                  last_ok;

  assign token_taken = token_valid && token_ready;
  assign token_bytes = token_match ? POSITION_W'(token_length) + POSITION_W'(3) : POSITION_W'(1);
  assign token_end = position_q + token_bytes;
  assign distance = 9'(token_distance) + 9'd1;

  // Check the token against the message bytes it stands for. Every byte is selected by a
  // compare with a constant index, so no read falls outside the message.
  always_comb begin
    literal_ok = token_match;
    copy_ok = 1'b1;
    for (int index = 0; index < BYTES; index++) begin
      if ((position_q == POSITION_W'(index)) && (token_literal == message[8*index+:8])) begin
        literal_ok = 1'b1;
      end
      for (int back = 1; back <= WINDOW; back++) begin
        if (token_match && (distance == 9'(back)) && (index >= back) &&
            (POSITION_W'(index) >= position_q) && (POSITION_W'(index) < token_end) &&
            (message[8*index+:8] != message[8*(index-back)+:8])) begin
          copy_ok = 1'b0;
        end
      end
    end
    reach_ok = (token_end <= POSITION_W'(BYTES));
    distance_ok = !token_match || ((distance <= 9'(position_q)) && (distance <= 9'(WINDOW)));
    last_ok = (token_last == (token_end == POSITION_W'(BYTES)));
  end

  // Track the bytes covered so far and the cycles since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      ended_q <= 1'b0;
      cycle_q <= '0;
    end else begin
      if (cycle_q != CYCLE_W'(BOUND)) begin
        cycle_q <= cycle_q + 1'b1;
      end
      if (token_taken) begin
        position_q <= token_end;
        ended_q <= ended_q || token_last;
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n && token_taken) begin
      assert (!ended_q);
      assert (literal_ok);
      assert (reach_ok);
      assert (distance_ok);
      assert (copy_ok);
      assert (last_ok);
    end
    if (rst_n && (cycle_q == CYCLE_W'(BOUND))) begin
      assert (ended_q);
    end
  end
`else
  p_one_session: assert property (@(posedge clk) disable iff (!rst_n) token_taken |-> !ended_q);
  p_literal: assert property (@(posedge clk) disable iff (!rst_n) token_taken |-> literal_ok);
  p_reach: assert property (@(posedge clk) disable iff (!rst_n) token_taken |-> reach_ok);
  p_distance: assert property (@(posedge clk) disable iff (!rst_n) token_taken |-> distance_ok);
  p_copy: assert property (@(posedge clk) disable iff (!rst_n) token_taken |-> copy_ok);
  p_last: assert property (@(posedge clk) disable iff (!rst_n) token_taken |-> last_ok);
  p_ended: assert property (@(posedge clk) disable iff (!rst_n)
                            (cycle_q == CYCLE_W'(BOUND)) |-> ended_q);
`endif

endmodule

bind fz_lz_roundtrip_formal fz_lz_token_props #(
  .WINDOW(WINDOW),
  .BYTES (BYTES),
  .BOUND (ENCODE_BOUND)
) u_token_props (
  .clk           (clk),
  .rst_n         (rst_n),
  .message       (message_value),
  .token_valid   (token_valid),
  .token_ready   (1'b1),
  .token_match   (token_match),
  .token_literal (token_literal),
  .token_length  (token_length),
  .token_distance(token_distance),
  .token_last    (token_last)
);

`endif
