// Chip numberer and capture boundaries of the resampler
//
// Every chip of a run gets its bin, counting from the run's start bin modulo N. Captures begin
// on a bin-0 chip while control enables them, and end on the bin N-1 chip of their last period,
// which is the P-th, the one before a scrambled slot or the one in which control asked to end.
// A capture that starts at a slot is scrambled, lasts P_S + G periods and runs with or without
// a context. We also mark each chip's slip unit and bank for the elastic buffer, raise the
// capture events for control and the live correlator, and copy every chip of the run to
// tracking with its code phase, capture and run period.
module tbs_resampler_numberer
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only P, the epoch and the window of scrambled captures are taken from the capture
    // configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input capture_cfg_t control_capture_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic control_resampler_capture_enable,
    input logic control_resampler_run_open,
    input logic control_resampler_end_request,
    input logic control_resampler_abort,
    input logic [TAG_W-1:0] control_resampler_tag,
    input logic control_resampler_tag_valid,
    input logic farrow_numberer_valid,
    input logic farrow_numberer_valid_copy,
    // The bin delta is taken a cycle early from the next beat's fields
    /* verilator lint_off UNUSEDSIGNAL */
    input beat_info_t farrow_numberer_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input run_starts_t farrow_numberer_run_start,
    input logic [BIN_IDX_W-1:0] farrow_numberer_start_last_bin,
    input logic [BIN_IDX_W-1:0] farrow_numberer_start_distance,
    input farrow_chip_t [CHIP_LANES-1:0] farrow_numberer_chip,
    input logic [CHIP_LANES-1:0][CLAMP_COUNT_W-1:0] farrow_numberer_clamp,
    input logic farrow_numberer_next_align,
    input logic [BIN_IDX_W-1:0] farrow_numberer_next_delta,
    input logic [CODE_LEN_W-1:0] farrow_numberer_next_delta_wrap,
    input logic pattern_numberer_slot,
    input logic pattern_numberer_wait,
    input logic pattern_numberer_span,
    input logic pattern_numberer_first_slot,
    input logic [KS_POS_W-1:0] pattern_numberer_position,
    input logic [PERIOD_W-1:0] pattern_numberer_span_last,
    input logic [RUN_PERIOD_LOW_W-1:0] pattern_numberer_period_low,
    output logic numberer_pattern_run_start,
    output logic numberer_pattern_step,
    output logic numberer_pattern_armed,
    output numbered_chip_t [CHIP_LANES-1:0] numberer_elastic_chip,
    output track_chip_t [CHIP_LANES-1:0] resampler_tracking_chip,
    output capture_start_t resampler_control_start,
    output capture_end_t resampler_control_end,
    output capture_mark_t resampler_control_dropped,
    output capture_mark_t resampler_control_aborted,
    output capture_mark_t resampler_control_gap,
    output capture_clip_t resampler_control_clip,
    output scrambled_start_t resampler_livecorr_start,
    output logic resampler_control_run_started
);

  localparam int unsigned CLIP_SUM_W = CLIP_COUNT_W + 2;
  localparam int unsigned TIME_LOW_W = 16;
  localparam int unsigned TIME_HIGH_W = TIME_W - TIME_LOW_W;
  localparam int unsigned START_LOW_W = TIME_LOW_W + 2;
  localparam int unsigned TIME_CHUNK_W = 16;
  localparam int unsigned TIME_CHUNKS = TIME_HIGH_W / TIME_CHUNK_W;

  // Users of the run-start copies
  localparam int unsigned RUN_START_BIN = 0;
  localparam int unsigned RUN_START_LENGTH = 1;
  localparam int unsigned RUN_START_STATE = 2;
  localparam int unsigned RUN_START_OFFSET = 3;
  localparam logic [CLIP_SUM_W-1:0] CLIP_MAX = CLIP_SUM_W'({CLIP_COUNT_W{1'b1}});

  // Fields of the set that decides a start
  typedef struct packed {
    logic epoch;
    logic [PERIOD_W-1:0] periods;
    logic [BIN_IDX_W-1:0] window_start;
    logic [BURST_CHIPS_W-1:0] burst_chips;
  } decision_set_t;

  typedef enum logic [1:0] {
    CAPTURE_IDLE = 2'd0,
    CAPTURE_RUN  = 2'd1,
    CAPTURE_DROP = 2'd2
  } capture_state_e;

  // Numbering and capture state
  logic [CODE_LEN_W-1:0] code_length_q;
  logic [BIN_IDX_W-1:0] last_bin_q;
  logic [BIN_IDX_W-1:0] bin_q;
  capture_state_e state_q;
  capture_kind_e kind_q;
  logic no_context_q;
  logic [TAG_W-1:0] tag_q;
  logic [PERIOD_W-1:0] periods_done_q;
  logic [PERIOD_W-1:0] periods_last_q;
  logic [PERIOD_W-1:0] periods_after;
  logic end_pending_q;

  // This cycle
  logic beat;
  logic run_start_beat;
  logic [CODE_LEN_W-1:0] code_length;
  logic [BIN_IDX_W-1:0] last_bin;
  logic code_odd;
  logic [BIN_IDX_W-1:0] aligned_sum;
  logic [CODE_LEN_W-1:0] aligned_wrap;
  logic [BIN_IDX_W-1:0] aligned_bin;
  logic [BIN_IDX_W-1:0] aligned_bin_q;
  logic beat_aligned;
  logic aligned_q;
  logic [BIN_IDX_W-1:0] bin[0:CHIP_LANES];
  logic [BIN_IDX_W-1:0] distance;
  logic [BIN_IDX_W-1:0] distance_after[1:CHIP_LANES];
  logic [CHIP_LANES-1:0] lane_first_bin;
  logic [CHIP_LANES-1:0] lane_final_bin;
  logic [BIN_IDX_W-1:0] distance_next;
  logic [BIN_IDX_W-1:0] distance_held;
  logic [BIN_IDX_W-1:0] distance_q;
  logic [BIN_IDX_W:0] aligned_distance_plain;
  logic [BIN_IDX_W-1:0] aligned_distance_wrap;
  logic [BIN_IDX_W-1:0] aligned_distance;
  logic [BIN_IDX_W-1:0] aligned_distance_q;
  logic final_period;
  logic end_wanted;

  capture_state_e state_next;
  capture_kind_e kind_next;
  logic no_context_next;
  logic [TAG_W-1:0] tag_next;
  logic [PERIOD_W-1:0] periods_next;
  numbered_chip_t [CHIP_LANES-1:0] lane;
  logic [BIN_IDX_W-1:0] bin_next;
  logic start_event;
  logic scrambled_event;
  logic drop_event;
  logic end_event;
  logic [CHIP_LANES-1:0] start_lane;
  logic [TAG_W-1:0] end_tag;
  capture_state_e open_state;
  logic aborted_event;
  capture_state_e owner_state;
  logic owner_no_context;
  logic [TAG_W-1:0] owner_tag;
  logic period_step;
  logic [CHIP_LANES-1:0] lane_span;
  logic [CHIP_LANES-1:0][RUN_PERIOD_LOW_W-1:0] lane_period_low;
  logic [CLIP_SUM_W-1:0] clip_sum;

  // Lanes to the elastic buffer
  logic [CHIP_LANES-1:0] lane_valid_q;
  logic [CHIP_LANES-1:0] lane_keep_q;
  numbered_chip_t lane_data_q[CHIP_LANES];
  logic [CHIP_LANES-1:0] lane_span_q;
  logic [RUN_PERIOD_LOW_W-1:0] lane_period_low_q[CHIP_LANES];

  // Tracking copy
  logic [BIN_IDX_W-1:0] run_offset;
  logic [BIN_IDX_W-1:0] run_offset_q;
  logic track_aligned_q;
  logic [CODE_LEN_W-1:0] track_offset_q;
  logic [BIN_IDX_W-1:0] track_offset_wrap_q;
  logic [BIN_IDX_W-1:0] track_phase[CHIP_LANES];
  logic [CHIP_LANES-1:0] track_valid_q;
  logic [CHIP_LANES-1:0] track_aligned_lane_q;
  chip_sample_t track_ontime_q[CHIP_LANES];
  chip_sample_t track_midchip_q[CHIP_LANES];
  logic [BIN_IDX_W-1:0] track_phase_q[CHIP_LANES];
  capture_mark_t track_capture_q[CHIP_LANES];
  logic [CHIP_LANES-1:0] track_span_q;
  logic [RUN_PERIOD_LOW_W-1:0] track_period_low_q[CHIP_LANES];

  // Set of the decision, two cycles behind the port as the pattern's flags are
  decision_set_t decision_port;
  decision_set_t decision_port_q;
  decision_set_t decision_set_q;

  // Event stage
  logic start_n0_q;
  logic [TAG_W-1:0] start_tag_n0_q;
  logic scrambled_n0_q;
  logic [TAG_W-1:0] scrambled_tag_n0_q;
  capture_kind_e start_kind_n0_q;
  logic scrambled_no_context_n0_q;
  logic [KS_POS_W-1:0] scrambled_position_n0_q;
  logic [CODE_LEN_W-1:0] scrambled_length_n0_q;
  logic [PERIOD_W-1:0] scrambled_last_n0_q;
  logic [BIN_IDX_W-1:0] scrambled_window_n0_q;
  logic [BURST_CHIPS_W-1:0] scrambled_burst_n0_q;
  logic decided_epoch_n0_q;
  logic [PERIOD_W-1:0] decided_periods_n0_q;
  logic [PERIOD_W-1:0] start_periods;
  logic [START_LOW_W-1:0] start_low[CHIP_LANES];
  logic [START_LOW_W-1:0] start_low_n0_q[CHIP_LANES];
  logic [CHIP_LANES-1:0] start_lane_n0_q;
  logic [START_LOW_W-1:0] start_low_picked;
  logic [TIME_HIGH_W-1:0] start_high_n0_q;
  logic [TIME_CHUNK_W-1:0] start_up_n0_q[TIME_CHUNKS];
  logic [TIME_CHUNK_W-1:0] start_down_n0_q[TIME_CHUNKS];
  logic [TIME_CHUNKS-1:0] start_ones_n0_q;
  logic [TIME_CHUNKS-1:0] start_zeros_n0_q;
  logic [TIME_HIGH_W-1:0] start_high_moved;
  logic drop_n0_q;
  logic aborted_n0_q;
  logic [TAG_W-1:0] aborted_tag_n0_q;
  logic end_n0_q;
  logic [TAG_W-1:0] end_tag_n0_q;
  logic [PERIOD_W-1:0] end_periods_n0_q;
  logic gap_n0_q;
  logic [TAG_W-1:0] gap_tag_n0_q;
  logic clip_n0_q;
  logic [TAG_W-1:0] owner_tag_n0_q;
  logic [CLIP_SUM_W-1:0] clip_sum_n0_q;

  // Captures belong to a run. The run is armed by its run-start beat while control holds it
  // open, and disarmed when control closes it, so chips of an old run still on their way never
  // open a capture. A run-start beat that finds its run closed arms nothing. Control begins the
  // next run only after our report of the beat, so a beat never arrives in a later run.
  logic run_armed_q;
  logic run_armed;
  logic run_started_q;

  assign run_armed = control_resampler_run_open && (run_start_beat || run_armed_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_armed_q   <= 1'b0;
      run_started_q <= 1'b0;
    end else begin
      run_armed_q   <= run_armed;
      run_started_q <= run_start_beat;
    end
  end

  assign resampler_control_run_started = run_started_q;

  // Run period steps for the pattern
  assign numberer_pattern_run_start = run_start_beat;
  assign numberer_pattern_step = beat && period_step;
  assign numberer_pattern_armed = run_armed_q;

  // Bins of this beat
  assign beat = farrow_numberer_valid;
  assign code_length = farrow_numberer_run_start[RUN_START_LENGTH] ?
      farrow_numberer_info.code_length : code_length_q;
  assign last_bin = farrow_numberer_run_start[RUN_START_LENGTH] ?
      farrow_numberer_start_last_bin : last_bin_q;
  assign code_odd = code_length[0];

  // Bins of the lanes, all from the first one. A beat wraps at most once, because N is at
  // least 15, and lane k wraps when the first bin lies fewer than k bins before N-1.
  // The distance from the first bin to N-1 is kept in a register for each source of the first
  // bin, so that the capture logic starts from a mux and not from a subtraction.
  always_comb begin
    if (farrow_numberer_run_start[RUN_START_BIN]) begin
      bin[0]   = farrow_numberer_info.bin_start;
      distance = farrow_numberer_start_distance;
    end else if (farrow_numberer_info.align) begin
      bin[0]   = aligned_bin_q;
      distance = aligned_distance_q;
    end else begin
      bin[0]   = bin_q;
      distance = distance_q;
    end
    for (int index = 1; index <= CHIP_LANES; index++) begin
      bin[index] = (distance < BIN_IDX_W'(index)) ? BIN_IDX_W'(index) - 1'b1 - distance
          : bin[0] + BIN_IDX_W'(index);
      distance_after[index] = (distance < BIN_IDX_W'(index)) ?
          distance + BIN_IDX_W'(code_length) - BIN_IDX_W'(index) : distance - BIN_IDX_W'(index);
    end
  end

  // Bin 0 and bin N-1 among the lanes, told from the distance and the first bin rather than
  // from the lanes' own bins, so that no adder sits ahead of the capture logic
  always_comb begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      if (distance < BIN_IDX_W'(index)) begin
        lane_first_bin[index] = (distance == BIN_IDX_W'(index - 1));
        lane_final_bin[index] = (last_bin == BIN_IDX_W'(index) - 1'b1 - distance);
      end else begin
        lane_first_bin[index] = (bin[0] == -BIN_IDX_W'(index));
        lane_final_bin[index] = (distance == BIN_IDX_W'(index));
      end
    end
  end

  // The P of a capture arrives two cycles after its start (see below), which is before its
  // first bin N-1 chip, because N is at least 15 and a beat has at most three chips. For the
  // same reason a beat ends at most one period, and no capture starts ahead of it in the beat,
  // so the count after a period end is always the registered count plus one.
  assign final_period = periods_done_q == periods_last_q;
  assign periods_after = periods_done_q + 1'b1;
  assign end_wanted = end_pending_q || control_resampler_end_request;

  // Captures along the chips of the beat
  // A run start or an abort closes the open capture with no end mark, and an abort also
  // keeps a new capture from starting in the same cycle. The pattern's flags describe the
  // period after the current one. In the run-start beat chip 0 opens period 0, whose slot flag
  // comes from the anchor, and a later bin 0 of that beat is taken as no slot, because no
  // capture can start there.
  assign run_start_beat = beat && farrow_numberer_run_start[RUN_START_STATE];

  always_comb begin
    logic first_bin;
    logic final_bin;
    logic slot_here;
    logic wait_here;
    logic cut_here;
    logic chip_start;
    logic stepped;
    state_next = state_q;
    if (run_start_beat) begin
      state_next = CAPTURE_IDLE;
    end
    if (control_resampler_abort) begin
      state_next = CAPTURE_IDLE;
    end
    open_state = state_next;
    kind_next = kind_q;
    no_context_next = no_context_q;
    tag_next = tag_q;
    periods_next = periods_done_q;
    bin_next = bin_q;
    distance_next = last_bin - bin_q;
    start_event = 1'b0;
    scrambled_event = 1'b0;
    drop_event = 1'b0;
    end_event = 1'b0;
    start_lane = '0;
    end_tag = tag_q;
    owner_state = state_next;
    owner_no_context = no_context_next;
    owner_tag = tag_next;
    stepped = 1'b0;
    period_step = 1'b0;
    lane_span = '0;
    lane_period_low = '0;

    for (int index = 0; index < CHIP_LANES; index++) begin
      lane[index] = '0;
      first_bin = lane_first_bin[index];
      final_bin = lane_final_bin[index];
      chip_start = 1'b0;
      slot_here   = run_start_beat ? (index == 0) && pattern_numberer_first_slot :
          pattern_numberer_slot;
      wait_here = !run_start_beat && pattern_numberer_wait;
      cut_here = !run_start_beat && pattern_numberer_slot;
      if (beat && farrow_numberer_chip[index].valid) begin
        bin_next = bin[index+1];
        distance_next = distance_after[index+1];

        // Run period and pattern of this chip
        if (first_bin && !(run_start_beat && index == 0)) begin
          stepped = 1'b1;
        end
        if (run_start_beat) begin
          lane_span[index] = !stepped && pattern_numberer_first_slot;
          lane_period_low[index] = RUN_PERIOD_LOW_W'(stepped);
        end else begin
          lane_span[index] = stepped ? (pattern_numberer_slot || pattern_numberer_wait) :
              pattern_numberer_span;
          lane_period_low[index] = pattern_numberer_period_low + RUN_PERIOD_LOW_W'(stepped);
        end

        // Capture start: a scrambled one at a slot, with or without a context, none inside a
        // slot's span, else a periodic one
        if (first_bin && state_next == CAPTURE_IDLE && control_resampler_capture_enable &&
            run_armed && !control_resampler_abort) begin
          if (slot_here) begin
            periods_next = '0;
            state_next = CAPTURE_RUN;
            kind_next = KIND_SCRAMBLED;
            no_context_next = !control_resampler_tag_valid;
            scrambled_event = 1'b1;
            chip_start = 1'b1;
            if (control_resampler_tag_valid) begin
              tag_next = control_resampler_tag;
              start_event = 1'b1;
              start_lane[index] = 1'b1;
            end else begin
              drop_event = 1'b1;
            end
          end else if (!wait_here) begin
            periods_next = '0;
            kind_next = KIND_PERIODIC;
            no_context_next = 1'b0;
            if (control_resampler_tag_valid) begin
              state_next = CAPTURE_RUN;
              tag_next = control_resampler_tag;
              start_event = 1'b1;
              start_lane[index] = 1'b1;
              chip_start = 1'b1;
            end else begin
              state_next = CAPTURE_DROP;
              drop_event = 1'b1;
            end
          end
        end

        lane[index].valid = 1'b1;
        lane[index].keep = (state_next == CAPTURE_RUN);
        lane[index].period = periods_next;
        lane[index].chip.ontime = farrow_numberer_chip[index].ontime;
        lane[index].chip.midchip = farrow_numberer_chip[index].midchip;
        lane[index].chip.bin = bin[index];
        lane[index].chip.tag = tag_next;
        lane[index].chip.period_start = first_bin && (state_next == CAPTURE_RUN);
        lane[index].chip.capture_start = chip_start;
        lane[index].chip.scrambled = (state_next == CAPTURE_RUN) && (kind_next == KIND_SCRAMBLED);
        lane[index].chip.no_context = (state_next == CAPTURE_RUN) && no_context_next;
        if (code_odd && final_bin) begin
          lane[index].unit_first = 1'b1;
          lane[index].unit_pair = 1'b0;
          lane[index].storage = STORE_WRAP;
        end else begin
          lane[index].unit_first = !bin[index][0];
          lane[index].unit_pair = 1'b1;
          lane[index].storage = bin[index][0] ? STORE_ODD : STORE_EVEN;
        end

        if (index == 0) begin
          owner_state = state_next;
          owner_no_context = no_context_next;
          owner_tag = tag_next;
        end

        // Capture end: the last period, an end request, or a periodic capture before a slot
        if (final_bin && state_next != CAPTURE_IDLE) begin
          if (final_period || end_wanted || (cut_here && kind_next == KIND_PERIODIC)) begin
            if (state_next == CAPTURE_RUN) begin
              lane[index].chip.capture_end = 1'b1;
              if (!no_context_next) begin
                end_event = 1'b1;
                end_tag   = tag_next;
              end
            end
            state_next = CAPTURE_IDLE;
          end else begin
            periods_next = periods_after;
          end
        end
      end
    end
    period_step = stepped;
  end

  // A capture closed with no end, by an abort or by a run start, is reported as aborted
  assign aborted_event = (state_q == CAPTURE_RUN) && !no_context_q &&
      (control_resampler_abort || (beat && farrow_numberer_run_start[RUN_START_STATE]));

  // Clip count of the beat, the chain's count plus our own clamps
  always_comb begin
    clip_sum = CLIP_SUM_W'(farrow_numberer_info.clip_count);
    for (int index = 0; index < CHIP_LANES; index++) begin
      clip_sum = clip_sum + CLIP_SUM_W'(farrow_numberer_clamp[index]);
    end
  end

  // State
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CAPTURE_IDLE;
      kind_q <= KIND_PERIODIC;
      no_context_q <= 1'b0;
      tag_q <= '0;
      periods_done_q <= '0;
      bin_q <= '0;
      distance_q <= '1;
      code_length_q <= '0;
      last_bin_q <= '1;
    end else begin
      state_q <= state_next;
      kind_q <= kind_next;
      no_context_q <= no_context_next;
      tag_q <= tag_next;
      periods_done_q <= periods_next;
      if (beat) begin
        bin_q <= bin_next;
        distance_q <= distance_next;
        code_length_q <= code_length;
        last_bin_q <= last_bin;
      end
    end
  end

  // Bin of an aligned beat
  // The filter shows a cycle early whether the next beat takes an alignment. We then add its
  // bin delta modulo N to the bin this cycle leaves behind and register it, so the aligned
  // beat finds its first bin in a register and no adder sits ahead of its capture logic.
  // Both sums are formed at once, so the wrap costs a mux and not a second carry chain.
  assign aligned_sum = bin_next + farrow_numberer_next_delta;
  assign aligned_wrap = CODE_LEN_W'(bin_next) + farrow_numberer_next_delta_wrap;
  assign aligned_bin = aligned_wrap[CODE_LEN_W-1] ? aligned_sum : BIN_IDX_W'(aligned_wrap);

  // Distance of the aligned beat, from the distance this cycle leaves behind
  // The bin left behind lies that distance short of N-1, so the delta wraps past N-1 exactly
  // when it exceeds the distance. Both differences are formed at once and the borrow of the
  // first one picks, so the bin sum above stays off this path.
  assign distance_held = farrow_numberer_valid_copy ? distance_next : distance_q;
  assign aligned_distance_plain = {1'b0, distance_held} - {1'b0, farrow_numberer_next_delta};
  assign aligned_distance_wrap = distance_held - BIN_IDX_W'(farrow_numberer_next_delta_wrap);
  assign aligned_distance = aligned_distance_plain[BIN_IDX_W] ? aligned_distance_wrap :
      aligned_distance_plain[BIN_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_bin_q <= '0;
      aligned_distance_q <= '1;
    end else if (farrow_numberer_next_align) begin
      aligned_bin_q <= aligned_bin;
      aligned_distance_q <= aligned_distance;
    end
  end

  // Chips are aligned from the aligned beat until the next run start
  assign beat_aligned = !farrow_numberer_run_start[RUN_START_OFFSET] &&
      (farrow_numberer_info.align || aligned_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_q <= 1'b0;
    end else if (beat) begin
      aligned_q <= beat_aligned;
    end
  end

  // End requests hold until the open capture ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_pending_q <= 1'b0;
    end else begin
      end_pending_q <= (state_next != CAPTURE_IDLE) && !start_event && !drop_event &&
          (end_pending_q || control_resampler_end_request);
    end
  end

  // P - 1 of the capture, taken in the cycle control sees the start, as control does, or
  // P_S + G - 1 of a scrambled one, from the set that decided its kind. The final period is then
  // found by an equality and not behind an adder.
  // Control loads a start from the set whose epoch the start carries. When the scrambler hold
  // has ended since the decision, that is the set before the switch, which stood unchanged
  // through the hold, so we take P from the decision as well.
  assign start_periods = (control_capture_cfg.scramble.epoch == decided_epoch_n0_q) ?
      control_capture_cfg.periods : decided_periods_n0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      periods_last_q <= '1;
    end else if (resampler_control_start.valid || resampler_control_dropped.valid) begin
      periods_last_q <= (kind_q == KIND_SCRAMBLED) ? scrambled_last_n0_q :
          start_periods - 1'b1;
    end
  end

  // Chips to the elastic buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
      lane_keep_q  <= '0;
    end else begin
      for (int index = 0; index < CHIP_LANES; index++) begin
        lane_valid_q[index] <= lane[index].valid;
        lane_keep_q[index]  <= lane[index].keep;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      if (lane[index].valid) begin
        lane_data_q[index] <= lane[index];
        lane_span_q[index] <= lane_span[index];
        lane_period_low_q[index] <= lane_period_low[index];
      end
    end
  end

  always_comb begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      numberer_elastic_chip[index] = lane_data_q[index];
      numberer_elastic_chip[index].valid = lane_valid_q[index];
      numberer_elastic_chip[index].keep = lane_keep_q[index];
    end
  end

  // Chips to tracking
  // code_phase is (bin - D) mod N, taken a stage after the lanes from both differences. D is
  // kept from the run-start beat, because beats of the old run still in the pipeline when a
  // new run starts carry the new run's D.
  assign run_offset = farrow_numberer_run_start[RUN_START_OFFSET] ?
      farrow_numberer_info.bin_start : run_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_offset_q <= '0;
      track_aligned_q <= 1'b0;
      track_offset_q <= '0;
      track_offset_wrap_q <= '0;
    end else if (beat) begin
      run_offset_q <= run_offset;
      track_aligned_q <= beat_aligned;
      track_offset_q <= CODE_LEN_W'(run_offset);
      track_offset_wrap_q <= BIN_IDX_W'(code_length - CODE_LEN_W'(run_offset));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= '0;
    end else begin
      track_valid_q <= lane_valid_q;
    end
  end

  always_comb begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      logic [CODE_LEN_W-1:0] phase;
      logic [ BIN_IDX_W-1:0] phase_wrap;
      phase = CODE_LEN_W'(lane_data_q[index].chip.bin) - track_offset_q;
      phase_wrap = lane_data_q[index].chip.bin + track_offset_wrap_q;
      track_phase[index] = phase[CODE_LEN_W-1] ? phase_wrap : BIN_IDX_W'(phase);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      if (lane_valid_q[index]) begin
        track_aligned_lane_q[index] <= track_aligned_q;
        track_ontime_q[index] <= lane_data_q[index].chip.ontime;
        track_midchip_q[index] <= lane_data_q[index].chip.midchip;
        track_phase_q[index] <= track_phase[index];
        track_capture_q[index].valid <= lane_keep_q[index] && !lane_data_q[index].chip.no_context;
        track_capture_q[index].tag <= lane_data_q[index].chip.tag;
        track_span_q[index] <= lane_span_q[index];
        track_period_low_q[index] <= lane_period_low_q[index];
      end
    end
  end

  always_comb begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      resampler_tracking_chip[index].valid = track_valid_q[index];
      resampler_tracking_chip[index].aligned = track_aligned_lane_q[index];
      resampler_tracking_chip[index].ontime = track_ontime_q[index];
      resampler_tracking_chip[index].midchip = track_midchip_q[index];
      resampler_tracking_chip[index].code_phase = track_phase_q[index];
      resampler_tracking_chip[index].scrambled = track_span_q[index];
      resampler_tracking_chip[index].run_period_low = track_period_low_q[index];
      resampler_tracking_chip[index].capture = track_capture_q[index];
    end
  end

  // Events, first stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_n0_q <= 1'b0;
      scrambled_n0_q <= 1'b0;
      drop_n0_q <= 1'b0;
      aborted_n0_q <= 1'b0;
      end_n0_q <= 1'b0;
      gap_n0_q <= 1'b0;
      clip_n0_q <= 1'b0;
    end else begin
      start_n0_q <= start_event;
      scrambled_n0_q <= scrambled_event;
      drop_n0_q <= drop_event;
      aborted_n0_q <= aborted_event;
      end_n0_q <= end_event;
      gap_n0_q <= beat && farrow_numberer_info.gap_before && (open_state == CAPTURE_RUN) &&
          !no_context_q;
      clip_n0_q <= beat && (clip_sum != '0) && (owner_state == CAPTURE_RUN) && !owner_no_context;
    end
  end

  // Start timestamp, split at bit 16
  // Each lane's offset is added to the low bits on every beat, and the next stage picks the
  // lane that started. The two bits above the low ones say whether the high bits gain or lose
  // one. The high bits come in 16-bit chunks, each with its value plus and minus one and
  // whether it is all ones or all zeros, so the next stage only selects.
  always_comb begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      start_low[index] = START_LOW_W'(farrow_numberer_info.time_stamp[TIME_LOW_W-1:0]) +
          START_LOW_W'(farrow_numberer_chip[index].time_offset);
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      for (int chunk = 0; chunk < TIME_CHUNKS; chunk++) begin
        start_up_n0_q[chunk] <=
            farrow_numberer_info.time_stamp[TIME_LOW_W+chunk*TIME_CHUNK_W+:TIME_CHUNK_W] + 1'b1;
        start_down_n0_q[chunk] <=
            farrow_numberer_info.time_stamp[TIME_LOW_W+chunk*TIME_CHUNK_W+:TIME_CHUNK_W] - 1'b1;
        start_ones_n0_q[chunk] <=
            &farrow_numberer_info.time_stamp[TIME_LOW_W+chunk*TIME_CHUNK_W+:TIME_CHUNK_W];
        start_zeros_n0_q[chunk] <=
            ~|farrow_numberer_info.time_stamp[TIME_LOW_W+chunk*TIME_CHUNK_W+:TIME_CHUNK_W];
      end
    end
  end

  // Decision set
  // The kind and the position of a bin-0 chip in cycle d come from the port in cycle d - 2, so
  // the rest of its set is registered twice and taken with them. A start then uses one set
  // throughout, even when the set in force changes at the end of the scrambler hold.
  always_comb begin
    decision_port.epoch = control_capture_cfg.scramble.epoch;
    decision_port.periods = control_capture_cfg.periods;
    decision_port.window_start = control_capture_cfg.scramble.window_start;
    decision_port.burst_chips = control_capture_cfg.scramble.burst_chips;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_port_q <= '0;
      decision_set_q  <= '0;
    end else begin
      decision_port_q <= decision_port;
      decision_set_q  <= decision_port_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start_event) begin
      start_tag_n0_q  <= tag_next;
      start_kind_n0_q <= kind_next;
    end
    if (start_event || drop_event) begin
      decided_epoch_n0_q <= decision_set_q.epoch;
      decided_periods_n0_q <= decision_set_q.periods;
    end
    // The keystream position of a slot at chip 0 of the run is 0, and the slots have not
    // restarted yet in that cycle
    if (scrambled_event) begin
      scrambled_tag_n0_q <= tag_next;
      scrambled_no_context_n0_q <= no_context_next;
      scrambled_position_n0_q <= run_start_beat ? '0 : pattern_numberer_position;
      scrambled_length_n0_q <= code_length;
      scrambled_last_n0_q <= pattern_numberer_span_last;
      scrambled_window_n0_q <= decision_set_q.window_start;
      scrambled_burst_n0_q <= decision_set_q.burst_chips;
    end
    if (aborted_event) begin
      aborted_tag_n0_q <= tag_q;
    end
    if (end_event) begin
      end_tag_n0_q <= end_tag;
    end
    // Fields that do not depend on the lane of a start or an end are taken on every beat, to
    // keep them off the event flags. The count of an ending capture is the registered count
    // plus one, as above.
    if (beat) begin
      gap_tag_n0_q     <= tag_q;
      owner_tag_n0_q   <= owner_tag;
      clip_sum_n0_q    <= clip_sum;
      start_high_n0_q  <= farrow_numberer_info.time_stamp[TIME_W-1:TIME_LOW_W];
      start_low_n0_q   <= start_low;
      start_lane_n0_q  <= start_lane;
      end_periods_n0_q <= periods_after;
    end
  end

  always_comb begin
    start_low_picked = '0;
    for (int index = 0; index < CHIP_LANES; index++) begin
      if (start_lane_n0_q[index]) begin
        start_low_picked = start_low_n0_q[index];
      end
    end
  end

  // The low sum lies between -128 and 65,662, so its top two bits read 01 (carry), 11 (borrow)
  // or 00
  always_comb begin
    logic carry;
    logic borrow;
    carry  = (start_low_picked[START_LOW_W-1:TIME_LOW_W] == 2'b01);
    borrow = start_low_picked[START_LOW_W-1];
    for (int chunk = 0; chunk < TIME_CHUNKS; chunk++) begin
      if (carry) begin
        start_high_moved[chunk*TIME_CHUNK_W+:TIME_CHUNK_W] = start_up_n0_q[chunk];
      end else if (borrow) begin
        start_high_moved[chunk*TIME_CHUNK_W+:TIME_CHUNK_W] = start_down_n0_q[chunk];
      end else begin
        start_high_moved[chunk*TIME_CHUNK_W+:TIME_CHUNK_W] =
            start_high_n0_q[chunk*TIME_CHUNK_W+:TIME_CHUNK_W];
      end
      carry  = carry && start_ones_n0_q[chunk];
      borrow = borrow && start_zeros_n0_q[chunk];
    end
  end

  // Events, second stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resampler_control_start <= '0;
      resampler_control_end <= '0;
      resampler_control_dropped <= '0;
      resampler_control_aborted <= '0;
      resampler_control_gap <= '0;
      resampler_control_clip <= '0;
      resampler_livecorr_start <= '0;
    end else begin
      resampler_control_start.valid <= start_n0_q;
      resampler_control_end.valid <= end_n0_q;
      resampler_control_dropped.valid <= drop_n0_q;
      resampler_control_aborted.valid <= aborted_n0_q;
      resampler_control_gap.valid <= gap_n0_q;
      resampler_control_clip.valid <= clip_n0_q;
      resampler_livecorr_start.valid <= scrambled_n0_q;
      if (start_n0_q) begin
        resampler_control_start.tag <= start_tag_n0_q;
        resampler_control_start.kind <= start_kind_n0_q;
        resampler_control_start.epoch <= decided_epoch_n0_q;
        resampler_control_start.position <= (start_kind_n0_q == KIND_SCRAMBLED) ?
            scrambled_position_n0_q : '0;
        resampler_control_start.timestamp <= {start_high_moved, start_low_picked[TIME_LOW_W-1:0]};
      end
      if (scrambled_n0_q) begin
        resampler_livecorr_start.tag <= scrambled_tag_n0_q;
        resampler_livecorr_start.no_context <= scrambled_no_context_n0_q;
        resampler_livecorr_start.code_length <= scrambled_length_n0_q;
        resampler_livecorr_start.epoch <= decided_epoch_n0_q;
        resampler_livecorr_start.window_start <= scrambled_window_n0_q;
        resampler_livecorr_start.burst_chips <= scrambled_burst_n0_q;
        resampler_livecorr_start.position <= scrambled_position_n0_q;
      end
      if (aborted_n0_q) begin
        resampler_control_aborted.tag <= aborted_tag_n0_q;
      end
      if (end_n0_q) begin
        resampler_control_end.tag <= end_tag_n0_q;
        resampler_control_end.periods_done <= end_periods_n0_q;
      end
      if (gap_n0_q) begin
        resampler_control_gap.tag <= gap_tag_n0_q;
      end
      if (clip_n0_q) begin
        resampler_control_clip.tag <= owner_tag_n0_q;
        resampler_control_clip.count <= (clip_sum_n0_q > CLIP_MAX) ? CLIP_COUNT_W'(CLIP_MAX) :
            CLIP_COUNT_W'(clip_sum_n0_q);
      end
    end
  end

endmodule
