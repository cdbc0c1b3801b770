-f rtl/fz_common.f
-f rtl/fz_hub.f
-f dv/checkers.f
-f dv/hub/fz_hub_checker.f
dv/hub/tb_hub.sv
