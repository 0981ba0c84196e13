// Checker bind for the acquisition
bind tbs_acquisition tbs_acquisition_checker u_acquisition_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .control_acquisition_enable (control_acquisition_enable),
    .tracking_acquisition_prompt(tracking_acquisition_prompt),
    .acquisition_codegen_restart(acquisition_codegen_restart),
    .acquisition_codegen_take   (acquisition_codegen_take),
    .codegen_acquisition_valid  (codegen_acquisition_valid),
    .acquisition_resampler_align(acquisition_resampler_align),
    .acquisition_control_lock   (acquisition_control_lock),
    .acquisition_control_status (acquisition_control_status),
    .replica_read               (replica_read),
    .replica_count              (replica_count),
    .replica_skip               (replica_skip),
    .replica_skip_chips         (replica_skip_chips),
    .decision_pending           (decision_pending_q),
    .decide                     (decide),
    .first_dwell                (first_dwell_q),
    .detect_ready               (detect_ready_q),
    .thresholds_ready           (thresholds_ready_q),
    .noise_changed              (noise_changed_q),
    .bit_issue                  (bit_issue_q),
    .product_valid              (product_valid),
    .product_tag                (product_result_tag),
    .product_busy               (product_busy),
    .lock_count                 (lock_count),
    .period_half_chips          (period_half_chips_q),
    .acquisition_control_period (acquisition_control_period)
);

bind tbs_acquisition_energy tbs_acquisition_energy_checker #(
    .SUM_W      (SUM_W),
    .GROUP_LANES(GROUP_LANES),
    .MAGNITUDE_W(MAGNITUDE_W)
) u_energy_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .select_valid      (select_valid),
    .select_group      (select_group),
    .lanes_energy_sum_i(lanes_energy_sum_i),
    .lanes_energy_sum_q(lanes_energy_sum_q)
);
