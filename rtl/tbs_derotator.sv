// Carrier NCO and derotator
//
// A 32-bit phase accumulator gives each of the four lanes its own phase, which indexes a
// quarter-wave sine table read at the angle and at its mirror. The quadrant sorts the products
// of each rail into the sine and cosine terms of the rotation, and the result is rounded, clamped
// to the chip range and counted if the clamp changed it. The phase restarts on run_start beats
// and advances only on valid beats.
module tbs_derotator
  import tbs_pkg::*;
  import tbs_sine_table_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // Only the mode and carrier words of the run configuration act here
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t            control_run_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed  [31:0] tracking_derotator_freq,
    input  logic         [31:0] tracking_derotator_phase,
    input  logic                tracking_derotator_update,
    input  sample_beat_t        ingress_derotator_beat,
    output sample_beat_t        derotator_resampler_beat
);

  localparam int unsigned PHASE_W = 32;
  localparam int unsigned INDEX_W = 12;
  localparam int unsigned ANGLE_W = 10;
  localparam int unsigned QUADRANT_W = INDEX_W - ANGLE_W;
  localparam int unsigned INDEX_LSB = PHASE_W - INDEX_W;
  localparam int unsigned MAGNITUDE_W = SINE_W;
  localparam int unsigned PRODUCT_W = CHIP_W + MAGNITUDE_W + 1;
  localparam int unsigned SPLIT_W = MAGNITUDE_W / 2;
  localparam int unsigned PARTIAL_W = CHIP_W + SPLIT_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned ROUND_SHIFT = 13;
  localparam int unsigned ROUNDED_W = SUM_W - ROUND_SHIFT;
  localparam int unsigned ANGLES = 1 << ANGLE_W;
  localparam int unsigned ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam int unsigned SCALE_FACTOR = 5793;
  localparam int unsigned SCALE_W = MAGNITUDE_W + ROUND_SHIFT;
  localparam int unsigned SAMPLE_LANES = SAMPLES_PER_CYCLE;
  localparam int unsigned RAILS = 2 * SAMPLE_LANES;

  typedef logic [MAGNITUDE_W-1:0] magnitude_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef partial_t [1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic logic signed [CHIP_W-1:0] clamp_chip(input logic signed [ROUNDED_W-1:0] value);
    if (value > ROUNDED_W'(CHIP_MAX)) begin
      return CHIP_W'(CHIP_MAX);
    end else if (value < ROUNDED_W'(CHIP_MIN)) begin
      return CHIP_W'(CHIP_MIN);
    end
    return value[CHIP_W-1:0];
  endfunction

  // A product is kept as two partial products, one per half of the table value, and is
  // negated by complementing both. The two missing +1 of each negation are added with the
  // rounding constant.
  function automatic sum_t signed_term(input product_t product, input logic negate);
    sum_t high;
    sum_t low;
    high = SUM_W'(product[1]) <<< SPLIT_W;
    low  = SUM_W'(product[0]);
    return negate ? ~high + ~low : high + low;
  endfunction

  function automatic sum_t round_term(input logic first_negate, input logic second_negate);
    return SUM_W'(ROUND_HALF) | ((SUM_W'(first_negate) + SUM_W'(second_negate)) << 1);
  endfunction

  function automatic product_t partial_products(input logic signed [CHIP_W-1:0] sample,
                                                input magnitude_t magnitude);
    partial_products[1] = sample * $signed({1'b0, magnitude[MAGNITUDE_W-1:SPLIT_W]});
    partial_products[0] = sample * $signed({1'b0, magnitude[SPLIT_W-1:0]});
  endfunction

  logic tracking_mode;

  assign tracking_mode = control_run_cfg.mode == MODE_TRACKING;

  // Frequency correction
  // A correction presented with update in cycle t is in force for every beat that enters from
  // cycle t+2 on. Both corrections act in tracking mode only and are cleared in shared-reference
  // mode, so the programmed words stay exact there. Three steps are kept in a register of their
  // own, so that every lane phase below is a three-input add.
  logic [PHASE_W-1:0] freq_correction_q;
  logic [PHASE_W-1:0] freq_q;
  logic [PHASE_W-1:0] freq_triple_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_correction_q <= '0;
      freq_q            <= '0;
      freq_triple_q     <= '0;
    end else begin
      if (!tracking_mode) begin
        freq_correction_q <= '0;
      end else if (tracking_derotator_update) begin
        freq_correction_q <= tracking_derotator_freq;
      end
      freq_q <= control_run_cfg.carrier_freq + freq_correction_q;
      freq_triple_q <= control_run_cfg.carrier_freq + (control_run_cfg.carrier_freq << 1) +
          freq_correction_q + (freq_correction_q << 1);
    end
  end

  // Phase correction
  // The sum is formed from registers alone, and the beat's valid only picks the result. It is
  // kept as a net, or synthesis gates the adder's inputs with the late valid.
  logic               phase_update_q;
  logic [PHASE_W-1:0] phase_step_q;
  logic [PHASE_W-1:0] phase_pending_q;
  (* keep *)
  logic [PHASE_W-1:0] phase_pending_sum;

  assign phase_pending_sum = phase_pending_q + phase_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_update_q  <= 1'b0;
      phase_step_q    <= '0;
      phase_pending_q <= '0;
    end else begin
      phase_update_q <= tracking_mode && tracking_derotator_update;
      if (tracking_derotator_update) begin
        phase_step_q <= tracking_derotator_phase;
      end
      if (!tracking_mode) begin
        phase_pending_q <= '0;
      end else if (phase_update_q) begin
        phase_pending_q <= ingress_derotator_beat.valid ? phase_step_q : phase_pending_sum;
      end else if (ingress_derotator_beat.valid) begin
        phase_pending_q <= '0;
      end
    end
  end

  // Lane phases
  // Both bases are summed, and the beat's run start only picks one of the two results, because
  // it arrives late from the ingress. The sums are kept apart, or synthesis moves the choice back
  // in front of the adders.
  logic [PHASE_W-1:0] phase_q;
  logic [PHASE_W-1:0] start_phase_q;
  logic [PHASE_W-1:0] phase_next;
  logic [SAMPLE_LANES-1:0][PHASE_W-1:0] lane_step;
  logic [SAMPLE_LANES-1:0][PHASE_W-1:0] lane_phase;
  logic [PHASE_W-1:0] beat_step;
  (* keep *)
  logic [SAMPLE_LANES:0][PHASE_W-1:0] running_phase;
  (* keep *)
  logic [SAMPLE_LANES:0][PHASE_W-1:0] restarted_phase;

  assign lane_step[0] = phase_pending_q;
  assign lane_step[1] = phase_pending_q + freq_q;
  assign lane_step[2] = phase_pending_q + (freq_q << 1);
  assign lane_step[3] = phase_pending_q + freq_triple_q;
  assign beat_step = phase_pending_q + (freq_q << 2);

  for (genvar lane = 0; lane <= SAMPLE_LANES; lane++) begin : g_phase
    logic [PHASE_W-1:0] step;

    if (lane < SAMPLE_LANES) begin : g_lane
      assign step = lane_step[lane];
    end else begin : g_beat
      assign step = beat_step;
    end

    assign running_phase[lane]   = phase_q + step;
    assign restarted_phase[lane] = start_phase_q + step;
  end

  // The run's start phase is copied every cycle, and it has no reset, so that it holds the
  // programmed phase from the first cycle after a reset (which lasts at least two clocks).
  // Control loads the run configuration at least three cycles before the run's first beat
  // reaches the derotator.
  always_ff @(posedge clk) begin
    start_phase_q <= control_run_cfg.carrier_phase;
  end

  always_comb begin
    for (int lane = 0; lane < SAMPLE_LANES; lane++) begin
      lane_phase[lane] = ingress_derotator_beat.run_start ? restarted_phase[lane]
          : running_phase[lane];
    end
    phase_next = ingress_derotator_beat.run_start ? restarted_phase[SAMPLE_LANES]
        : running_phase[SAMPLE_LANES];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (ingress_derotator_beat.valid) begin
      phase_q <= phase_next;
    end
  end

  // Stage 1: table index
  logic                                            valid_s1;
  logic                                            run_start_s1;
  logic                                            scale_s1;
  logic         [      TIME_W-1:0]                 time_s1;
  logic         [CLIP_COUNT_W-1:0]                 clip_s1;
  chip_sample_t [SAMPLE_LANES-1:0]                 sample_s1;
  logic         [SAMPLE_LANES-1:0][QUADRANT_W-1:0] quadrant_s1;
  (* keep *)
  logic         [SAMPLE_LANES-1:0][   ANGLE_W-1:0] rising_angle_s1;
  (* keep *)
  logic         [SAMPLE_LANES-1:0][   ANGLE_W-1:0] falling_angle_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1     <= 1'b0;
      run_start_s1 <= 1'b0;
      scale_s1     <= 1'b0;
    end else begin
      valid_s1 <= ingress_derotator_beat.valid;
      if (ingress_derotator_beat.valid) begin
        run_start_s1 <= ingress_derotator_beat.run_start;
        scale_s1     <= tracking_mode;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_derotator_beat.valid) begin
      time_s1   <= ingress_derotator_beat.time_stamp;
      clip_s1   <= ingress_derotator_beat.clip_count;
      sample_s1 <= ingress_derotator_beat.sample;
      for (int lane = 0; lane < SAMPLE_LANES; lane++) begin
        quadrant_s1[lane] <= lane_phase[lane][PHASE_W-1-:QUADRANT_W];
      end
    end
  end

  // Each table read gets its own copy of the angle, so that no flop drives two table decoders
  always_ff @(posedge clk) begin
    if (ingress_derotator_beat.valid) begin
      for (int lane = 0; lane < SAMPLE_LANES; lane++) begin
        rising_angle_s1[lane]  <= lane_phase[lane][INDEX_LSB+:ANGLE_W];
        falling_angle_s1[lane] <= lane_phase[lane][INDEX_LSB+:ANGLE_W];
      end
    end
  end

  // Stage 2: table lookup
  // The mirrored reads T[1024 - a] come from a table of their own, indexed by a like the
  // rising reads, so no subtraction sits in front of the lookup. Each read looks up both halves
  // of its table here, and stage 3 picks one by the angle's top bit, because a whole table in
  // one stage misses the clock.
  logic                                 valid_s2;
  logic                                 run_start_s2;
  logic                                 scale_s2;
  logic         [      TIME_W-1:0]      time_s2;
  logic         [CLIP_COUNT_W-1:0]      clip_s2;
  chip_sample_t [SAMPLE_LANES-1:0]      sample_s2;
  magnitude_t   [SAMPLE_LANES-1:0][1:0] rising_half_s2;
  magnitude_t   [SAMPLE_LANES-1:0][1:0] falling_half_s2;
  logic         [SAMPLE_LANES-1:0]      rising_upper_s2;
  logic         [SAMPLE_LANES-1:0]      falling_upper_s2;
  logic         [SAMPLE_LANES-1:0]      swap_s2;
  logic         [SAMPLE_LANES-1:0]      sin_negative_s2;
  logic         [SAMPLE_LANES-1:0]      cos_negative_s2;
  magnitude_t                           rising_table     [ANGLES];
  magnitude_t                           falling_table    [ANGLES];

  for (genvar angle = 0; angle < ANGLES; angle++) begin : g_tables
    assign rising_table[angle]  = SINE_TABLE[angle];
    assign falling_table[angle] = SINE_TABLE[ANGLES-angle];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2     <= 1'b0;
      run_start_s2 <= 1'b0;
      scale_s2     <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        run_start_s2 <= run_start_s1;
        scale_s2     <= scale_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      time_s2   <= time_s1;
      clip_s2   <= clip_s1;
      sample_s2 <= sample_s1;
      for (int lane = 0; lane < SAMPLE_LANES; lane++) begin
        for (int half = 0; half < 2; half++) begin
          rising_half_s2[lane][half] <= rising_table[{half[0], rising_angle_s1[lane][ANGLE_W-2:0]}];
          falling_half_s2[lane][half] <= falling_table[{
            half[0], falling_angle_s1[lane][ANGLE_W-2:0]
          }];
        end
        rising_upper_s2[lane] <= rising_angle_s1[lane][ANGLE_W-1];
        falling_upper_s2[lane] <= falling_angle_s1[lane][ANGLE_W-1];
        swap_s2[lane] <= quadrant_s1[lane][0];
        sin_negative_s2[lane] <= quadrant_s1[lane][1];
        cos_negative_s2[lane] <= quadrant_s1[lane][1] ^ quadrant_s1[lane][0];
      end
    end
  end

  // Stage 3: tracking-mode scale by 1/sqrt(2)
  logic                            valid_s3;
  logic                            run_start_s3;
  logic         [      TIME_W-1:0] time_s3;
  logic         [CLIP_COUNT_W-1:0] clip_s3;
  chip_sample_t [SAMPLE_LANES-1:0] sample_s3;
  magnitude_t   [SAMPLE_LANES-1:0] rising_s3;
  magnitude_t   [SAMPLE_LANES-1:0] falling_s3;
  logic         [SAMPLE_LANES-1:0] swap_s3;
  logic         [SAMPLE_LANES-1:0] sin_negative_s3;
  logic         [SAMPLE_LANES-1:0] cos_negative_s3;

  function automatic magnitude_t scale_magnitude(input magnitude_t value);
    return MAGNITUDE_W'((SCALE_W'(value) * SCALE_W'(SCALE_FACTOR)
                         + SCALE_W'(ROUND_HALF)) >> ROUND_SHIFT);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3     <= 1'b0;
      run_start_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        run_start_s3 <= run_start_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      time_s3         <= time_s2;
      clip_s3         <= clip_s2;
      sample_s3       <= sample_s2;
      swap_s3         <= swap_s2;
      sin_negative_s3 <= sin_negative_s2;
      cos_negative_s3 <= cos_negative_s2;
      for (int lane = 0; lane < SAMPLE_LANES; lane++) begin
        magnitude_t rising;
        magnitude_t falling;
        rising  = rising_half_s2[lane][rising_upper_s2[lane]];
        falling = falling_half_s2[lane][falling_upper_s2[lane]];
        rising_s3[lane]  <= scale_s2 ? scale_magnitude(rising) : rising;
        falling_s3[lane] <= scale_s2 ? scale_magnitude(falling) : falling;
      end
    end
  end

  // Stage 4: partial products
  // Each rail is multiplied by both table values, and the quadrant sorts the products into
  // sine and cosine terms behind the multipliers.
  logic                        valid_s4;
  logic                        run_start_s4;
  logic     [      TIME_W-1:0] time_s4;
  logic     [CLIP_COUNT_W-1:0] clip_s4;
  logic     [SAMPLE_LANES-1:0] sin_negative_s4;
  logic     [SAMPLE_LANES-1:0] cos_negative_s4;
  product_t [SAMPLE_LANES-1:0] i_cos_s4;
  product_t [SAMPLE_LANES-1:0] q_sin_s4;
  product_t [SAMPLE_LANES-1:0] q_cos_s4;
  product_t [SAMPLE_LANES-1:0] i_sin_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4     <= 1'b0;
      run_start_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
      if (valid_s3) begin
        run_start_s4 <= run_start_s3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      time_s4         <= time_s3;
      clip_s4         <= clip_s3;
      sin_negative_s4 <= sin_negative_s3;
      cos_negative_s4 <= cos_negative_s3;
      for (int lane = 0; lane < SAMPLE_LANES; lane++) begin
        product_t i_rising;
        product_t i_falling;
        product_t q_rising;
        product_t q_falling;
        i_rising  = partial_products(sample_s3[lane].i, rising_s3[lane]);
        i_falling = partial_products(sample_s3[lane].i, falling_s3[lane]);
        q_rising  = partial_products(sample_s3[lane].q, rising_s3[lane]);
        q_falling = partial_products(sample_s3[lane].q, falling_s3[lane]);
        i_cos_s4[lane] <= swap_s3[lane] ? i_rising : i_falling;
        q_sin_s4[lane] <= swap_s3[lane] ? q_falling : q_rising;
        q_cos_s4[lane] <= swap_s3[lane] ? q_rising : q_falling;
        i_sin_s4[lane] <= swap_s3[lane] ? i_falling : i_rising;
      end
    end
  end

  // Stage 5: sum and round
  // yi = xi*cos + xq*sin and yq = xq*cos - xi*sin, where the signs come from the quadrant.
  typedef logic signed [ROUNDED_W-1:0] rounded_t;

  logic                        valid_s5;
  logic                        run_start_s5;
  logic     [      TIME_W-1:0] time_s5;
  logic     [CLIP_COUNT_W-1:0] clip_s5;
  rounded_t [SAMPLE_LANES-1:0] rounded_i_s5;
  rounded_t [SAMPLE_LANES-1:0] rounded_q_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5     <= 1'b0;
      run_start_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
      if (valid_s4) begin
        run_start_s5 <= run_start_s4;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      time_s5 <= time_s4;
      clip_s5 <= clip_s4;
      for (int lane = 0; lane < SAMPLE_LANES; lane++) begin
        logic i_sin_negate;
        sum_t round_i;
        sum_t round_q;
        sum_t sum_i;
        sum_t sum_q;
        i_sin_negate = !sin_negative_s4[lane];
        round_i = round_term(cos_negative_s4[lane], sin_negative_s4[lane]);
        round_q = round_term(cos_negative_s4[lane], i_sin_negate);
        sum_i = signed_term(i_cos_s4[lane], cos_negative_s4[lane]) +
            signed_term(q_sin_s4[lane], sin_negative_s4[lane]) + round_i;
        sum_q = signed_term(q_cos_s4[lane], cos_negative_s4[lane]) +
            signed_term(i_sin_s4[lane], i_sin_negate) + round_q;
        rounded_i_s5[lane] <= ROUNDED_W'(sum_i >>> ROUND_SHIFT);
        rounded_q_s5[lane] <= ROUNDED_W'(sum_q >>> ROUND_SHIFT);
      end
    end
  end

  // Stage 6: clamp, clip count and output beat
  logic                            valid_s6;
  logic                            run_start_s6;
  logic         [      TIME_W-1:0] time_s6;
  logic         [CLIP_COUNT_W-1:0] clip_s6;
  chip_sample_t [SAMPLE_LANES-1:0] sample_s6;
  chip_sample_t [SAMPLE_LANES-1:0] clamped_sample;
  logic         [       RAILS-1:0] clamped;

  always_comb begin
    for (int lane = 0; lane < SAMPLE_LANES; lane++) begin
      clamped_sample[lane].i = clamp_chip(rounded_i_s5[lane]);
      clamped_sample[lane].q = clamp_chip(rounded_q_s5[lane]);
      clamped[2*lane] = ROUNDED_W'(clamped_sample[lane].i) != rounded_i_s5[lane];
      clamped[2*lane+1] = ROUNDED_W'(clamped_sample[lane].q) != rounded_q_s5[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6     <= 1'b0;
      run_start_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
      if (valid_s5) begin
        run_start_s6 <= run_start_s5;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      logic [CLIP_COUNT_W-1:0] clip_sum;
      clip_sum = clip_s5;
      for (int rail = 0; rail < RAILS; rail++) begin
        clip_sum = clip_sum + CLIP_COUNT_W'(clamped[rail]);
      end
      time_s6   <= time_s5;
      clip_s6   <= clip_sum;
      sample_s6 <= clamped_sample;
    end
  end

  assign derotator_resampler_beat.valid      = valid_s6;
  assign derotator_resampler_beat.run_start  = run_start_s6;
  assign derotator_resampler_beat.time_stamp = time_s6;
  assign derotator_resampler_beat.clip_count = clip_s6;
  assign derotator_resampler_beat.sample     = sample_s6;

endmodule
