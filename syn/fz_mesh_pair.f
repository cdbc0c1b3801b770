-f rtl/fz_large_cluster.f
syn/fz_mesh_pair.sv
