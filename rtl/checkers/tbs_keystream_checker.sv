// Assertions for tbs_keystream: the take handshake, stream hand-over, known outputs and the engine
module tbs_keystream_checker
  import tbs_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                livecorr_keystream_start,
    input logic [KS_POS_W-1:0] livecorr_keystream_position,
    input logic                livecorr_keystream_epoch,
    input logic [         2:0] livecorr_keystream_take,
    input logic                control_scramble_load,
    input logic                next_epoch,
    input logic                announce_valid,
    input logic [         2:0] keystream_livecorr_count,
    input logic [         3:0] keystream_livecorr_chips,
    input logic                keystream_control_ready,
    input logic                keystream_control_late,
    input logic                claim,
    input logic                claim_live,
    input logic                pulse_prepared,
    input logic                prepare_bank,
    input logic [KS_POS_W-1:0] prepared_position,
    input logic                prepared_epoch,
    input logic                current_live,
    input logic                current_epoch,
    input logic                engine_result,
    input logic                engine_idle,
    input logic                engine_abort,
    input logic                issue_valid
);

  // Checks begin at the first reset
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic armed;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  // Known outputs
  known_outputs_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {keystream_livecorr_count, keystream_livecorr_chips, keystream_control_ready}
  ))
  else $error("tbs_keystream: unknown value on an output");

  known_inputs_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {livecorr_keystream_start, livecorr_keystream_take, control_scramble_load, announce_valid}
  ))
  else $error("tbs_keystream: unknown start, take, load or slot start");

  known_start_a :
  assert property (@(posedge clk) disable iff (!armed) livecorr_keystream_start |-> !$isunknown(
      {livecorr_keystream_position, livecorr_keystream_epoch}
  ))
  else $error("tbs_keystream: start with an unknown position or epoch");

  known_late_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(keystream_control_late))
  else $error("tbs_keystream: unknown late status");

  // Stream hand-over
  // Under the specified conditions every start finds its stream prepared or running on, so a
  // late start is a fault upstream. A test that provokes one on purpose sets the plusarg.
  logic late_allowed;

  initial late_allowed = $test$plusargs("keystream_late_allowed");

  start_not_late_a :
  assert property (@(posedge clk) disable iff (!armed || late_allowed) !keystream_control_late)
  else
    $error(
        "tbs_keystream: late start, position %0d epoch %0d was neither prepared nor running on",
        $past(
            livecorr_keystream_position
        ),
        $past(
            livecorr_keystream_epoch
        )
    );

  late_after_start_a :
  assert property (@(posedge clk) disable iff (!armed) keystream_control_late |-> $past(
      livecorr_keystream_start
  ))
  else $error("tbs_keystream: late status without a start");

  // A claimed stream stays in the prepared bank until its start
  claim_kept_a :
  assert property (@(posedge clk) disable iff (!armed)
      claim && claim_live && !pulse_prepared |=> claim && $stable(
      {prepare_bank, prepared_position, prepared_epoch}
  ))
  else $error("tbs_keystream: a claimed stream was dropped before its start");

  // A load names the pending set, whose epoch is never that of the running stream. A second
  // commit in one hold keeps the pending epoch, so the epoch need not change at every load.
  load_epoch_apart_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_scramble_load && current_live |-> next_epoch != current_epoch)
  else $error("tbs_keystream: a load names the epoch of the running stream");

  // Take handshake
  count_range_a :
  assert property (@(posedge clk) disable iff (!armed) keystream_livecorr_count <= 3'(
      KS_CHIPS_PER_CYCLE))
  else $error("tbs_keystream: more than %0d chips offered", KS_CHIPS_PER_CYCLE);

  take_within_count_a :
  assert property (@(posedge clk) disable iff (!armed)
      livecorr_keystream_take <= keystream_livecorr_count)
  else
    $error(
        "tbs_keystream: %0d chips taken of %0d offered",
        $sampled(
            livecorr_keystream_take
        ),
        $sampled(
            keystream_livecorr_count
        )
    );

  // Chips that were offered and not taken stay offered until a start
  untaken_chips_kept_a :
  assert property (@(posedge clk) disable iff (!armed)
      !livecorr_keystream_start && livecorr_keystream_take < keystream_livecorr_count
      |=> keystream_livecorr_count >= $past(
      keystream_livecorr_count - livecorr_keystream_take
  ))
  else $error("tbs_keystream: offered chips were lost without a take");

  // Chip lines past the count are zero
  idle_chip_lines_a :
  assert property (@(posedge clk) disable iff (!armed)
      (keystream_livecorr_chips >> keystream_livecorr_count) == '0)
  else $error("tbs_keystream: chip line set beyond the count");

  // Every block takes exactly eleven cycles, unless its bank restarts or empties meanwhile
  localparam int unsigned BLOCK_CYCLES = 11;

  engine_latency_a :
  assert property (@(posedge clk) disable iff (!armed)
      issue_valid ##1 (!engine_abort && !issue_valid) [* BLOCK_CYCLES - 1] |=> engine_result)
  else $error("tbs_keystream: a block did not finish %0d cycles after its issue", BLOCK_CYCLES);

  logic [BLOCK_CYCLES-1:0] issue_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_history_q <= '0;
    end else begin
      issue_history_q <= {issue_history_q[BLOCK_CYCLES-2:0], issue_valid};
    end
  end

  engine_result_a :
  assert property (@(posedge clk) disable iff (!armed)
      engine_result |-> issue_history_q[BLOCK_CYCLES-1] && !engine_idle)
  else $error("tbs_keystream: a block finished without an issue %0d cycles before", BLOCK_CYCLES);

endmodule
