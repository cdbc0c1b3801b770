rtl/fz_stream_ingress.sv
rtl/fz_stream_slots.sv
rtl/fz_stream_buffer.sv
rtl/fz_stream_pace.sv
rtl/fz_stream_sched.sv
rtl/fz_stream_inject.sv
rtl/fz_stream_link.sv
rtl/fz_stream_msg.sv
rtl/fz_stream_stats.sv
rtl/fz_stream_ctrl.sv
rtl/fz_governor_tiles.sv
rtl/fz_governor_queue.sv
rtl/fz_governor_tally.sv
rtl/fz_governor_weight.sv
rtl/fz_governor_admit.sv
rtl/fz_governor_age.sv
rtl/fz_governor_decrease.sv
rtl/fz_governor_release.sv
rtl/fz_governor_timeout.sv
rtl/fz_governor_fit.sv
rtl/fz_governor_totals.sv
rtl/fz_governor.sv
rtl/fz_resp_sink.sv
rtl/fz_repair_dist.sv
rtl/fz_lz_encoder.sv
rtl/fz_comp_fetch.sv
rtl/fz_compressor.sv
rtl/fz_fuse_word.sv
rtl/fz_fuse_prog.sv
rtl/fz_lz_decoder.sv
rtl/fz_fuse_walk.sv
rtl/fz_fuse_merge.sv
rtl/fz_fuse_regs.sv
rtl/fz_fuse_reader.sv
rtl/fz_ctrl.sv
rtl/fz_stream_ctrl_checker.sv
rtl/fz_governor_checker.sv
rtl/fz_governor_queue_checker.sv
rtl/fz_governor_decrease_checker.sv
rtl/fz_governor_release_checker.sv
rtl/fz_governor_timeout_checker.sv
rtl/fz_governor_totals_checker.sv
rtl/fz_resp_sink_checker.sv
rtl/fz_repair_dist_checker.sv
rtl/fz_lz_encoder_checker.sv
rtl/fz_compressor_checker.sv
rtl/fz_fuse_prog_checker.sv
rtl/fz_lz_decoder_checker.sv
rtl/fz_fuse_walk_checker.sv
rtl/fz_fuse_merge_checker.sv
rtl/fz_fuse_reader_checker.sv
