// Router testbench, 2 x 2 routers

module tb_router_2x2;

  tb_router_mesh #(
      .MX  (2),
      .MY  (2),
      .SPAN(2)
  ) u_mesh ();

endmodule
