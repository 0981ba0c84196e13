// Checker bind for tbs_compressor
bind tbs_compressor tbs_compressor_checker u_compressor_checker (
    .clk                             (clk),
    .rst_n                           (rst_n),
    .control_ctx_cfg                 (control_ctx_cfg),
    .postcorr_compressor_valid       (postcorr_compressor_valid),
    .compressor_postcorr_ready       (compressor_postcorr_ready),
    .postcorr_compressor_taps        (postcorr_compressor_taps),
    .compressor_readout_valid        (compressor_readout_valid),
    .readout_compressor_ready        (readout_compressor_ready),
    .compressor_readout_beat         (compressor_readout_beat),
    .compressor_firstpath_noise_valid(compressor_firstpath_noise_valid),
    .compressor_firstpath_noise      (compressor_firstpath_noise),
    .raw_fill                        (u_packer.raw_fill_q),
    .emit_left                       (u_packer.emit_left_q),
    .back_advance                    (advance),
    .pair_pop                        (pair_pop),
    .pair_block                      (head_block),
    .exp_valid                       (exp_valid),
    .stats_push                      (u_stats.float_valid_q),
    .stats_push_ready                (u_stats.queue_push_ready),
    .packer_code_last                (stage_valid_q[LAST_STAGE] && mark_q[LAST_STAGE].code_last),
    .stats_valid                     (stats_valid)
);
