// Code-phase acquisition
//
// On a run-start beat we search slot 0's code over 32 half-chip phases a dwell, correlating
// 31-chip segments and adding their energies over M segments. After each dwell the energies
// are compared with the detect threshold, derived from a smoothed noise estimate, and a detection
// is verified on the same phase until the run count reaches the lock count. In lock we hand the
// phase to the resampler once and count missed code periods from the tracking loops' prompt
// powers against the bit threshold, reporting each decision to control with its capture. While
// a pattern is committed, a run of up to P_S + 1 misses moves neither the loss count nor, in
// verification, the held phase, and every missed period is withheld from the loops.
module tbs_acquisition
  import tbs_pkg::*;
#(
    localparam int unsigned TAKE_W = $clog2(CHIP_LANES + 1),
    localparam int unsigned LANE_W = $clog2(ACQ_LANES)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Only the mode, the code length, slot 0 and the pattern's burst are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t                                control_run_cfg,
    input  loop_cfg_t                               control_loop_cfg,
    input  capture_cfg_t                            control_capture_cfg,
    input  logic                                    control_acquisition_enable,
    input  sample_beat_t                            ingress_derotator_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  prompt_power_t                           tracking_acquisition_prompt,
    output logic                                    acquisition_codegen_restart,
    output logic             [      SLOT_IDX_W-1:0] acquisition_codegen_slot,
    output logic             [          TAKE_W-1:0] acquisition_codegen_take,
    input  code_chip_e       [      CHIP_LANES-1:0] codegen_acquisition_chip,
    input  logic                                    codegen_acquisition_valid,
    output acq_align_t                              acquisition_resampler_align,
    output logic                                    acquisition_control_lock,
    output acq_status_t                             acquisition_control_status,
    output period_decision_t                        acquisition_control_period,
    output logic                                    acquisition_tracking_verdict_valid,
    output logic                                    acquisition_tracking_verdict_miss,
    output logic             [RUN_PERIOD_LOW_W-1:0] acquisition_tracking_verdict_period
);

  localparam int unsigned SUM_W = 16;
  localparam int unsigned TOTAL_W = ACQ_ENERGY_W + LANE_W;
  localparam int unsigned REPLICA_DEPTH = 64;
  localparam int unsigned REPLICA_POINTER_W = $clog2(REPLICA_DEPTH);
  localparam int unsigned REPLICA_COUNT_W = REPLICA_POINTER_W + 1;
  localparam int unsigned SEGMENT_LAST = ACQ_SEGMENT_CHIPS - 1;
  localparam int unsigned GAP_W = 6;
  // The first dwell starts at slot 32, and window A of the run-start beat is slot -15
  localparam int unsigned FIRST_GAP_WINDOWS = ACQ_FIRST_SLOT + 15;
  localparam int unsigned NOISE_FRAC_W = 8;
  localparam int unsigned THRESHOLD_SHIFT = 16;
  localparam int unsigned FACTOR_W = 16;
  localparam int unsigned SEGMENTS_W = 4;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned DIFFERENCE_W = ACQ_NOISE_W + 1;
  localparam int unsigned NOISE_LOW_W = ACQ_NOISE_W / 2;
  localparam int unsigned NOISE_HIGH_W = ACQ_NOISE_W - NOISE_LOW_W;
  localparam int unsigned BIT_PRODUCT_W = ACQ_NOISE_W + FACTOR_W;
  localparam int unsigned THRESHOLD_X_W = BIT_PRODUCT_W;
  localparam int unsigned LENGTH_PRODUCT_W = BIT_PRODUCT_W + CODE_LEN_W;
  localparam int unsigned PROMPT_PRODUCT_W = PROMPT_POWER_W + WEIGHT_W;
  localparam int unsigned COMPARE_W = LENGTH_PRODUCT_W - THRESHOLD_SHIFT;
  localparam int unsigned COMPARE_LOW_W = COMPARE_W / 2;
  localparam int unsigned DETECTIONS_W = 16;
  localparam int unsigned MISSES_W = 16;
  localparam int unsigned DWELLS_W = 32;
  localparam int unsigned RUN_W = PERIOD_W + 1;
  localparam int unsigned SPAN_W = BURST_CHIPS_W + 1;
  // The prompt product's latency, and the verdict line that keeps pace with it up to the compare
  localparam int unsigned PROMPT_LATENCY = (PROMPT_POWER_W + 7) / 8 + 2;
  localparam int unsigned VERDICT_STAGES = PROMPT_LATENCY + 2;

  // Replica advance over a gap: 32 chips keep the phase for a verification dwell, and 16 move
  // the next search dwell 32 half chips on
  localparam int unsigned VERIFY_GAP_CHIPS = ACQ_GAP_SLOTS;
  localparam int unsigned SEARCH_GAP_CHIPS = ACQ_SLIP_CHIPS;

  typedef enum logic [1:0] {
    PRODUCT_DETECT,
    PRODUCT_BIT,
    PRODUCT_LENGTH
  } product_e;

  typedef struct packed {
    logic active;
    logic [4:0] chip;
    logic [SEGMENTS_W-1:0] segment;
    logic [GAP_W-1:0] gap;
  } position_t;

  localparam position_t POSITION_START = '{
      active: 1'b0,
      chip: '0,
      segment: '0,
      gap: GAP_W'(FIRST_GAP_WINDOWS)
  };

  // Port stage
  logic port_run_start;
  logic port_tracking;
  logic beat_tracking_q;
  logic enable_q;
  logic restart_q;
  logic beat_valid_q;
  logic beat_start_q;
  chip_sample_t [SAMPLES_PER_CYCLE-1:0] beat_sample_q;
  logic flush;
  logic pipeline_flush;

  // Run settings, taken on the run-start beat
  acq_cfg_t settings_q;
  logic settings_load_q;
  logic [CODE_LEN_W-1:0] length_q;
  logic [ACQ_PHASE_W:0] period_half_chips_q;
  logic [ACQ_PHASE_W-1:0] search_phase_step_q;
  logic [SEGMENTS_W-1:0] segments;
  logic [7:0] lock_count;
  logic [7:0] loss_count;
  logic [WEIGHT_W-1:0] segment_weight_q;

  // Dwell windows
  position_t position_q;
  position_t position_a;
  position_t position_b;
  position_t position_next;
  logic [SEGMENTS_W-1:0] end_segment;
  logic dwelling;
  logic active_a;
  logic active_b;
  logic end_a;
  logic end_b;
  logic [1:0] replica_read;

  // Replica
  code_chip_e [1:0] replica_chip;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REPLICA_COUNT_W-1:0] replica_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic replica_skip;
  logic [REPLICA_POINTER_W-1:0] replica_skip_chips;

  // Lanes and energies
  logic lanes_energy_valid;
  logic lanes_energy_first;
  logic lanes_energy_last;
  logic signed [ACQ_LANES-1:0][SUM_W-1:0] lanes_energy_sum_i;
  logic signed [ACQ_LANES-1:0][SUM_W-1:0] lanes_energy_sum_q;
  logic energy_valid;
  logic energy_detect_any;
  logic energy_detect_held;
  logic [LANE_W-1:0] energy_winner;
  logic [TOTAL_W-1:0] energy_total;
  // Lane energies and the pending decision are observed by the checker and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACQ_ENERGY_W-1:0] energy_lane[ACQ_LANES];
  logic decision_pending_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Search state
  acq_state_e state_q;
  logic first_dwell_q;
  logic [LANE_W-1:0] held_lane_q;
  logic [7:0] count_q;
  logic [ACQ_PHASE_W-1:0] base_phase_q;
  logic [DWELLS_W-1:0] dwells_q;
  logic [DETECTIONS_W-1:0] detections_q;
  logic counted_q;
  logic counted_detection_q;
  logic [MISSES_W-1:0] misses_q;

  // Decision
  logic decide;
  logic searching;
  logic detected;
  logic [7:0] run_next;
  logic lock_now;
  logic to_verify;
  logic [ACQ_ENERGY_W-1:0] dwell_mean;
  logic [ACQ_NOISE_W-1:0] dwell_level;

  // Noise estimate
  logic [ACQ_NOISE_W-1:0] noise_q;
  logic set_s1_q;
  logic update_s1_q;
  logic [ACQ_NOISE_W-1:0] level_s1_q;
  logic [NOISE_LOW_W:0] difference_low_s1_q;
  logic [NOISE_HIGH_W-1:0] level_high_s1_q;
  logic [NOISE_HIGH_W-1:0] noise_high_s1_q;
  logic update_s2_q;
  logic signed [DIFFERENCE_W-1:0] difference_s2_q;
  logic update_s3_q;
  logic signed [DIFFERENCE_W-1:0] step_s3_q;
  logic update_s4_q;
  logic [NOISE_LOW_W:0] sum_low_s4_q;
  logic signed [DIFFERENCE_W-NOISE_LOW_W-1:0] step_high_s4_q;
  logic update_s5_q;
  logic [ACQ_NOISE_W-1:0] noise_next;
  logic noise_changed_q;
  logic bit_issue_q;

  // Thresholds
  logic products_flush;
  logic product_issue;
  logic [THRESHOLD_X_W-1:0] product_x;
  logic [FACTOR_W-1:0] product_y;
  product_e product_tag;
  logic product_valid;
  logic [$bits(product_e)-1:0] product_result_tag;
  // Only the bits above the threshold shift are compared
  /* verilator lint_off UNUSEDSIGNAL */
  logic [THRESHOLD_X_W+FACTOR_W-1:0] product_result;
  /* verilator lint_on UNUSEDSIGNAL */
  // Observed by the bound checker only, and the prompt product needs no tag
  /* verilator lint_off UNUSEDSIGNAL */
  logic product_busy;
  logic prompt_busy;
  logic detect_ready_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ACQ_NOISE_W-1:0] detect_threshold_q;
  logic [COMPARE_W-1:0] bit_threshold_q;
  logic thresholds_ready_q;

  // Lock and loss count
  logic lock_clear;
  logic lock_s1_q;
  logic [ACQ_PHASE_W:0] phase_sum_s1_q;
  logic lock_s2_q;
  logic [ACQ_PHASE_W:0] phase_s2_q;
  logic lock_s3_q;
  logic [ACQ_PHASE_W-1:0] phase_s3_q;
  logic lock_wait_q;
  logic lock_rise;
  logic lock_q;
  acq_align_t align_q;
  logic [ACQ_PHASE_W-1:0] phase_q;
  logic lock_shown;
  acq_state_e shown_state_q;
  logic [7:0] shown_count_q;
  logic prompt_issue;
  logic prompt_result_valid;
  logic [PROMPT_PRODUCT_W-1:0] prompt_product;
  logic [COMPARE_W-1:0] prompt_scaled;
  logic compare_s1_q;
  logic high_less_s1_q;
  logic high_equal_s1_q;
  logic low_not_greater_s1_q;
  logic compare_s2_q;
  logic miss_s2_q;
  logic loss;
  capture_mark_t prompt_result_capture;
  capture_mark_t capture_s1_q;
  capture_mark_t capture_s2_q;

  // Pattern, miss runs and missed verification dwells
  logic pattern_q;
  logic [RUN_W-1:0] run_limit_q;
  logic [SPAN_W-1:0] burst_chips_q;
  logic [SPAN_W-1:0] verify_limit_q;
  logic verify_run_q;
  logic [SPAN_W-1:0] verify_span_q;
  logic [SPAN_W-1:0] verify_span_next;
  logic verify_forgiven;
  logic verify_within_q;
  logic [RUN_W-1:0] miss_run_q;
  logic [RUN_W-1:0] miss_run_next;
  logic run_forgiven;
  logic loss_reached;

  function automatic position_t advance(input position_t position,
                                        input logic [SEGMENTS_W-1:0] segment_count);
    advance = position;
    if (position.active) begin
      if (position.chip != 5'(SEGMENT_LAST)) begin
        advance.chip = position.chip + 1'b1;
      end else if (position.segment != segment_count - 1'b1) begin
        advance.chip = '0;
        advance.segment = position.segment + 1'b1;
      end else begin
        advance.active = 1'b0;
        advance.gap = GAP_W'(ACQ_GAP_SLOTS);
      end
    end else if (position.gap != GAP_W'(1)) begin
      advance.gap = position.gap - 1'b1;
    end else begin
      advance.active = 1'b1;
      advance.chip = '0;
      advance.segment = '0;
    end
  endfunction

  function automatic logic [ACQ_PHASE_W:0] reduce_phase(input logic [ACQ_PHASE_W:0] phase,
                                                        input logic [ACQ_PHASE_W:0] period);
    return (phase >= period) ? phase - period : phase;
  endfunction

  // Reduce a phase below 3 x 2N into 0 .. 2N-1
  function automatic logic [ACQ_PHASE_W-1:0] wrap_phase(input logic [ACQ_PHASE_W+1:0] phase,
                                                        input logic [ACQ_PHASE_W:0] period);
    logic [ACQ_PHASE_W+1:0] reduced;
    reduced = phase;
    if (reduced >= (ACQ_PHASE_W + 2)'(period)) begin
      reduced = reduced - (ACQ_PHASE_W + 2)'(period);
    end
    if (reduced >= (ACQ_PHASE_W + 2)'(period)) begin
      reduced = reduced - (ACQ_PHASE_W + 2)'(period);
    end
    return ACQ_PHASE_W'(reduced);
  endfunction

  // Port stage
  // A run start needs the enable in the cycle its beat is at the port, and a rising enable
  // restarts the engine too so that the stream is ready when the run-start beat comes.
  // A run start in shared-reference mode only returns the unit to idle.
  assign port_run_start = ingress_derotator_beat.valid && ingress_derotator_beat.run_start
      && control_acquisition_enable;
  assign port_tracking = control_run_cfg.mode == MODE_TRACKING;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q        <= 1'b0;
      restart_q       <= 1'b0;
      beat_valid_q    <= 1'b0;
      beat_start_q    <= 1'b0;
      beat_tracking_q <= 1'b0;
    end else begin
      enable_q <= control_acquisition_enable;
      restart_q <= (port_run_start && port_tracking) || (control_acquisition_enable && !enable_q);
      beat_valid_q <= ingress_derotator_beat.valid;
      beat_start_q <= port_run_start;
      beat_tracking_q <= port_tracking;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_derotator_beat.valid) begin
      beat_sample_q <= ingress_derotator_beat.sample;
    end
  end

  // The lanes and energies are flushed from registers, a cycle after the enable falls, because
  // they hold over a thousand flops. The decision and every state register see the enable itself.
  assign flush = beat_start_q || !control_acquisition_enable;
  assign pipeline_flush = beat_start_q || !enable_q;

  // Run settings
  // Values derived from the settings are registered a cycle later. The first dwell decides
  // dozens of cycles after the run start, so nothing reads them before then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_q          <= '0;
      settings_load_q     <= 1'b0;
      length_q            <= CODE_LEN_W'(CODE_LEN_MIN);
      period_half_chips_q <= (ACQ_PHASE_W + 1)'(2 * CODE_LEN_MIN);
      search_phase_step_q <= '0;
      segment_weight_q    <= '0;
    end else begin
      settings_load_q <= beat_start_q;
      if (beat_start_q) begin
        settings_q <= control_loop_cfg.acq;
        length_q <= control_run_cfg.code_length;
        period_half_chips_q <= {control_run_cfg.code_length, 1'b0};
      end
      if (settings_load_q) begin
        search_phase_step_q <= wrap_phase(
            (ACQ_PHASE_W + 2)'(2 * (ACQ_GAP_SLOTS - SEARCH_GAP_CHIPS)), period_half_chips_q
        );
        segment_weight_q <= (WEIGHT_W'(segments) << 5) - WEIGHT_W'(segments);
      end
    end
  end

  assign segments = (settings_q.segments == '0) ? SEGMENTS_W'(1) : settings_q.segments;
  assign lock_count = (settings_q.lock_count == '0) ? 8'd1 : settings_q.lock_count;
  assign loss_count = (settings_q.loss_count == '0) ? 8'd1 : settings_q.loss_count;

  // Dwell windows
  // Window A of beat b is slot 2b - 15 and window B slot 2b - 14. Both hold a replica chip
  // while a dwell is active, and nothing in its gap.
  assign dwelling = (state_q == ACQ_SEARCH) || (state_q == ACQ_VERIFY);
  assign position_a = beat_start_q ? POSITION_START : position_q;
  assign position_b = advance(position_a, segments);
  assign position_next = advance(position_b, segments);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= POSITION_START;
    end else if (beat_valid_q) begin
      position_q <= position_next;
    end
  end

  assign active_a = beat_valid_q && dwelling && position_a.active && !pipeline_flush;
  assign active_b = beat_valid_q && dwelling && position_b.active && !pipeline_flush;
  assign end_a = active_a && (position_a.chip == 5'(SEGMENT_LAST));
  assign end_b = active_b && (position_b.chip == 5'(SEGMENT_LAST));
  assign end_segment = end_a ? position_a.segment : position_b.segment;
  assign replica_read = 2'(active_a) + 2'(active_b);

  // Replica
  tbs_acquisition_replica u_replica (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .control_replica_restart   (restart_q),
      .codegen_replica_chip      (codegen_acquisition_chip),
      .codegen_replica_valid     (codegen_acquisition_valid),
      .replica_codegen_take      (acquisition_codegen_take),
      .lanes_replica_read        (replica_read),
      .control_replica_skip      (replica_skip),
      .control_replica_skip_chips(replica_skip_chips),
      .replica_lanes_chip        (replica_chip),
      .replica_control_count     (replica_count)
  );

  assign acquisition_codegen_restart = restart_q;
  assign acquisition_codegen_slot = '0;

  // Lanes
  tbs_acquisition_lanes u_lanes (
      .clk                 (clk),
      .rst_n               (rst_n),
      .control_lanes_flush (pipeline_flush),
      .control_lanes_valid (beat_valid_q),
      .control_lanes_sample(beat_sample_q),
      .control_lanes_chip_a(active_a ? replica_chip[0] : CHIP_ZERO),
      .control_lanes_chip_b(active_b ? replica_chip[active_a] : CHIP_ZERO),
      .control_lanes_end_a (end_a),
      .control_lanes_end_b (end_b),
      .control_lanes_first (end_segment == '0),
      .control_lanes_last  (end_segment == segments - 1'b1),
      .lanes_energy_valid  (lanes_energy_valid),
      .lanes_energy_first  (lanes_energy_first),
      .lanes_energy_last   (lanes_energy_last),
      .lanes_energy_sum_i  (lanes_energy_sum_i),
      .lanes_energy_sum_q  (lanes_energy_sum_q)
  );

  tbs_acquisition_energy u_energy (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .control_energy_flush      (pipeline_flush),
      .lanes_energy_valid        (lanes_energy_valid),
      .lanes_energy_first        (lanes_energy_first),
      .lanes_energy_last         (lanes_energy_last),
      .lanes_energy_sum_i        (lanes_energy_sum_i),
      .lanes_energy_sum_q        (lanes_energy_sum_q),
      .control_energy_threshold  (detect_threshold_q),
      .control_energy_held_lane  (held_lane_q),
      .energy_control_valid      (energy_valid),
      .energy_control_detect_any (energy_detect_any),
      .energy_control_detect_held(energy_detect_held),
      .energy_control_winner     (energy_winner),
      .energy_control_total      (energy_total),
      .energy_control_energy     (energy_lane)
  );

  // Decision
  assign decide = energy_valid && dwelling && !flush;
  assign searching = (state_q == ACQ_SEARCH);
  assign detected = !first_dwell_q && (searching ? energy_detect_any : energy_detect_held);
  assign run_next = searching ? 8'd1 : count_q + 1'b1;
  assign lock_now = detected && (run_next >= lock_count);
  assign to_verify = detected && !lock_now;
  assign dwell_mean = ACQ_ENERGY_W'(energy_total >> LANE_W);
  assign dwell_level = ACQ_NOISE_W'(dwell_mean) << NOISE_FRAC_W;

  assign replica_skip = decide && !lock_now;
  assign replica_skip_chips = (to_verify || verify_forgiven) ? REPLICA_POINTER_W'(VERIFY_GAP_CHIPS)
      : REPLICA_POINTER_W'(SEARCH_GAP_CHIPS);

  // Pattern in force
  // The burst limits are registered from the capture configuration, which moves only at
  // capture starts, so they lag it by two cycles. P_S x N comes derived from the commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_q      <= 1'b0;
      run_limit_q    <= '0;
      burst_chips_q  <= '0;
      verify_limit_q <= '0;
    end else begin
      pattern_q      <= control_capture_cfg.scramble.enable;
      run_limit_q    <= RUN_W'(control_capture_cfg.scramble.burst_periods) + RUN_W'(1);
      burst_chips_q  <= SPAN_W'(control_capture_cfg.scramble.burst_chips);
      verify_limit_q <= burst_chips_q + SPAN_W'(length_q) + SPAN_W'(segment_weight_q);
    end
  end

  // Missed verification dwells under a pattern
  // Verification dwells follow one another every 31M + 32 slots. A missed one keeps the held
  // phase and the run count while it starts less than (P_S + 1) N + 31M slots after the first
  // missed dwell of its run, which covers every dwell that a burst can overlap. The span test
  // is registered ahead of the decision, because decisions are a dwell apart and the 28-bit add
  // and compare would otherwise sit in front of the state and the replica.
  assign verify_span_next = verify_run_q
      ? verify_span_q + SPAN_W'(segment_weight_q) + SPAN_W'(ACQ_GAP_SLOTS) : '0;
  assign verify_forgiven = pattern_q && !searching && !detected && verify_within_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verify_run_q    <= 1'b0;
      verify_span_q   <= '0;
      verify_within_q <= 1'b0;
    end else begin
      verify_within_q <= verify_span_next < verify_limit_q;
      if (flush) begin
        verify_run_q  <= 1'b0;
        verify_span_q <= '0;
      end else if (decide) begin
        verify_run_q  <= verify_forgiven;
        verify_span_q <= verify_span_next;
      end
    end
  end

  // The next search dwell tests the 32 phases after this one, and base plus step stays below
  // two periods, so one subtraction wraps it.
  function automatic logic [ACQ_PHASE_W-1:0] next_base(input logic [ACQ_PHASE_W-1:0] base,
                                                       input logic [ACQ_PHASE_W-1:0] step,
                                                       input logic [ACQ_PHASE_W:0] period);
    return ACQ_PHASE_W'(reduce_phase((ACQ_PHASE_W + 1)'(base) + (ACQ_PHASE_W + 1)'(step), period));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_pending_q <= 1'b0;
    end else if (flush) begin
      decision_pending_q <= 1'b0;
    end else if ((end_a || end_b) && (end_segment == segments - 1'b1)) begin
      decision_pending_q <= 1'b1;
    end else if (decide) begin
      decision_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ACQ_IDLE;
      first_dwell_q <= 1'b0;
      held_lane_q   <= '0;
      count_q       <= '0;
      base_phase_q  <= '0;
    end else if (!control_acquisition_enable) begin
      state_q <= ACQ_IDLE;
      count_q <= '0;
    end else if (beat_start_q) begin
      state_q       <= beat_tracking_q ? ACQ_SEARCH : ACQ_IDLE;
      first_dwell_q <= 1'b1;
      held_lane_q   <= '0;
      count_q       <= '0;
    end else if (settings_load_q) begin
      base_phase_q <= wrap_phase((ACQ_PHASE_W + 2)'(2 * ACQ_FIRST_SLOT), period_half_chips_q);
    end else if (decide) begin
      first_dwell_q <= 1'b0;
      if (searching && detected) begin
        held_lane_q <= energy_winner;
      end

      if (lock_now) begin
        state_q <= ACQ_LOCKED;
        count_q <= '0;
      end else if (to_verify) begin
        state_q <= ACQ_VERIFY;
        count_q <= run_next;
      end else if (verify_forgiven) begin
        state_q <= ACQ_VERIFY;
      end else begin
        state_q <= ACQ_SEARCH;
        count_q <= '0;
        base_phase_q <= next_base(base_phase_q, search_phase_step_q, period_half_chips_q);
      end
    end else if (lock_q && compare_s2_q) begin
      // The count stops at the loss count, which is at most 255, so it cannot wrap
      if (loss) begin
        state_q <= ACQ_IDLE;
        count_q <= '0;
      end else if (miss_s2_q && !pattern_q) begin
        count_q <= count_q + 1'b1;
      end else if (miss_s2_q) begin
        if (!run_forgiven) begin
          count_q <= (miss_run_next > RUN_W'(8'hff)) ? 8'hff : 8'(miss_run_next);
        end
      end else begin
        count_q <= '0;
      end
    end
  end

  // Dwell counts
  // These are counted a cycle after the decision, away from the enable port. A run start in that
  // cycle clears them, which drops a dwell of the old run.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q           <= 1'b0;
      counted_detection_q <= 1'b0;
      dwells_q            <= '0;
      detections_q        <= '0;
    end else begin
      counted_q           <= decide;
      counted_detection_q <= decide && detected;
      if (beat_start_q) begin
        dwells_q     <= '0;
        detections_q <= '0;
      end else begin
        if (counted_q && (dwells_q != '1)) begin
          dwells_q <= dwells_q + 1'b1;
        end
        if (counted_detection_q && (detections_q != '1)) begin
          detections_q <= detections_q + 1'b1;
        end
      end
    end
  end

  // Noise estimate
  // Dwell 0 sets Z, and every later search dwell moves it after its own comparison. The update
  // is 43 bits wide, so its subtraction and its addition are each split over two stages at
  // bit 21. A decided dwell always completes its update, and the estimate survives a run start
  // until dwell 0 of the new run sets it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_s1_q        <= 1'b0;
      update_s1_q     <= 1'b0;
      update_s2_q     <= 1'b0;
      update_s3_q     <= 1'b0;
      update_s4_q     <= 1'b0;
      update_s5_q     <= 1'b0;
      noise_changed_q <= 1'b0;
      bit_issue_q     <= 1'b0;
      noise_q         <= '0;
    end else begin
      bit_issue_q     <= noise_changed_q;
      set_s1_q        <= decide && first_dwell_q;
      update_s1_q     <= decide && searching && !first_dwell_q;
      update_s2_q     <= update_s1_q;
      update_s3_q     <= update_s2_q;
      update_s4_q     <= update_s3_q;
      update_s5_q     <= update_s4_q;
      noise_changed_q <= set_s1_q || update_s5_q;
      if (set_s1_q) begin
        noise_q <= level_s1_q;
      end else if (update_s5_q) begin
        noise_q <= noise_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      level_s1_q <= dwell_level;
      difference_low_s1_q <= {1'b0, dwell_level[NOISE_LOW_W-1:0]}
          - {1'b0, noise_q[NOISE_LOW_W-1:0]};
      level_high_s1_q <= dwell_level[ACQ_NOISE_W-1:NOISE_LOW_W];
      noise_high_s1_q <= noise_q[ACQ_NOISE_W-1:NOISE_LOW_W];
    end
    if (update_s1_q) begin
      difference_s2_q <= {
        (NOISE_HIGH_W + 1)'(level_high_s1_q) - (NOISE_HIGH_W + 1)'(noise_high_s1_q)
            - (NOISE_HIGH_W + 1)'(difference_low_s1_q[NOISE_LOW_W]),
        difference_low_s1_q[NOISE_LOW_W-1:0]
      };
    end
    if (update_s2_q) begin
      step_s3_q <= difference_s2_q >>> settings_q.noise_shift;
    end
    if (update_s3_q) begin
      sum_low_s4_q   <= {1'b0, noise_q[NOISE_LOW_W-1:0]} + {1'b0, step_s3_q[NOISE_LOW_W-1:0]};
      step_high_s4_q <= step_s3_q[DIFFERENCE_W-1:NOISE_LOW_W];
    end
  end

  assign noise_next = {
    NOISE_HIGH_W'($signed(
        {1'b0, noise_q[ACQ_NOISE_W-1:NOISE_LOW_W]}
    ) + step_high_s4_q + $signed(
        {1'b0, sum_low_s4_q[NOISE_LOW_W]}
    )),
    sum_low_s4_q[NOISE_LOW_W-1:0]
  };

  // Thresholds
  // E * 2^16 > F * Z holds exactly when E > (F * Z) >> 16, and Q * 31M * 2^16 <= B * Z * N
  // exactly when Q * 31M <= (B * Z * N) >> 16, so we keep only the shifted products. One
  // multiplier forms F * Z, then B * Z a cycle later, and B * Z * N when B * Z comes out. Z moves
  // at most once a dwell, so the three never meet. A run start changes the factors and drops any
  // product in flight.
  assign products_flush = beat_start_q;

  always_comb begin
    product_issue = 1'b1;
    product_x = THRESHOLD_X_W'(noise_q);
    product_y = settings_q.detect_factor;
    product_tag = PRODUCT_DETECT;
    if (bit_issue_q) begin
      product_y   = settings_q.bit_factor;
      product_tag = PRODUCT_BIT;
    end else if (product_valid && (product_result_tag == PRODUCT_BIT)) begin
      product_x   = product_result[THRESHOLD_X_W-1:0];
      product_y   = FACTOR_W'(length_q);
      product_tag = PRODUCT_LENGTH;
    end else if (!noise_changed_q) begin
      product_issue = 1'b0;
    end
  end

  tbs_acquisition_multiply #(
      .X_W  (THRESHOLD_X_W),
      .Y_W  (FACTOR_W),
      .TAG_W($bits(product_e))
  ) u_threshold_product (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (products_flush),
      .issue_valid   (product_issue),
      .issue_x       (product_x),
      .issue_y       (product_y),
      .issue_tag     (product_tag),
      .result_valid  (product_valid),
      .result_tag    (product_result_tag),
      .result_product(product_result),
      .busy          (product_busy)
  );

  // A decision that moves Z withdraws the thresholds until the bit threshold of the new Z lands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detect_threshold_q <= '0;
      bit_threshold_q    <= '0;
      detect_ready_q     <= 1'b0;
      thresholds_ready_q <= 1'b0;
    end else begin
      if ((decide && searching) || beat_start_q) begin
        detect_ready_q     <= 1'b0;
        thresholds_ready_q <= 1'b0;
      end else if (product_valid) begin
        if (product_result_tag == PRODUCT_DETECT) begin
          detect_ready_q <= 1'b1;
        end
        if (product_result_tag == PRODUCT_LENGTH) begin
          thresholds_ready_q <= 1'b1;
        end
      end
      if (product_valid && (product_result_tag == PRODUCT_DETECT)) begin
        detect_threshold_q <= ACQ_NOISE_W'(product_result >> THRESHOLD_SHIFT);
      end
      if (product_valid && (product_result_tag == PRODUCT_LENGTH)) begin
        bit_threshold_q <= product_result[LENGTH_PRODUCT_W-1:THRESHOLD_SHIFT];
      end
    end
  end

  // Lock
  // Lock rises only once the thresholds of the final Z are in place. Z never moves in lock, so
  // every prompt finds its bit threshold ready and goes straight into the product.
  assign lock_clear = !control_acquisition_enable || beat_start_q;
  assign lock_rise = lock_wait_q && thresholds_ready_q;
  assign loss = lock_q && compare_s2_q && miss_s2_q && !run_forgiven && loss_reached;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_s1_q   <= 1'b0;
      lock_s2_q   <= 1'b0;
      lock_s3_q   <= 1'b0;
      lock_wait_q <= 1'b0;
      lock_q      <= 1'b0;
      align_q     <= '0;
      phase_q     <= '0;
    end else if (lock_clear) begin
      lock_s1_q   <= 1'b0;
      lock_s2_q   <= 1'b0;
      lock_s3_q   <= 1'b0;
      lock_wait_q <= 1'b0;
      lock_q      <= 1'b0;
      align_q     <= '0;
      if (beat_start_q) begin
        phase_q <= '0;
      end
    end else begin
      lock_s1_q <= decide && lock_now;
      lock_s2_q <= lock_s1_q;
      lock_s3_q <= lock_s2_q;
      align_q   <= '0;
      if (lock_s3_q) begin
        lock_wait_q <= 1'b1;
      end else if (lock_rise) begin
        lock_wait_q <= 1'b0;
      end
      if (lock_rise) begin
        lock_q <= 1'b1;
        phase_q <= phase_s3_q;
        align_q.valid <= 1'b1;
        align_q.half_sample <= phase_s3_q[0];
        align_q.bin_delta     <= (phase_s3_q[ACQ_PHASE_W-1:1] == '0) ? '0
            : BIN_IDX_W'(length_q - CODE_LEN_W'(phase_s3_q[ACQ_PHASE_W-1:1]));
      end else if (loss) begin
        lock_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      phase_sum_s1_q <= (ACQ_PHASE_W + 1)'(base_phase_q)
          + (ACQ_PHASE_W + 1)'(searching ? energy_winner : held_lane_q);
    end
    if (lock_s1_q) begin
      phase_s2_q <= reduce_phase(phase_sum_s1_q, period_half_chips_q);
    end
    if (lock_s2_q) begin
      phase_s3_q <= ACQ_PHASE_W'(reduce_phase(phase_s2_q, period_half_chips_q));
    end
  end

  // Loss count
  assign prompt_issue = tracking_acquisition_prompt.valid && lock_q;

  // Miss runs under a pattern
  // Every decided period extends or ends the run of misses, with or without a pattern. Under a
  // pattern a run adds nothing to the loss count until it passes P_S + 1, and then the count
  // takes the whole run at once.
  assign miss_run_next = (miss_run_q == '1) ? miss_run_q : miss_run_q + 1'b1;
  assign run_forgiven = pattern_q && (miss_run_next <= run_limit_q);
  assign loss_reached = pattern_q ? (miss_run_next >= RUN_W'(loss_count))
      : (count_q + 1'b1 >= loss_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_run_q <= '0;
    end else if (lock_clear) begin
      miss_run_q <= '0;
    end else if (lock_q && compare_s2_q) begin
      miss_run_q <= miss_s2_q ? miss_run_next : '0;
    end
  end

  // The capture of the period's last chip rides along as the product's tag
  tbs_acquisition_multiply #(
      .X_W  (PROMPT_POWER_W),
      .Y_W  (WEIGHT_W),
      .TAG_W($bits(capture_mark_t))
  ) u_prompt_product (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (lock_clear),
      .issue_valid   (prompt_issue),
      .issue_x       (tracking_acquisition_prompt.power),
      .issue_y       (segment_weight_q),
      .issue_tag     (tracking_acquisition_prompt.capture),
      .result_valid  (prompt_result_valid),
      .result_tag    (prompt_result_capture),
      .result_product(prompt_product),
      .busy          (prompt_busy)
  );

  assign prompt_scaled = COMPARE_W'(prompt_product);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_s1_q <= 1'b0;
      compare_s2_q <= 1'b0;
      misses_q     <= '0;
    end else if (lock_clear) begin
      compare_s1_q <= 1'b0;
      compare_s2_q <= 1'b0;
      if (beat_start_q) begin
        misses_q <= '0;
      end
    end else begin
      compare_s1_q <= prompt_result_valid && lock_q;
      compare_s2_q <= compare_s1_q && lock_q;
      if (lock_q && compare_s2_q && miss_s2_q && (misses_q != '1)) begin
        misses_q <= misses_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prompt_result_valid) begin
      high_less_s1_q <= prompt_scaled[COMPARE_W-1:COMPARE_LOW_W]
          < bit_threshold_q[COMPARE_W-1:COMPARE_LOW_W];
      high_equal_s1_q <= prompt_scaled[COMPARE_W-1:COMPARE_LOW_W]
          == bit_threshold_q[COMPARE_W-1:COMPARE_LOW_W];
      low_not_greater_s1_q <= prompt_scaled[COMPARE_LOW_W-1:0]
          <= bit_threshold_q[COMPARE_LOW_W-1:0];
    end
    if (compare_s1_q) begin
      miss_s2_q <= high_less_s1_q || (high_equal_s1_q && low_not_greater_s1_q);
    end
  end

  always_ff @(posedge clk) begin
    if (prompt_result_valid) begin
      capture_s1_q <= prompt_result_capture;
    end
    if (compare_s1_q) begin
      capture_s2_q <= capture_s1_q;
    end
  end

  // Verdict line
  // Every prompt gets a verdict for the loops, decided or not, in the cycle its decision would
  // leave. The line is not flushed by a loss, because the loops still wait for their verdicts
  // until the run restarts.
  logic [  VERDICT_STAGES-1:0] line_valid_q;
  logic [RUN_PERIOD_LOW_W-1:0] line_period_q[VERDICT_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else if (flush) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= {line_valid_q[VERDICT_STAGES-2:0], tracking_acquisition_prompt.valid};
    end
  end

  always_ff @(posedge clk) begin
    line_period_q[0] <= tracking_acquisition_prompt.run_period_low;
    for (int stage = 1; stage < VERDICT_STAGES; stage++) begin
      line_period_q[stage] <= line_period_q[stage-1];
    end
  end

  // Decisions for control
  // Every tested period goes out with the run period of its last chip, the loss itself
  // included, and with its capture when that chip lies in one. The miss runs need them all.
  logic period_tested;
  logic line_last_valid;
  logic [RUN_PERIOD_LOW_W-1:0] line_last_period;

  assign line_last_valid = line_valid_q[VERDICT_STAGES-1];
  assign line_last_period = line_period_q[VERDICT_STAGES-1];
  assign period_tested = lock_q && compare_s2_q && !lock_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquisition_control_period          <= '0;
      acquisition_tracking_verdict_valid  <= 1'b0;
      acquisition_tracking_verdict_miss   <= 1'b0;
      acquisition_tracking_verdict_period <= '0;
    end else begin
      acquisition_control_period.valid   <= period_tested;
      acquisition_tracking_verdict_valid <= line_last_valid && !flush;
      if (period_tested) begin
        acquisition_control_period.in_capture     <= capture_s2_q.valid;
        acquisition_control_period.tag            <= capture_s2_q.tag;
        acquisition_control_period.miss           <= miss_s2_q;
        acquisition_control_period.run_period_low <= line_last_period;
      end
      if (line_last_valid) begin
        acquisition_tracking_verdict_miss   <= period_tested && miss_s2_q;
        acquisition_tracking_verdict_period <= line_last_period;
      end
    end
  end

  // Status
  // The deciding dwell moves the state to LOCKED about 25 cycles before lock and its phase are
  // loaded. The status keeps the state and count from before that dwell until lock rises, so
  // software never reads the locked state without its phase and code lock.
  assign lock_shown = (state_q != ACQ_LOCKED) || lock_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_state_q <= ACQ_IDLE;
      shown_count_q <= '0;
    end else if (state_q != ACQ_LOCKED) begin
      shown_state_q <= state_q;
      shown_count_q <= count_q;
    end
  end

  always_comb begin
    acquisition_control_status.state = lock_shown ? state_q : shown_state_q;
    acquisition_control_status.run_count = lock_shown ? count_q : shown_count_q;
    acquisition_control_status.phase = phase_q;
    acquisition_control_status.noise = (noise_q[ACQ_NOISE_W-1:NOISE_FRAC_W+32] != '0) ? '1
        : noise_q[NOISE_FRAC_W+:32];
    acquisition_control_status.dwells = dwells_q;
    acquisition_control_status.detections = detections_q;
    acquisition_control_status.misses = misses_q;
  end

  assign acquisition_resampler_align = align_q;
  assign acquisition_control_lock = lock_q;

endmodule
