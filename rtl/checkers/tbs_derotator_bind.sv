// Checker bind for the derotator
bind tbs_derotator tbs_derotator_checker u_derotator_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .in_valid                (ingress_derotator_beat.valid),
    .in_run_start            (ingress_derotator_beat.run_start),
    .in_time_stamp           (ingress_derotator_beat.time_stamp),
    .in_clip_count           (ingress_derotator_beat.clip_count),
    .carrier_phase           (control_run_cfg.carrier_phase),
    .derotator_resampler_beat(derotator_resampler_beat)
);
