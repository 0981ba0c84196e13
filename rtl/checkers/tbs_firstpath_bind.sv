// Checker bind for tbs_firstpath
bind tbs_firstpath tbs_firstpath_checker u_firstpath_checker (
    .clk(clk),
    .rst_n(rst_n),
    .postcorr_firstpath_valid(postcorr_firstpath_valid),
    .postcorr_firstpath_index(postcorr_firstpath_taps.index),
    .firstpath_readout_valid(firstpath_readout_valid),
    .firstpath_readout_toa(firstpath_readout_toa),
    .intake_snapshot_start(intake_snapshot_start),
    .intake_snapshot_write(intake_snapshot_write),
    .intake_snapshot_target(intake_snapshot_target),
    .snapshot_free(snapshot_free),
    .snapshot_ready(snapshot_ready),
    .engine_snapshot_take(engine_snapshot_take),
    .engine_snapshot_release(engine_snapshot_release),
    .scan_snapshot_shift(scan_snapshot_shift),
    .context_idle(context_idle),
    .context_holds({g_context[1].u_context.holds_q, g_context[0].u_context.holds_q}),
    .context_snapshot(context_snapshot),
    .engine_context_take(engine_context_take),
    .context_array_valid(context_array_valid),
    .array_context_grant(array_context_grant),
    .context_scan_valid(context_scan_valid),
    .scan_context_grant(scan_context_grant),
    .context_result_valid(context_result_valid),
    .engine_result_taken(engine_result_taken),
    .intake_snapshot_abandon(intake_snapshot_abandon),
    .snapshot_replaying({
      g_snapshot[3].u_snapshot.replaying,
      g_snapshot[2].u_snapshot.replaying,
      g_snapshot[1].u_snapshot.replaying,
      g_snapshot[0].u_snapshot.replaying
    }),
    .snapshot_folding({
      g_snapshot[3].u_snapshot.folding,
      g_snapshot[2].u_snapshot.folding,
      g_snapshot[1].u_snapshot.folding,
      g_snapshot[0].u_snapshot.folding
    }),
    .context_images({
      g_context[1].u_context.image_pending_q, g_context[0].u_context.image_pending_q
    }),
    .context_fail({g_context[1].u_context.fail, g_context[0].u_context.fail}),
    .scan_context_done(scan_context_done),
    .scan_context_found(scan_context_found),
    .intake_first(u_intake.first_s8),
    .intake_length(u_intake.length_s8),
    .snapshot_intake_free(snapshot_intake_free),
    .intake_order_valid(intake_order_valid),
    .order_push_ready(order_push_ready),
    .postcorr_firstpath_scrambled(postcorr_firstpath_taps.scrambled),
    .postcorr_firstpath_code_last(postcorr_firstpath_taps.code_last),
    .postcorr_firstpath_upper_valid(postcorr_firstpath_taps.upper_valid),
    .context_line({g_context[1].u_context.record_q.line, g_context[0].u_context.record_q.line}),
    .context_peak({g_context[1].u_context.record_q.peak, g_context[0].u_context.record_q.peak}),
    .context_window({
      g_context[1].u_context.record_q.window, g_context[0].u_context.record_q.window
    }),
    .context_scan_reach(context_scan_reach)
);

bind tbs_firstpath_scan tbs_firstpath_scan_checker #(
    .AGE_W  ($bits(age_q)),
    .CHUNK_W($bits(p4_chunk_q)),
    .REL_W  ($bits(lead_rel_q))
) u_scan_checker (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy_q),
    .age(age_q),
    .factor(factor_q),
    .noise(noise_q),
    .shift(shift_q),
    .capped(capped_q),
    .lead_rel(lead_rel_q),
    .stage4_chunk(p4_chunk_q)
);

bind tbs_firstpath_context tbs_firstpath_context_checker u_context_checker (
    .clk(clk),
    .rst_n(rst_n),
    .round_complete(round_complete_q),
    .round(round_q),
    .low(low_q),
    .slope_negative(slope_negative_q),
    .next_low(next_low_q)
);
