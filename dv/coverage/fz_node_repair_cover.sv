// Node repair loader cover points

module fz_node_repair_cover #(
    localparam int unsigned PARTS = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      2:0] state_q,
    input logic             copying_q,
    input logic             copy_last,
    input logic [PARTS-1:0] copy_part_q,
    input logic [PARTS-1:0] received_q
);

  logic reset_done;

  // Count nothing before the first reset ends, because every flop starts from a random value
  initial reset_done = 1'b0;
  always @(posedge rst_n) begin
    if ($time > 0) begin
      reset_done <= 1'b1;
    end
  end

  // States that take a part, as the loader numbers them
  localparam logic [2:0] STATE_COLLECT = 3'd0;
  localparam logic [2:0] STATE_READBACK = 3'd5;

  localparam logic [PARTS-1:0] PART_0 = 3'b001;
  localparam logic [PARTS-1:0] PART_1 = 3'b010;
  localparam logic [PARTS-1:0] PART_2 = 3'b100;

  logic [PARTS-1:0] first_q;
  logic [PARTS-1:0] second_q;
  logic             part_new;
  logic             part_first;
  logic             part_second;
  logic             part_third;

  assign part_new = copying_q && copy_last && ((copy_part_q & ~received_q) != '0) &&
                    ((state_q == STATE_COLLECT) || (state_q == STATE_READBACK));
  assign part_first = part_new && (received_q == '0);
  assign part_second = part_new && $onehot(received_q);
  assign part_third = part_new && ((received_q | copy_part_q) == '1) && !part_second;

  // Remember the order of the first two parts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= '0;
      second_q <= '0;
    end else begin
      if (part_first) begin
        first_q <= copy_part_q;
      end
      if (part_second) begin
        second_q <= copy_part_q;
      end
    end
  end

  // Arrival orders of the three repair packets
  cover_repair_order_012: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    part_third && first_q == PART_0 && second_q == PART_1);
  cover_repair_order_021: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    part_third && first_q == PART_0 && second_q == PART_2);
  cover_repair_order_102: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    part_third && first_q == PART_1 && second_q == PART_0);
  cover_repair_order_120: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    part_third && first_q == PART_1 && second_q == PART_2);
  cover_repair_order_201: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    part_third && first_q == PART_2 && second_q == PART_0);
  cover_repair_order_210: cover property (@(posedge clk) disable iff (!rst_n || !reset_done)
    part_third && first_q == PART_2 && second_q == PART_1);

endmodule

bind fz_node_repair fz_node_repair_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .state_q    (state_q),
    .copying_q  (copying_q),
    .copy_last  (copy_last),
    .copy_part_q(copy_part_q),
    .received_q (received_q)
);
