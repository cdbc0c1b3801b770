// One-bit cells of the generic netlist

// The names are those of the synthesis dump, so they are escaped identifiers. Every data
// input passes through a wire of its own, named after the pin in lower case. The testbench
// forces that wire to put a stuck-at fault on one cell input, because forcing the port
// itself forces the whole net that it is connected to.

module \$_BUF_ (
    input  A,
    output Y
);
  wire a;
  assign a = A;
  assign Y = a;
endmodule

module \$_NOT_ (
    input  A,
    output Y
);
  wire a;
  assign a = A;
  assign Y = ~a;
endmodule

module \$_AND_ (
    input  A,
    input  B,
    output Y
);
  wire a;
  wire b;
  assign a = A;
  assign b = B;
  assign Y = a & b;
endmodule

module \$_XOR_ (
    input  A,
    input  B,
    output Y
);
  wire a;
  wire b;
  assign a = A;
  assign b = B;
  assign Y = a ^ b;
endmodule

module \$_DFF_PP0_ (
    input      C,
    input      D,
    input      R,
    output reg Q
);
  wire d;
  wire r;
  assign d = D;
  assign r = R;
  always @(posedge C or posedge r) begin
    if (r) Q <= 1'b0;
    else Q <= d;
  end
endmodule
