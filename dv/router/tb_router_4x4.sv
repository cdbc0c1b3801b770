// Router testbench, 4 x 4 routers

module tb_router_4x4;

  tb_router_mesh #(
      .MX  (4),
      .MY  (4),
      .SPAN(1)
  ) u_mesh ();

endmodule
