-f rtl/fz_common.f
-f rtl/fz_ctrl_core.f
dv/resp_sink/tb_resp_sink.sv
