// Code-phase acquisition
//
// On a run-start beat we search slot 0's code over 32 half-chip phases a dwell, correlating
// 31-chip segments and adding their energies over M segments. After each dwell the energies
// are compared with the detect threshold, derived from a smoothed noise estimate, and a detection
// is verified on the same phase until the run count reaches the lock count. In lock we hand the
// phase to the resampler once and count missed code periods from the tracking loops' prompt
// powers against the bit threshold.
module tbs_acquisition
  import tbs_pkg::*;
#(
    localparam int unsigned TAKE_W = $clog2(CHIP_LANES + 1),
    localparam int unsigned LANE_W = $clog2(ACQ_LANES)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Only the mode, the code length and slot 0 are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t                       control_run_cfg,
    input  loop_cfg_t                      control_loop_cfg,
    input  logic                           control_acquisition_enable,
    input  sample_beat_t                   ingress_derotator_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  prompt_power_t                  tracking_acquisition_prompt,
    output logic                           acquisition_codegen_restart,
    output logic          [SLOT_IDX_W-1:0] acquisition_codegen_slot,
    output logic          [    TAKE_W-1:0] acquisition_codegen_take,
    input  code_chip_e    [CHIP_LANES-1:0] codegen_acquisition_chip,
    input  logic                           codegen_acquisition_valid,
    output acq_align_t                     acquisition_resampler_align,
    output logic                           acquisition_control_lock,
    output acq_status_t                    acquisition_control_status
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
  localparam int unsigned DETECT_PRODUCT_W = 64 + FACTOR_W;
  localparam int unsigned LENGTH_PRODUCT_W = 64 + CODE_LEN_W;
  localparam int unsigned PROMPT_PRODUCT_W = 64 + WEIGHT_W;
  localparam int unsigned COMPARE_W = PROMPT_PRODUCT_W;
  localparam int unsigned COMPARE_HALF_W = COMPARE_W / 2;
  localparam int unsigned DETECTIONS_W = 16;
  localparam int unsigned MISSES_W = 16;
  localparam int unsigned DWELLS_W = 32;
  localparam int unsigned PROMPT_QUEUE = 2;

  // Replica advance over a gap: 32 chips keep the phase for a verification dwell, and 16 move
  // the next search dwell 32 half chips on
  localparam int unsigned VERIFY_GAP_CHIPS = ACQ_GAP_SLOTS;
  localparam int unsigned SEARCH_GAP_CHIPS = ACQ_SLIP_CHIPS;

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
  logic [CODE_LEN_W-1:0] length_q;
  logic [ACQ_PHASE_W:0] run_period;
  logic [ACQ_PHASE_W:0] period_half_chips_q;
  logic [ACQ_PHASE_W-1:0] search_phase_step_q;
  logic [SEGMENTS_W-1:0] segments;
  logic [7:0] lock_count;
  logic [7:0] loss_count;
  logic [WEIGHT_W-1:0] segment_weight;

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
  /* verilator lint_on UNUSEDSIGNAL */

  // Search state
  acq_state_e state_q;
  logic first_dwell_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic decision_pending_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANE_W-1:0] held_lane_q;
  logic [7:0] count_q;
  logic [ACQ_PHASE_W-1:0] base_phase_q;
  logic [DWELLS_W-1:0] dwells_q;
  logic [DETECTIONS_W-1:0] detections_q;
  logic [MISSES_W-1:0] misses_q;

  // Decision
  logic decide;
  logic searching;
  logic detected;
  logic [7:0] run_next;
  logic lock_now;
  logic to_verify;
  logic [ACQ_ENERGY_W-1:0] dwell_mean;

  // Noise estimate
  logic [ACQ_NOISE_W-1:0] noise_q;
  logic update_s1_q;
  logic signed [ACQ_NOISE_W:0] difference_s1_q;
  logic update_s2_q;
  logic signed [ACQ_NOISE_W:0] step_s2_q;
  logic noise_changed_q;

  // Thresholds
  logic detect_result_valid;
  logic [DETECT_PRODUCT_W-1:0] detect_product;
  logic bit_result_valid;
  // B * Z stays below 2^58, so its top bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DETECT_PRODUCT_W-1:0] bit_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic length_result_valid;
  logic [LENGTH_PRODUCT_W-1:0] length_product;
  logic [ACQ_NOISE_W-1:0] detect_threshold_q;
  logic [COMPARE_W-1:0] bit_threshold_q;
  logic thresholds_ready_q;

  // Lock and loss count
  logic lock_s1_q;
  logic [ACQ_PHASE_W:0] phase_sum_s1_q;
  logic lock_s2_q;
  logic [ACQ_PHASE_W-1:0] phase_s2_q;
  logic lock_q;
  acq_align_t align_q;
  logic [ACQ_PHASE_W-1:0] phase_q;
  logic [1:0] prompt_count_q;
  logic [PROMPT_POWER_W-1:0] prompt_power_q[PROMPT_QUEUE];
  logic prompt_push;
  logic prompt_issue;
  logic prompt_slot;
  logic prompt_result_valid;
  logic [PROMPT_PRODUCT_W-1:0] prompt_product;
  logic compare_s1_q;
  logic high_less_s1_q;
  logic high_equal_s1_q;
  logic low_not_greater_s1_q;
  logic compare_s2_q;
  logic miss_s2_q;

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
  assign run_period = {control_run_cfg.code_length, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_q          <= '0;
      length_q            <= CODE_LEN_W'(CODE_LEN_MIN);
      period_half_chips_q <= (ACQ_PHASE_W + 1)'(2 * CODE_LEN_MIN);
      search_phase_step_q <= '0;
    end else if (beat_start_q) begin
      settings_q <= control_loop_cfg.acq;
      length_q <= control_run_cfg.code_length;
      period_half_chips_q <= run_period;
      search_phase_step_q <= wrap_phase(
          (ACQ_PHASE_W + 2)'(2 * (ACQ_GAP_SLOTS - SEARCH_GAP_CHIPS)), run_period
      );
    end
  end

  assign segments = (settings_q.segments == '0) ? SEGMENTS_W'(1) : settings_q.segments;
  assign lock_count = (settings_q.lock_count == '0) ? 8'd1 : settings_q.lock_count;
  assign loss_count = (settings_q.loss_count == '0) ? 8'd1 : settings_q.loss_count;
  assign segment_weight = (WEIGHT_W'(segments) << 5) - WEIGHT_W'(segments);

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

  assign replica_skip = decide && !lock_now;
  assign replica_skip_chips = to_verify ? REPLICA_POINTER_W'(VERIFY_GAP_CHIPS)
      : REPLICA_POINTER_W'(SEARCH_GAP_CHIPS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= ACQ_IDLE;
      first_dwell_q      <= 1'b0;
      decision_pending_q <= 1'b0;
      held_lane_q        <= '0;
      count_q            <= '0;
      base_phase_q       <= '0;
      dwells_q           <= '0;
      detections_q       <= '0;
    end else if (!control_acquisition_enable) begin
      state_q            <= ACQ_IDLE;
      decision_pending_q <= 1'b0;
    end else if (beat_start_q) begin
      state_q <= beat_tracking_q ? ACQ_SEARCH : ACQ_IDLE;
      first_dwell_q <= 1'b1;
      decision_pending_q <= 1'b0;
      held_lane_q <= '0;
      count_q <= '0;
      base_phase_q <= wrap_phase((ACQ_PHASE_W + 2)'(2 * ACQ_FIRST_SLOT), run_period);
      dwells_q <= '0;
      detections_q <= '0;
    end else begin
      if ((end_a || end_b) && (end_segment == segments - 1'b1)) begin
        decision_pending_q <= 1'b1;
      end else if (decide) begin
        decision_pending_q <= 1'b0;
      end

      if (decide) begin
        first_dwell_q <= 1'b0;
        if (dwells_q != '1) begin
          dwells_q <= dwells_q + 1'b1;
        end
        if (detected && (detections_q != '1)) begin
          detections_q <= detections_q + 1'b1;
        end
        if (searching && detected) begin
          held_lane_q <= energy_winner;
        end

        if (lock_now) begin
          state_q <= ACQ_LOCKED;
          count_q <= '0;
        end else if (to_verify) begin
          state_q <= ACQ_VERIFY;
          count_q <= run_next;
        end else begin
          state_q <= ACQ_SEARCH;
          count_q <= '0;
          base_phase_q <= wrap_phase(
              (ACQ_PHASE_W + 2)'(base_phase_q) + (ACQ_PHASE_W + 2)'(search_phase_step_q),
              period_half_chips_q
          );
        end
      end else if (lock_q && compare_s2_q) begin
        // Lock falls when the count reaches the loss count, which is at most 255, so the
        // count cannot wrap
        if (!miss_s2_q) begin
          count_q <= '0;
        end else begin
          count_q <= count_q + 1'b1;
        end
        if (miss_s2_q && (count_q + 1'b1 >= loss_count)) begin
          state_q <= ACQ_IDLE;
        end
      end
    end
  end

  // Noise estimate
  // Dwell 0 sets Z, and every later search dwell moves it after its own comparison. The
  // estimate survives a run start until dwell 0 of the new run sets it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_q         <= '0;
      update_s1_q     <= 1'b0;
      update_s2_q     <= 1'b0;
      noise_changed_q <= 1'b0;
    end else begin
      update_s1_q     <= decide && searching && !first_dwell_q;
      update_s2_q     <= update_s1_q && !flush;
      noise_changed_q <= 1'b0;
      if (decide && first_dwell_q) begin
        noise_q         <= ACQ_NOISE_W'(dwell_mean) << NOISE_FRAC_W;
        noise_changed_q <= 1'b1;
      end else if (update_s2_q && !flush) begin
        noise_q         <= ACQ_NOISE_W'($signed({1'b0, noise_q}) + step_s2_q);
        noise_changed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      difference_s1_q <= $signed({1'b0, ACQ_NOISE_W'(dwell_mean) << NOISE_FRAC_W}) -
          $signed({1'b0, noise_q});
    end
    if (update_s1_q) begin
      step_s2_q <= difference_s1_q >>> settings_q.noise_shift;
    end
  end

  // Thresholds
  // E * 2^16 > F * Z holds exactly when E > (F * Z) >> 16, and Q * 31M * 2^16 <= B * Z * N
  // exactly when Q * 31M <= (B * Z * N) >> 16, so we keep only the shifted products.
  tbs_acquisition_multiply #(
      .X_W(ACQ_NOISE_W),
      .Y_W(FACTOR_W)
  ) u_detect_product (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid   (noise_changed_q),
      .issue_x       (noise_q),
      .issue_y       (settings_q.detect_factor),
      .result_valid  (detect_result_valid),
      .result_product(detect_product)
  );

  tbs_acquisition_multiply #(
      .X_W(ACQ_NOISE_W),
      .Y_W(FACTOR_W)
  ) u_bit_product (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid   (noise_changed_q),
      .issue_x       (noise_q),
      .issue_y       (settings_q.bit_factor),
      .result_valid  (bit_result_valid),
      .result_product(bit_product)
  );

  tbs_acquisition_multiply #(
      .X_W(64),
      .Y_W(CODE_LEN_W)
  ) u_length_product (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid   (bit_result_valid),
      .issue_x       (bit_product[63:0]),
      .issue_y       (length_q),
      .result_valid  (length_result_valid),
      .result_product(length_product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detect_threshold_q <= '0;
      bit_threshold_q    <= '0;
      thresholds_ready_q <= 1'b0;
    end else begin
      if (noise_changed_q) begin
        thresholds_ready_q <= 1'b0;
      end else if (length_result_valid) begin
        thresholds_ready_q <= 1'b1;
      end
      if (detect_result_valid) begin
        detect_threshold_q <= ACQ_NOISE_W'(detect_product >> THRESHOLD_SHIFT);
      end
      if (length_result_valid) begin
        bit_threshold_q <= COMPARE_W'(length_product >> THRESHOLD_SHIFT);
      end
    end
  end

  // Lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_s1_q <= 1'b0;
      lock_s2_q <= 1'b0;
      lock_q    <= 1'b0;
      align_q   <= '0;
      phase_q   <= '0;
    end else if (!control_acquisition_enable || beat_start_q) begin
      lock_s1_q <= 1'b0;
      lock_s2_q <= 1'b0;
      lock_q    <= 1'b0;
      align_q   <= '0;
      if (beat_start_q) begin
        phase_q <= '0;
      end
    end else begin
      lock_s1_q <= decide && lock_now;
      lock_s2_q <= lock_s1_q;
      align_q   <= '0;
      if (lock_s2_q) begin
        lock_q <= 1'b1;
        phase_q <= phase_s2_q;
        align_q.valid <= 1'b1;
        align_q.half_sample <= phase_s2_q[0];
        align_q.bin_delta     <= (phase_s2_q[ACQ_PHASE_W-1:1] == '0) ? '0
            : BIN_IDX_W'(length_q - CODE_LEN_W'(phase_s2_q[ACQ_PHASE_W-1:1]));
      end else if (compare_s2_q && miss_s2_q && (count_q + 1'b1 >= loss_count)) begin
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
      phase_s2_q <= wrap_phase((ACQ_PHASE_W + 2)'(phase_sum_s1_q), period_half_chips_q);
    end
  end

  // Loss count
  // Prompts queue here while a noise update is still reaching the bit threshold. A lock at a
  // search dwell has its threshold about ten cycles after lock rises, and prompts come at least
  // N/2 cycles apart, so two entries are enough.
  assign prompt_push  = tracking_acquisition_prompt.valid && lock_q;
  assign prompt_issue = (prompt_count_q != '0) && thresholds_ready_q;
  assign prompt_slot  = (prompt_count_q - 2'(prompt_issue)) == 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_count_q <= '0;
      compare_s1_q   <= 1'b0;
      compare_s2_q   <= 1'b0;
      misses_q       <= '0;
    end else if (!control_acquisition_enable || beat_start_q) begin
      prompt_count_q <= '0;
      compare_s1_q   <= 1'b0;
      compare_s2_q   <= 1'b0;
      if (beat_start_q) begin
        misses_q <= '0;
      end
    end else begin
      prompt_count_q <= prompt_count_q + 2'(prompt_push) - 2'(prompt_issue);
      compare_s1_q   <= prompt_result_valid && lock_q;
      compare_s2_q   <= compare_s1_q && lock_q;
      if (lock_q && compare_s2_q && miss_s2_q && (misses_q != '1)) begin
        misses_q <= misses_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prompt_issue) begin
      prompt_power_q[0] <= prompt_power_q[1];
    end
    if (prompt_push) begin
      prompt_power_q[prompt_slot] <= tracking_acquisition_prompt.power;
    end
  end

  tbs_acquisition_multiply #(
      .X_W(PROMPT_POWER_W),
      .Y_W(WEIGHT_W)
  ) u_prompt_product (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid   (prompt_issue),
      .issue_x       (prompt_power_q[0]),
      .issue_y       (segment_weight),
      .result_valid  (prompt_result_valid),
      .result_product(prompt_product)
  );

  always_ff @(posedge clk) begin
    if (prompt_result_valid) begin
      high_less_s1_q <= prompt_product[COMPARE_W-1:COMPARE_HALF_W]
          < bit_threshold_q[COMPARE_W-1:COMPARE_HALF_W];
      high_equal_s1_q <= prompt_product[COMPARE_W-1:COMPARE_HALF_W]
          == bit_threshold_q[COMPARE_W-1:COMPARE_HALF_W];
      low_not_greater_s1_q <= prompt_product[COMPARE_HALF_W-1:0]
          <= bit_threshold_q[COMPARE_HALF_W-1:0];
    end
    if (compare_s1_q) begin
      miss_s2_q <= high_less_s1_q || (high_equal_s1_q && low_not_greater_s1_q);
    end
  end

  // Status
  always_comb begin
    acquisition_control_status.state = state_q;
    acquisition_control_status.run_count = count_q;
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
