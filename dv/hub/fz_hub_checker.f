dv/hub/fz_hub_checker.sv
dv/hub/fz_hub_bind.sv
