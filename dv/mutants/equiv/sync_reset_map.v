// Asynchronous reset as a synchronous one

(* techmap_celltype = "$adff" *)
module sync_reset_adff #(
    parameter WIDTH = 1,
    parameter CLK_POLARITY = 1'b1,
    parameter ARST_POLARITY = 1'b1,
    parameter ARST_VALUE = 0
) (
    input CLK,
    input ARST,
    input [WIDTH-1:0] D,
    output [WIDTH-1:0] Q
);
  wire reset = ARST == ARST_POLARITY;

  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D  (reset ? ARST_VALUE : D),
      .Q  (Q)
  );
endmodule

(* techmap_celltype = "$adffe" *)
module sync_reset_adffe #(
    parameter WIDTH = 1,
    parameter CLK_POLARITY = 1'b1,
    parameter EN_POLARITY = 1'b1,
    parameter ARST_POLARITY = 1'b1,
    parameter ARST_VALUE = 0
) (
    input CLK,
    input ARST,
    input EN,
    input [WIDTH-1:0] D,
    output [WIDTH-1:0] Q
);
  wire reset = ARST == ARST_POLARITY;
  wire enable = EN == EN_POLARITY;

  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D  (reset ? ARST_VALUE : (enable ? D : Q)),
      .Q  (Q)
  );
endmodule
