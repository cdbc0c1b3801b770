-f rtl/fz_common.f
rtl/fz_tap_ctrl.sv
rtl/fz_tap_dr.sv
rtl/fz_tap_access.sv
rtl/fz_tap_inject.sv
rtl/fz_tap.sv
rtl/fz_tap_ctrl_checker.sv
rtl/fz_tap_access_checker.sv
rtl/fz_tap_inject_checker.sv
-f dv/checkers.f
dv/tap/tb_tap.sv
