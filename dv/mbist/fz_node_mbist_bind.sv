// MBIST checker binding

bind fz_node_mbist fz_node_mbist_checker #(
    .ENTRIES(ENTRIES)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .mem_read           (mbist_tile_mem_read),
    .mem_write          (mbist_tile_mem_write),
    .engine_paused      (engine_paused),
    .data_busy          (data_busy),
    .cam_busy           (cam_busy),
    .cam_entry_valid    (cam_entry_valid),
    .cam_entry_row      (cam_entry_row),
    .engine_ra_clear    (engine_ra_clear),
    .engine_ra_free_rows(engine_ra_free_rows),
    .engine_ra_free_cols(engine_ra_free_cols),
    .fail_valid         (data_ra_fail_valid),
    .fail_row           (data_ra_fail_row),
    .fail_bits          (data_ra_fail_bits),
    .cover_start        (engine_cover_start),
    .cover_done         (cover_done),
    .cover_unrepairable (cover_unrepairable),
    .cover_record       (cover_record),
    .readback           (mbist_repair_readback),
    .readback_done      (repair_mbist_readback_done),
    .start              (shifter_mbist_start),
    .done               (mbist_shifter_done),
    .busy               (mbist_busy)
);
