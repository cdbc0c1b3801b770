+define+FZ_SMALL
-f rtl/fz_common.f
-f rtl/fz_router.f
-f rtl/fz_node.f
-f rtl/fz_hub.f
