rtl/fz_hub_mcast.sv
rtl/fz_hub_port.sv
rtl/fz_hub_merge.sv
rtl/fz_hub.sv
rtl/fz_cluster_tile.sv
