// Run period count and scrambled-capture pattern of the numberer
//
// The run period restarts at every run start and steps at every later bin-0 chip. Two slot
// trackers follow the pattern: one on the set in force, which tells the numberer whether the
// next period starts a slot or lies in a slot's span, and one on the set that the next
// scrambled capture will use, which gives the keystream the position of the next slot. All
// flags describe the upcoming period and are registered, because bin-0 chips are at least
// five cycles apart.
module tbs_resampler_pattern
  import tbs_pkg::*;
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

  // Set in force
  pattern_key_t force_key;
  pattern_key_t force_key_q;
  logic force_restart;
  logic [RUN_PERIOD_W-1:0] force_slot;
  logic [KS_POS_W-1:0] force_position;
  logic [RUN_PERIOD_W-1:0] force_previous;
  logic force_previous_valid;
  logic force_behind;
  logic [SPAN_W-1:0] span_q;
  logic [RUN_PERIOD_W-1:0] since_previous;
  logic in_previous_span;

  // Flags of the upcoming and current periods
  logic slot_q;
  logic wait_q;
  logic span_now_q;
  logic first_slot_q;
  logic [PERIOD_W-1:0] span_last_q;

  // Set of the next scrambled capture
  logic next_load_q;
  logic next_restart;
  // The next slot's run period is only needed inside the tracker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RUN_PERIOD_W-1:0] next_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KS_POS_W-1:0] next_position;
  logic next_behind;
  logic next_settled_q;
  keystream_next_t keystream_q[KEYSTREAM_DELAY];

  // Run period
  // A step in the run-start beat itself is a bin 0 after chip 0, so the beat ends in period 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_period_q <= '0;
      upcoming_q   <= RUN_PERIOD_W'(1);
    end else if (numberer_pattern_run_start) begin
      run_period_q <= numberer_pattern_step ? RUN_PERIOD_W'(1) : '0;
      upcoming_q   <= numberer_pattern_step ? RUN_PERIOD_W'(2) : RUN_PERIOD_W'(1);
    end else if (numberer_pattern_step) begin
      run_period_q <= upcoming_q;
      upcoming_q   <= upcoming_q + 1'b1;
    end
  end

  // Slots of the set in force
  // A change of any pattern field starts the slots again from the anchor, as does a run start
  assign force_key = '{
          enable: control_scramble.enable,
          burst_periods: control_scramble.burst_periods,
          guard_periods: control_scramble.guard_periods,
          pattern_periods: control_scramble.pattern_periods,
          burst_chips: control_scramble.burst_chips,
          anchor: control_scramble.anchor
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_key_q <= '0;
    end else begin
      force_key_q <= force_key;
    end
  end

  assign force_restart = numberer_pattern_run_start || (force_key != force_key_q);

  tbs_resampler_slots u_force_slots (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pattern_enable      (control_scramble.enable),
      .pattern_anchor      (control_scramble.anchor),
      .pattern_periods     (control_scramble.pattern_periods),
      .pattern_burst_chips (control_scramble.burst_chips),
      .slots_restart       (force_restart),
      .slots_upcoming      (upcoming_q),
      .slots_slot          (force_slot),
      .slots_position      (force_position),
      .slots_previous      (force_previous),
      .slots_previous_valid(force_previous_valid),
      .slots_behind        (force_behind)
  );

  // Span of the slot behind the upcoming period
  assign since_previous = upcoming_q - force_previous;
  assign in_previous_span = force_previous_valid &&
      (since_previous[RUN_PERIOD_W-1:SPAN_W] == '0) && (since_previous[SPAN_W-1:0] < span_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_q <= '0;
      span_last_q <= '0;
      first_slot_q <= 1'b0;
    end else begin
      span_q <= SPAN_W'(control_scramble.burst_periods) + SPAN_W'(control_scramble.guard_periods);
      span_last_q <= control_scramble.burst_periods +
          PERIOD_W'(control_scramble.guard_periods) - 1'b1;
      first_slot_q <= control_scramble.enable && (control_scramble.anchor == '0);
    end
  end

  // Flags
  // While the slots catch up, or in the cycle of a restart, no slot and no span is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
      wait_q <= 1'b0;
    end else begin
      slot_q <= control_scramble.enable && !force_restart && !force_behind &&
          (force_slot == upcoming_q);
      wait_q <= control_scramble.enable && !force_restart && !force_behind && in_previous_span;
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_load_q <= 1'b0;
    end else begin
      next_load_q <= control_scramble_load;
    end
  end

  // The load's cycle and the one after both restart, so a set that lands a cycle late is taken
  assign next_restart = numberer_pattern_run_start || control_scramble_load || next_load_q;

  tbs_resampler_slots u_next_slots (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pattern_enable      (control_scramble_next.enable),
      .pattern_anchor      (control_scramble_next.anchor),
      .pattern_periods     (control_scramble_next.pattern_periods),
      .pattern_burst_chips (control_scramble_next.burst_chips),
      .slots_restart       (next_restart),
      .slots_upcoming      (upcoming_q),
      .slots_slot          (next_slot),
      .slots_position      (next_position),
      /* verilator lint_off PINCONNECTEMPTY */
      .slots_previous      (),
      .slots_previous_valid(),
      /* verilator lint_on PINCONNECTEMPTY */
      .slots_behind        (next_behind)
  );

  // A restart clears the position's valid until the slots have caught up. Stepping past a slot
  // later on moves the position while it stays valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_settled_q <= 1'b0;
    end else if (next_restart) begin
      next_settled_q <= 1'b0;
    end else if (!next_behind) begin
      next_settled_q <= 1'b1;
    end
  end

  // The position leaves two cycles late, so it still shows a starting slot's own position in
  // the cycle of resampler_livecorr_start and the one after, when the live correlator takes it.
  // A restart clears the whole delay line, so no old position shows after a load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < KEYSTREAM_DELAY; stage++) begin
        keystream_q[stage] <= '0;
      end
    end else begin
      keystream_q[0].valid <= control_scramble_next.enable && !next_restart &&
          (next_settled_q || !next_behind);
      keystream_q[0].position <= next_position;
      for (int stage = 1; stage < KEYSTREAM_DELAY; stage++) begin
        keystream_q[stage] <= keystream_q[stage-1];
        if (next_restart) begin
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
  assign pattern_numberer_position = force_position;
  assign pattern_numberer_span_last = span_last_q;
  assign pattern_numberer_period_low = run_period_q[RUN_PERIOD_LOW_W-1:0];
  assign resampler_control_run_period = run_period_q;
  assign resampler_control_next_kind = (numberer_pattern_armed ? slot_q : first_slot_q) ?
      KIND_SCRAMBLED : KIND_PERIODIC;
  assign resampler_keystream_next = keystream_q[KEYSTREAM_DELAY-1];

endmodule
