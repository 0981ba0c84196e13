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
    .thresholds_ready           (thresholds_ready_q),
    .prompt_count               (prompt_count_q),
    .lock_count                 (lock_count),
    .period_half_chips          (period_half_chips_q)
);
