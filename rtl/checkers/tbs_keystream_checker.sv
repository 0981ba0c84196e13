// Assertions for tbs_keystream: the take handshake, known outputs and the engine's use
module tbs_keystream_checker
  import tbs_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       livecorr_keystream_start,
    input logic [2:0] livecorr_keystream_take,
    input logic [2:0] keystream_livecorr_count,
    input logic [3:0] keystream_livecorr_chips,
    input logic       keystream_control_ready,
    input logic       engine_result,
    input logic       engine_idle,
    input logic       engine_abort,
    input logic       issue_valid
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
      {livecorr_keystream_start, livecorr_keystream_take}
  ))
  else $error("tbs_keystream: unknown start or take");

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
