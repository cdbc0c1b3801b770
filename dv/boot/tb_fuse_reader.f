-f rtl/fz_common.f
rtl/fz_lz_decoder.sv
rtl/fz_fuse_walk.sv
rtl/fz_fuse_merge.sv
rtl/fz_fuse_regs.sv
rtl/fz_fuse_reader.sv
rtl/fz_repair_dist.sv
rtl/fz_repair_dist_checker.sv
rtl/fz_lz_decoder_checker.sv
rtl/fz_fuse_walk_checker.sv
rtl/fz_fuse_merge_checker.sv
rtl/fz_fuse_reader_checker.sv
dv/boot/tb_fuse_reader.sv
