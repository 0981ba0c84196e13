// Checker bind for the resampler
bind tbs_resampler tbs_resampler_checker #(
    .DEPTH(ELASTIC_CHIPS)
) u_resampler_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .control_run_cfg            (control_run_cfg),
    .control_capture_cfg        (control_capture_cfg),
    .resampler_control_start    (resampler_control_start),
    .resampler_control_end      (resampler_control_end),
    .resampler_control_dropped  (resampler_control_dropped),
    .resampler_control_aborted  (resampler_control_aborted),
    .resampler_control_slip     (resampler_control_slip),
    .resampler_control_gap      (resampler_control_gap),
    .resampler_control_clip     (resampler_control_clip),
    .resampler_accumulator_chip (resampler_accumulator_chip),
    .resampler_accumulator_valid(resampler_accumulator_valid),
    .acquisition_resampler_align(acquisition_resampler_align),
    .resampler_tracking_chip    (resampler_tracking_chip),
    .run_start_s0               (u_nco.run_start_s0),
    .run_step                   (u_nco.run_step_q),
    .run_rate                   (u_nco.rate_q),
    .instant_search             (u_nco.valid_s2_q && u_nco.chips_enable),
    .fourth_instant             (u_nco.before_end[3]),
    .code_length                (u_numberer.code_length_q),
    .lanes                      (u_elastic.numberer_elastic_chip),
    .slip_valid                 (u_elastic.slip_valid),
    .count                      (8'(u_elastic.count_q)),
    .reserved                   (u_elastic.partner_q == 2'd1),
    .log_overflow               (u_elastic.log_overflow),
    .spare_short                (u_elastic.spare_short),
    .out_mark_only              (u_elastic.out_mark_only_q),
    .out_storage                (u_elastic.out_storage_q)
);
