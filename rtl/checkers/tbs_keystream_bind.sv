// Checker bind for the keystream generator
bind tbs_keystream tbs_keystream_checker u_keystream_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .livecorr_keystream_start   (livecorr_keystream_start),
    .livecorr_keystream_position(livecorr_keystream_position),
    .livecorr_keystream_epoch   (livecorr_keystream_epoch),
    .livecorr_keystream_take    (livecorr_keystream_take),
    .control_scramble_load      (control_scramble_load),
    .next_epoch                 (next_epoch),
    .announce_valid             (announce_valid),
    .keystream_livecorr_count   (keystream_livecorr_count),
    .keystream_livecorr_chips   (keystream_livecorr_chips),
    .keystream_control_ready    (keystream_control_ready),
    .keystream_control_late     (keystream_control_late),
    .claim                      (claim_q),
    .claim_live                 (tag_live[prepare_bank]),
    .pulse_prepared             (pulse_prepared),
    .prepare_bank               (prepare_bank),
    .prepared_position          (tag_position_q[prepare_bank]),
    .prepared_epoch             (tag_epoch_q[prepare_bank]),
    .current_live               (tag_live[!prepare_bank]),
    .current_epoch              (tag_epoch_q[!prepare_bank]),
    .engine_result              (engine_result),
    .engine_idle                (engine_idle),
    .engine_abort               (engine_abort),
    .issue_valid                (issue_valid)
);

bind tbs_keystream_bank tbs_keystream_bank_checker u_keystream_bank_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .restart       (restart),
    .clear         (clear),
    .active        (active_q),
    .slot_state    (slot_state_q),
    .request       (request),
    .grant         (grant),
    .issue_slot    (issue_slot_q),
    .result_valid  (result_valid),
    .result_slot   (result_slot),
    .read_available(read_available),
    .read_count    (read_count)
);
