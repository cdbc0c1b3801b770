dv/checkers/fz_fifo_checker.sv
dv/checkers/fz_async_fifo_checker.sv
dv/checkers/fz_rr_arb_checker.sv
