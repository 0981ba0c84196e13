// Assertions for tbs_keystream: the take handshake, stream hand-over, served set, known outputs and the engine
module tbs_keystream_checker
  import tbs_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  livecorr_keystream_start,
    input logic [  KS_POS_W-1:0]                 livecorr_keystream_position,
    input logic                                  livecorr_keystream_epoch,
    input logic [           2:0]                 livecorr_keystream_take,
    input logic                                  control_scramble_load,
    input logic                                  next_epoch,
    input logic                                  force_epoch,
    input logic [KS_BLOCK_W-1:0]                 next_key,
    input logic [KS_BLOCK_W-1:0]                 next_counter,
    input logic                                  announce_valid,
    input logic [           2:0]                 keystream_livecorr_count,
    input logic [           3:0]                 keystream_livecorr_chips,
    input logic                                  keystream_control_ready,
    input logic                                  keystream_control_late,
    input logic                                  pulse_taken,
    input logic [           1:0]                 taken_bank,
    input logic                                  pulse_late,
    input logic [           1:0]                 current_bank,
    input logic [           2:0]                 bank_restart,
    input logic [           2:0]                 bank_clear,
    input logic [           2:0]                 bank_protect,
    input logic [           2:0][KS_BLOCK_W-1:0] bank_restart_block,
    input logic [           2:0][KS_BLOCK_W-1:0] bank_restart_key,
    input logic [           2:0][  KS_POS_W-1:0] bank_restart_position,
    input logic                                  engine_result,
    input logic                                  engine_idle,
    input logic                                  engine_abort,
    input logic                                  issue_valid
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
      {
        livecorr_keystream_start,
        livecorr_keystream_take,
        control_scramble_load,
        force_epoch,
        announce_valid
      }
  ))
  else $error("tbs_keystream: unknown start, take, load, epoch in force or slot start");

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

  // A claimed or kept stream is never restarted or emptied before its start
  localparam int unsigned BANKS = 3;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_protected
    protected_kept_a :
    assert property (@(posedge clk) disable iff (!armed)
        bank_protect[bank] |-> !bank_restart[bank] && !bank_clear[bank])
    else $error("tbs_keystream: claimed or kept stream of bank %0d dropped before its start", bank);
  end

  // Control gives a commit that starts a hold the epoch that is not in force
  load_epoch_apart_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_scramble_load |-> next_epoch != force_epoch)
  else $error("tbs_keystream: a load names the epoch of the set in force");

  // Served set
  // A slot takes the set in force at its decision, and that set is the last one of its epoch
  // that came into force. Every stream is recorded with the key and counter it restarted under,
  // and a start that is not late must be served by a stream of exactly that set.
  typedef struct packed {
    logic [KS_BLOCK_W-1:0] key;
    logic [KS_BLOCK_W-1:0] counter;
  } set_t;

  set_t [1:0] force_set_q;
  set_t [1:0] force_set_now;
  set_t [BANKS-1:0] bank_set_q;
  set_t [BANKS-1:0] bank_restart_set;
  set_t current_set_q;
  set_t served_set;

  for (genvar epoch = 0; epoch < 2; epoch++) begin : g_force_set
    assign force_set_now[epoch] = (force_epoch == 1'(epoch) && next_epoch == 1'(epoch)) ?
        '{key: next_key, counter: next_counter}
        : force_set_q[epoch];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        force_set_q[epoch] <= '0;
      end else begin
        force_set_q[epoch] <= force_set_now[epoch];
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_set
    assign bank_restart_set[bank] = '{
            key: bank_restart_key[bank],
            counter:
            bank_restart_block[bank]
            -
            KS_BLOCK_W
            '(
            bank_restart_position[bank][KS_POS_W-1:KS_BIT_W]
            )
        };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_set_q[bank] <= '0;
      end else if (bank_restart[bank]) begin
        bank_set_q[bank] <= bank_restart_set[bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_set_q <= '0;
    end else if (pulse_taken) begin
      current_set_q <= bank_set_q[taken_bank];
    end else if (pulse_late) begin
      current_set_q <= bank_restart_set[current_bank];
    end
  end

  assign served_set = pulse_taken ? bank_set_q[taken_bank] : current_set_q;

  served_set_a :
  assert property (@(posedge clk) disable iff (!armed)
      livecorr_keystream_start && !pulse_late |->
      served_set == force_set_now[livecorr_keystream_epoch])
  else
    $error(
        "tbs_keystream: start at position %0d epoch %0d served by a stream of another set",
        livecorr_keystream_position,
        livecorr_keystream_epoch
    );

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
