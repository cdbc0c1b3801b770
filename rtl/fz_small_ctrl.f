+define+FZ_SMALL
-f rtl/fz_common.f
-f rtl/fz_ctrl_io.f
-f rtl/fz_ctrl_core.f
