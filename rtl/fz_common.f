rtl/fz_pkg.sv
rtl/fz_sync.sv
rtl/fz_reset_sync.sv
rtl/fz_clk_gate.sv
rtl/fz_fifo.sv
rtl/fz_async_fifo.sv
rtl/fz_rr_arb.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
rtl/fz_ram_sp.sv
