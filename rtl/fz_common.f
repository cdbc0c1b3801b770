rtl/fz_pkg.sv
