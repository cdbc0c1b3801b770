// Router testbench, chain of four routers

module tb_router_chain;

  tb_router_mesh #(
      .MX  (4),
      .MY  (1),
      .SPAN(1)
  ) u_mesh ();

endmodule
