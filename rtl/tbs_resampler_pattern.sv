// Run period count and scrambled-capture pattern of the numberer
//
// The run period restarts at every run start and steps at every later bin-0 chip. Two slot
// trackers follow the pattern: one on the set in force, which tells the numberer whether the
// next period starts a slot or lies in a slot's span, and one on the set that the next
// scrambled capture will use, which gives the keystream the position of the next slot. All
// flags describe the upcoming period and are registered, because bin-0 chips are at least
// five cycles apart except at the alignment, which comes before captures are enabled.
module tbs_resampler_pattern
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Only the pattern fields of either set are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scramble_cfg_t                          control_scramble,
    input  scramble_cfg_t                          control_scramble_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   control_scramble_load,
    input  logic                                   numberer_pattern_run_start,
    input  logic                                   numberer_pattern_step,
    input  logic                                   numberer_pattern_armed,
    output logic                                   pattern_numberer_slot,
    output logic                                   pattern_numberer_wait,
    output logic                                   pattern_numberer_span,
    output logic                                   pattern_numberer_first_slot,
    output logic            [        KS_POS_W-1:0] pattern_numberer_position,
    output logic            [        PERIOD_W-1:0] pattern_numberer_span_last,
    output logic            [RUN_PERIOD_LOW_W-1:0] pattern_numberer_period_low,
    output logic            [    RUN_PERIOD_W-1:0] resampler_control_run_period,
    output capture_kind_e                          resampler_control_next_kind,
    output keystream_next_t                        resampler_keystream_next
);

  localparam int unsigned SPAN_W = PERIOD_W + 1;
  localparam int unsigned KEYSTREAM_DELAY = 2;
  localparam int unsigned UPCOMING_LOW_W = 8;
  localparam int unsigned UPCOMING_HIGH_W = RUN_PERIOD_W - UPCOMING_LOW_W;

  typedef struct packed {
    logic enable;
    logic [PERIOD_W-1:0] burst_periods;
    logic [GUARD_W-1:0] guard_periods;
    logic [PATTERN_PERIOD_W-1:0] pattern_periods;
    logic [BURST_CHIPS_W-1:0] burst_chips;
    logic [RUN_PERIOD_W-1:0] anchor;
  } pattern_key_t;

  // Run period
  logic [RUN_PERIOD_W-1:0] run_period_q;
  logic [RUN_PERIOD_W-1:0] upcoming_q;
  logic [UPCOMING_HIGH_W-1:0] upcoming_high_next_q;

  // Set in force
  pattern_key_t force_key_q;
  logic force_change_q;
  logic handover;
  logic force_restart;
  // The tracker's own sum of the position's high half is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  slot_state_t force_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic force_behind;
  logic [RUN_PERIOD_W-1:0] source_slot;
  logic [RUN_PERIOD_W-1:0] source_previous;
  logic source_previous_valid;
  logic source_behind;
  logic [SPAN_W-1:0] span_q;
  logic [RUN_PERIOD_W-1:0] since_previous;
  logic in_previous_span;

  // Flags of the upcoming and current periods
  logic slot_q;
  logic wait_q;
  logic span_now_q;
  logic first_slot_q;
  logic first_slot_next_q;
  logic [PERIOD_W-1:0] span_last_q;

  // Set of the next scrambled capture
  pattern_key_t next_key_q;
  logic next_change_q;
  logic next_idle;
  logic next_idle_q;
  logic next_drop;
  logic next_restart;
  slot_state_t next_state;
  logic next_behind;
  logic next_settled_q;
  keystream_next_t keystream_q[KEYSTREAM_DELAY];

  // The key leaves out the window, the statistics and the counter
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pattern_key_t key_of(input scramble_cfg_t scramble);
    key_of.enable = scramble.enable;
    key_of.burst_periods = scramble.burst_periods;
    key_of.guard_periods = scramble.guard_periods;
    key_of.pattern_periods = scramble.pattern_periods;
    key_of.burst_chips = scramble.burst_chips;
    key_of.anchor = scramble.anchor;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Run period
  // A step in the run-start beat itself is a bin 0 after chip 0, so the beat ends in period 1.
  // The upcoming period's high bits take their sum from a register, which is always ready
  // because they move only once in 256 steps. An alignment can bring two steps a cycle apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_period_q <= '0;
      upcoming_q   <= RUN_PERIOD_W'(1);
    end else if (numberer_pattern_run_start) begin
      run_period_q <= numberer_pattern_step ? RUN_PERIOD_W'(1) : '0;
      upcoming_q   <= numberer_pattern_step ? RUN_PERIOD_W'(2) : RUN_PERIOD_W'(1);
    end else if (numberer_pattern_step) begin
      run_period_q <= upcoming_q;
      upcoming_q[UPCOMING_LOW_W-1:0] <= upcoming_q[UPCOMING_LOW_W-1:0] + 1'b1;
      if (&upcoming_q[UPCOMING_LOW_W-1:0]) begin
        upcoming_q[RUN_PERIOD_W-1:UPCOMING_LOW_W] <= upcoming_high_next_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upcoming_high_next_q <= UPCOMING_HIGH_W'(1);
    end else begin
      upcoming_high_next_q <= upcoming_q[RUN_PERIOD_W-1:UPCOMING_LOW_W] + 1'b1;
    end
  end

  // Slots of the set in force
  // The pattern fields of both sets are registered first, because they come from control's
  // registers and feed the trackers' adders. A change of any of them starts the slots again from
  // the anchor, as does a run start. When the new set is the one that the keystream's tracker
  // already follows, as at the end of the scrambler hold, we take that tracker's state instead,
  // and the flags of the same cycle are formed from it. A slot just after the hold then starts
  // with no catch-up gap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_key_q <= '0;
      force_change_q <= 1'b0;
      next_key_q <= '0;
      next_change_q <= 1'b0;
    end else begin
      force_key_q <= key_of(control_scramble);
      force_change_q <= key_of(control_scramble) != force_key_q;
      next_key_q <= key_of(control_scramble_next);
      next_change_q <= key_of(control_scramble_next) != next_key_q;
    end
  end

  assign handover = force_change_q && (force_key_q == next_key_q) && next_settled_q &&
      !next_restart;
  assign force_restart = numberer_pattern_run_start || (force_change_q && !handover);

  tbs_resampler_slots u_force_slots (
      .clk                (clk),
      .rst_n              (rst_n),
      .pattern_enable     (force_key_q.enable),
      .pattern_anchor     (force_key_q.anchor),
      .pattern_periods    (force_key_q.pattern_periods),
      .pattern_burst_chips(force_key_q.burst_chips),
      .slots_restart      (force_restart),
      .slots_load         (handover),
      .slots_load_state   (next_state),
      .slots_upcoming     (upcoming_q),
      .slots_state        (force_state),
      .slots_behind       (force_behind)
  );

  assign source_slot = handover ? next_state.slot : force_state.slot;
  assign source_previous = handover ? next_state.previous : force_state.previous;
  assign source_previous_valid = handover ? next_state.previous_valid : force_state.previous_valid;
  assign source_behind = handover ? next_behind : force_behind;

  // Span of the slot behind the upcoming period
  assign since_previous = upcoming_q - source_previous;
  assign in_previous_span = source_previous_valid &&
      (since_previous[RUN_PERIOD_W-1:SPAN_W] == '0) && (since_previous[SPAN_W-1:0] < span_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_q <= '0;
      span_last_q <= '0;
      first_slot_q <= 1'b0;
      first_slot_next_q <= 1'b0;
    end else begin
      span_q <= SPAN_W'(control_scramble.burst_periods) + SPAN_W'(control_scramble.guard_periods);
      span_last_q <= force_key_q.burst_periods + PERIOD_W'(force_key_q.guard_periods) - 1'b1;
      first_slot_q <= control_scramble.enable && (control_scramble.anchor == '0);
      first_slot_next_q <= control_scramble_next.enable && (control_scramble_next.anchor == '0);
    end
  end

  // Flags
  // While the slots catch up, or in the cycle of a restart, no slot and no span is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
      wait_q <= 1'b0;
    end else begin
      slot_q <= force_key_q.enable && !force_restart && !source_behind &&
          (source_slot == upcoming_q);
      wait_q <= force_key_q.enable && !force_restart && !source_behind && in_previous_span;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_now_q <= 1'b0;
    end else if (numberer_pattern_run_start) begin
      span_now_q <= !numberer_pattern_step && first_slot_q;
    end else if (numberer_pattern_step) begin
      span_now_q <= slot_q || wait_q;
    end
  end

  // Slots of the next scrambled capture's set, for the keystream
  // Only a change of the pattern fields restarts this tracker. A load that changes the key, the
  // counter or the statistics keeps the anchor and so the slot count m, and a restart would have
  // to catch up one slot a cycle over the whole run, far beyond the 40 cycles the keystream has.
  // While no run is armed we hold the tracker at the anchor with position 0, which is the first
  // slot of any run that starts now, and show it as valid so that the keystream can prepare it
  // before the start. The run-start beat then needs no restart of its own, and the position
  // stays valid across it. A run-start beat never finds a run armed, because control opens a run
  // only after the last run's beat was reported.
  assign next_idle = !numberer_pattern_armed;
  assign next_drop = control_scramble_load || next_change_q;
  assign next_restart = next_idle || next_change_q;

  tbs_resampler_slots u_next_slots (
      .clk                (clk),
      .rst_n              (rst_n),
      .pattern_enable     (next_key_q.enable),
      .pattern_anchor     (next_key_q.anchor),
      .pattern_periods    (next_key_q.pattern_periods),
      .pattern_burst_chips(next_key_q.burst_chips),
      .slots_restart      (next_restart),
      .slots_load         (1'b0),
      .slots_load_state   ('0),
      .slots_upcoming     (upcoming_q),
      .slots_state        (next_state),
      .slots_behind       (next_behind)
  );

  // A load clears the position's valid until the slots have caught up. Stepping past a slot later
  // on moves the position while it stays valid, and so does the step past a slot at run period 0
  // or 1 just after the run start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_settled_q <= 1'b0;
      next_idle_q <= 1'b0;
    end else begin
      next_idle_q <= next_idle;
      if (next_drop) begin
        next_settled_q <= 1'b0;
      end else if (next_idle || !next_behind) begin
        next_settled_q <= 1'b1;
      end
    end
  end

  // The position leaves two cycles late, so it still shows a starting slot's own position in
  // the cycle of resampler_livecorr_start and the one after, when the live correlator takes it.
  // A load clears the whole delay line, so no old position shows after it. The first idle cycle
  // after a run still holds that run's slot, so it is not shown.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < KEYSTREAM_DELAY; stage++) begin
        keystream_q[stage] <= '0;
      end
    end else begin
      keystream_q[0].valid <= next_key_q.enable && !next_drop &&
          (next_idle ? next_idle_q : (next_settled_q || !next_behind));
      keystream_q[0].position <= next_state.position;
      for (int stage = 1; stage < KEYSTREAM_DELAY; stage++) begin
        keystream_q[stage] <= keystream_q[stage-1];
        if (next_drop) begin
          keystream_q[stage].valid <= 1'b0;
        end
      end
    end
  end

  // Outputs
  assign pattern_numberer_slot = slot_q;
  assign pattern_numberer_wait = wait_q;
  assign pattern_numberer_span = span_now_q;
  assign pattern_numberer_first_slot = first_slot_q;
  assign pattern_numberer_position = force_state.position;
  assign pattern_numberer_span_last = span_last_q;
  assign pattern_numberer_period_low = run_period_q[RUN_PERIOD_LOW_W-1:0];
  assign resampler_control_run_period = run_period_q;
  // A run always loads the committed set, so before the run the kind of its first capture
  // comes from control_scramble_next, as does the position shown to the keystream
  assign resampler_control_next_kind = (numberer_pattern_armed ? slot_q : first_slot_next_q) ?
      KIND_SCRAMBLED : KIND_PERIODIC;
  assign resampler_keystream_next = keystream_q[KEYSTREAM_DELAY-1];

endmodule
