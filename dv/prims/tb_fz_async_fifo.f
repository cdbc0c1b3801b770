-f rtl/fz_common.f
-f dv/checkers.f
dv/prims/tb_fz_async_fifo.sv
