// Assertions for the scrambled-capture pattern of tbs_resampler: kinds, lengths and positions
module tbs_resampler_pattern_checker
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
(
    // Configurations and events come whole, and the checker reads only a few of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                clk,
    input logic                                rst_n,
    input capture_cfg_t                        control_capture_cfg,
    input logic                                control_scramble_load,
    input capture_start_t                      resampler_control_start,
    input capture_mark_t                       resampler_control_dropped,
    input chip_t            [             1:0] resampler_accumulator_chip,
    input logic             [             1:0] resampler_accumulator_valid,
    input logic             [             1:0] resampler_livecorr_valid,
    input scrambled_start_t                    resampler_livecorr_start,
    input capture_kind_e                       resampler_control_next_kind,
    input logic             [RUN_PERIOD_W-1:0] resampler_control_run_period,
    input keystream_next_t                     resampler_keystream_next,
    input track_chip_t      [  CHIP_LANES-1:0] resampler_tracking_chip,
    input numbered_chip_t   [  CHIP_LANES-1:0] numberer_lanes,
    input logic                                numberer_end_wanted,
    input logic             [    PERIOD_W-1:0] numberer_periods_last,
    input logic                                numberer_run_start,
    input logic                                numberer_slot_next,
    input logic                                numberer_step,
    input logic             [RUN_PERIOD_W-1:0] pattern_upcoming
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int unsigned STABLE_CYCLES = 8;

  scramble_cfg_t scramble;
  logic [PERIOD_W-1:0] span_last;
  logic [PERIOD_W-1:0] span_last_q;
  logic [PERIOD_W-1:0] span_decided_q;
  logic [PERIOD_W-1:0] capture_last_q;
  logic [PERIOD_W-1:0] capture_last;
  logic [PERIOD_W-1:0] lane_capture_last[CHIP_LANES];
  logic [STABLE_CYCLES-1:0] changed_q;
  scramble_cfg_t scramble_q;
  logic pattern_stable;
  logic [15:0] live_starts_q;
  logic [15:0] live_firsts_q;
  logic [1:0] live_firsts;
  logic [127:0] position_product;
  logic [127:0] period_product;

  assign scramble  = control_capture_cfg.scramble;
  assign span_last = scramble.burst_periods + PERIOD_W'(scramble.guard_periods) - 1'b1;

  // The pattern fields in force have not moved for a few cycles, and no run has just started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scramble_q <= '0;
      changed_q  <= '1;
    end else begin
      scramble_q <= scramble;
      changed_q  <= {changed_q[STABLE_CYCLES-2:0], (scramble != scramble_q) || numberer_run_start};
    end
  end

  assign pattern_stable = (changed_q == '0) && (scramble == scramble_q);

  // Last period index of the scrambled capture that each lane carries, from its start lane. A
  // start is decided under the set that stood at the port two cycles before its bin-0 chip, and
  // a lane ahead of a start in the same beat still belongs to the capture before it.
  always_comb begin
    capture_last = capture_last_q;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      if (numberer_lanes[lane].valid && numberer_lanes[lane].chip.capture_start) begin
        capture_last = span_decided_q;
      end
      lane_capture_last[lane] = capture_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_last_q <= '0;
      span_last_q <= '0;
      span_decided_q <= '0;
    end else begin
      capture_last_q <= capture_last;
      span_last_q <= span_last;
      span_decided_q <= span_last_q;
    end
  end

  // Kinds on the chip pair
  for (genvar lane = 0; lane < 2; lane++) begin : g_pair
    no_scrambled_accumulated_a :
    assert property (@(posedge clk) disable iff (!armed)
        resampler_accumulator_valid[lane] |-> !resampler_accumulator_chip[lane].scrambled)
    else $error("tbs_resampler: chip %0d of a scrambled capture offered to the accumulator", lane);

    live_only_scrambled_a :
    assert property (@(posedge clk) disable iff (!armed)
        resampler_livecorr_valid[lane] |-> resampler_accumulator_chip[lane].scrambled)
    else
      $error("tbs_resampler: chip %0d of a periodic capture offered to the live correlator", lane);

    live_chip_known_a :
    assert property (@(posedge clk) disable iff (!armed)
        resampler_livecorr_valid[lane] |-> !$isunknown(
        resampler_accumulator_chip[lane]
    ))
    else $error("tbs_resampler: unknown live chip %0d while valid", lane);
  end

  live_valid_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      resampler_livecorr_valid
  ) && !$isunknown(
      resampler_livecorr_start.valid
  ))
  else $error("tbs_resampler: unknown live valid");

  live_start_known_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_livecorr_start.valid |-> !$isunknown(
      resampler_livecorr_start
  ))
  else $error("tbs_resampler: unknown payload of a live start");

  live_pair_ordered_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_livecorr_valid[1] && !resampler_livecorr_valid[0] |->
      resampler_accumulator_valid[0] && resampler_accumulator_chip[1].capture_start)
  else $error("tbs_resampler: live chip 1 alone without a capture starting on it");

  pattern_outputs_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {resampler_control_next_kind, resampler_control_run_period, resampler_keystream_next}
  ))
  else $error("tbs_resampler: unknown run period, next kind or keystream position");

  for (genvar lane = 0; lane < CHIP_LANES; lane++) begin : g_lane
    no_context_scrambled_a :
    assert property (@(posedge clk) disable iff (!armed)
        numberer_lanes[lane].valid && numberer_lanes[lane].chip.no_context |->
        numberer_lanes[lane].chip.scrambled && numberer_lanes[lane].keep)
    else $error("tbs_resampler: lane %0d has no context outside a scrambled capture", lane);

    // Lengths by kind: a scrambled capture lasts P_S + G periods, a periodic one P, or less at
    // a slot, unless control asked it to end
    scrambled_length_a :
    assert property (@(posedge clk) disable iff (!armed)
        numberer_lanes[lane].valid && numberer_lanes[lane].chip.capture_end &&
        numberer_lanes[lane].chip.scrambled && !numberer_end_wanted && pattern_stable |->
        numberer_lanes[lane].period == lane_capture_last[lane])
    else
      $error(
          "tbs_resampler: scrambled capture ended after period %0d, not %0d",
          numberer_lanes[lane].period,
          lane_capture_last[lane]
      );

    periodic_length_a :
    assert property (@(posedge clk) disable iff (!armed)
        numberer_lanes[lane].valid && numberer_lanes[lane].chip.capture_end &&
        !numberer_lanes[lane].chip.scrambled && !numberer_end_wanted |->
        numberer_lanes[lane].period == numberer_periods_last ||
        (numberer_lanes[lane].period < numberer_periods_last && numberer_slot_next &&
         !numberer_run_start))
    else
      $error(
          "tbs_resampler: periodic capture ended after period %0d of %0d with no slot next",
          numberer_lanes[lane].period,
          numberer_periods_last
      );

    scrambled_start_announced_a :
    assert property (@(posedge clk) disable iff (!armed)
        numberer_lanes[lane].valid && numberer_lanes[lane].chip.capture_start &&
        numberer_lanes[lane].chip.scrambled && !numberer_run_start |->
        resampler_control_next_kind == KIND_SCRAMBLED)
    else $error("tbs_resampler: scrambled capture started while the next kind read periodic");
  end

  // Positions: slot m of the anchor starts at run period anchor + m T and keystream chip
  // m P_S N, so position x T = (run period - anchor) x P_S N
  assign position_product = 128'(resampler_livecorr_start.position) *
      128'(scramble.pattern_periods);
  assign period_product = 128'(resampler_control_run_period - scramble.anchor) *
      128'(scramble.burst_chips);

  live_position_on_slot_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_livecorr_start.valid && pattern_stable && scramble.burst_chips != '0 |->
      resampler_control_run_period >= scramble.anchor && position_product == period_product &&
      (resampler_livecorr_start.position % 64'(scramble.burst_chips)) == '0)
  else
    $error(
        "tbs_resampler: live start at run period %0d with position %0d, anchor %0d",
        resampler_control_run_period,
        resampler_livecorr_start.position,
        scramble.anchor
    );

  live_start_fields_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_livecorr_start.valid && pattern_stable |->
      resampler_livecorr_start.burst_chips == scramble.burst_chips &&
      resampler_livecorr_start.window_start == scramble.window_start)
  else $error("tbs_resampler: live start fields differ from the pattern in force");

  control_start_position_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_start.valid |->
      (resampler_control_start.kind == KIND_SCRAMBLED) == resampler_livecorr_start.valid &&
      (resampler_control_start.kind == KIND_PERIODIC ||
       (resampler_control_start.position == resampler_livecorr_start.position &&
        resampler_control_start.epoch == resampler_livecorr_start.epoch)))
  else
    $error("tbs_resampler: control start kind, position or epoch differs from the live start");

  dropped_or_started_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_livecorr_start.valid |->
      resampler_livecorr_start.no_context == resampler_control_dropped.valid &&
      resampler_livecorr_start.no_context != resampler_control_start.valid)
  else $error("tbs_resampler: live start neither started nor dropped at control");

  // The upcoming run period steps by one at every step, even two cycles running
  upcoming_steps_a :
  assert property (@(posedge clk) disable iff (!armed)
      numberer_step && !numberer_run_start |=> pattern_upcoming == $past(
      pattern_upcoming
  ) + 1'b1)
  else $error("tbs_resampler: upcoming run period did not step by one");

  // Every live capture start is announced before its first chip leaves
  always_comb begin
    live_firsts = '0;
    for (int lane = 0; lane < 2; lane++) begin
      live_firsts = live_firsts + 2'(resampler_livecorr_valid[lane] &&
                                     resampler_accumulator_chip[lane].capture_start);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_starts_q <= '0;
      live_firsts_q <= '0;
    end else begin
      live_starts_q <= live_starts_q + 16'(resampler_livecorr_start.valid);
      live_firsts_q <= live_firsts_q + 16'(live_firsts);
    end
  end

  live_start_ahead_a :
  assert property (@(posedge clk) disable iff (!armed)
      live_firsts_q + 16'(live_firsts) <= live_starts_q)
  else $error("tbs_resampler: a live capture's first chip left before its start");

endmodule
