// Checker bind for the code generator
bind tbs_codegen tbs_codegen_checker #(
    .ENGINES     (4),
    .BANKS       (2),
    .BUFFER_CHIPS(64)
) u_codegen_checker (
    .clk(clk),
    .rst_n(rst_n),
    .engine_restart(codegen_engine_restart),
    .engine_take(codegen_engine_take),
    .engine_chip(engine_codegen_chip),
    .engine_valid(engine_codegen_valid),
    .engine_request(engine_codegen_fetch_request),
    .engine_grant(codegen_engine_fetch_grant),
    .engine_bank_request(engine_bank_request),
    .engine_filled({
      g_engine[3].u_engine.filled_q,
      g_engine[2].u_engine.filled_q,
      g_engine[1].u_engine.filled_q,
      g_engine[0].u_engine.filled_q
    }),
    .engine_room({
      g_engine[3].u_engine.room_q,
      g_engine[2].u_engine.room_q,
      g_engine[1].u_engine.room_q,
      g_engine[0].u_engine.room_q
    }),
    .control_codegen_mem_read(control_codegen_mem_read),
    .control_pending_q(control_pending_q),
    .control_grant(control_grant),
    .control_bank_pending(control_bank_pending),
    .control_bank_grant(control_bank_grant),
    .bank_read_enable(bank_read_enable),
    .codegen_control_mem_rvalid(codegen_control_mem_rvalid)
);
