// Timing NCO of the resampler
//
// We register each beat, give it the step, phase correction and alignment in force when it
// arrived, and on every valid beat find the chip instants T + j*S that fall below 4 samples.
// Chips of a beat need samples up to two beats later for their mid-chip values, so each beat
// leaves with the instants of the beat two valid beats older, alongside its own samples.
module tbs_resampler_nco
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Only the timing and numbering fields of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t                             control_run_cfg,
    input  capture_cfg_t                         control_capture_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed  [           RATE_W-1:0] tracking_resampler_rate,
    input  logic signed  [          PHASE_W-1:0] tracking_resampler_phase,
    input  logic                                 tracking_resampler_update,
    input  acq_align_t                           acquisition_resampler_align,
    input  sample_beat_t                         derotator_resampler_beat,
    output logic                                 nco_farrow_valid,
    output chip_sample_t [SAMPLES_PER_CYCLE-1:0] nco_farrow_sample,
    output beat_job_t                            nco_farrow_job
);

  localparam logic signed [NCO_W-1:0] FOUR = NCO_W'(4) <<< NCO_FRAC_W;
  localparam logic signed [NCO_W-1:0] THREE = NCO_W'(3) <<< NCO_FRAC_W;

  // Port stage
  logic port_valid;
  logic port_run_start;
  logic signed [RATE_W-1:0] rate_q;
  logic signed [RATE_W-1:0] rate_next;
  logic signed [PHASE_W-1:0] phase_pending_q;
  logic signed [PHASE_W-1:0] beat_phase;
  logic gap_pending_q;
  acq_align_t align_pending_q;
  acq_align_t beat_align;

  // Stage 0
  logic valid_s0_q;
  logic run_start_s0_q;
  // A copy of run_start_s0_q for the step mux alone, which sits ahead of a 38-bit add while the
  // first copy fans out to the whole stage
  (* keep *)
  logic run_start_step_s0_q;
  logic [TIME_W-1:0] time_s0_q;
  logic [CLIP_COUNT_W-1:0] clip_s0_q;
  chip_sample_t [SAMPLES_PER_CYCLE-1:0] sample_s0_q;
  logic signed [RATE_W-1:0] rate_s0_q;
  logic signed [PHASE_W-1:0] phase_s0_q;
  logic gap_s0_q;
  acq_align_t align_s0_q;
  logic run_start_s0;

  // Run configuration, taken on the run-start beat
  logic [STEP_W-1:0] run_step_q;
  logic [NCO_FRAC_W-1:0] run_phase_q;
  logic [CODE_LEN_W-1:0] run_code_length_q;
  logic [BIN_IDX_W-1:0] run_bin_start_q;
  logic run_active_q;

  // Stage 1
  logic valid_s1_q;
  logic run_start_s1_q;
  logic [TIME_W-1:0] time_s1_q;
  logic [CLIP_COUNT_W-1:0] clip_s1_q;
  chip_sample_t [SAMPLES_PER_CYCLE-1:0] sample_s1_q;
  logic signed [PHASE_W-1:0] phase_s1_q;
  logic gap_s1_q;
  logic align_s1_q;
  logic half_sample_s1_q;
  logic signed [NCO_W-1:0] beat_end_s1;
  logic [BIN_IDX_W-1:0] bin_delta_s1_q;
  logic [CODE_LEN_W-1:0] bin_delta_wrap_s1_q;
  logic signed [NCO_W-1:0] step_s1_q;
  logic signed [NCO_W-1:0] step_s1_next;

  // Stage 2
  logic valid_s2_q;
  logic run_start_s2_q;
  logic [TIME_W-1:0] time_s2_q;
  logic [CLIP_COUNT_W-1:0] clip_s2_q;
  chip_sample_t [SAMPLES_PER_CYCLE-1:0] sample_s2_q;
  logic signed [PHASE_W-1:0] phase_s2_q;
  logic gap_s2_q;
  logic align_s2_q;
  logic [BIN_IDX_W-1:0] bin_delta_s2_q;
  logic [CODE_LEN_W-1:0] bin_delta_wrap_s2_q;
  logic signed [NCO_W-1:0] offset_s2_q[0:CHIP_LANES];
  logic signed [NCO_W-1:0] half_step_s2_q;
  logic run_start_s2;

  // Instant search
  logic signed [NCO_W-1:0] instant_base;
  logic signed [NCO_W-1:0] instant_phase;
  logic signed [NCO_W-1:0] distance[0:CHIP_LANES];
  logic [CHIP_LANES:0] before_end;
  logic signed [NCO_W-1:0] phase_q;
  logic signed [NCO_W-1:0] phase_next;
  logic chips_enable;

  // Beat-advanced job line
  logic signed [NCO_W-1:0] distance_s3_q[0:CHIP_LANES-1];
  logic [CHIP_LANES-1:0] chip_s3_q;
  logic signed [NCO_W-1:0] half_step_s3_q;
  beat_info_t info_s3_q;
  beat_job_t job_next;
  beat_job_t job_older_q;
  beat_job_t job_oldest_q;

  logic valid_s3_q;
  chip_sample_t [SAMPLES_PER_CYCLE-1:0] sample_s3_q;

  // Corrections
  // The rate holds until the next update or run start, and a phase correction goes to the
  // first valid beat at or after its update. A run start drops corrections of the old run,
  // but an update in the same cycle belongs to the new run.
  assign port_valid = derotator_resampler_beat.valid;
  assign port_run_start = port_valid && derotator_resampler_beat.run_start;

  always_comb begin
    rate_next = rate_q;
    if (tracking_resampler_update) begin
      rate_next = tracking_resampler_rate;
    end else if (port_run_start) begin
      rate_next = '0;
    end
  end

  always_comb begin
    if (tracking_resampler_update) begin
      beat_phase = tracking_resampler_phase;
    end else if (port_run_start) begin
      beat_phase = '0;
    end else begin
      beat_phase = phase_pending_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= '0;
    end else if (tracking_resampler_update || port_run_start) begin
      rate_q <= rate_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_pending_q <= '0;
    end else if (tracking_resampler_update || port_valid) begin
      phase_pending_q <= port_valid ? '0 : tracking_resampler_phase;
    end
  end

  // Alignment
  // An acquired alignment goes to the first valid beat at or after its pulse, as a phase
  // correction does. A run-start beat drops it, because acquisition restarts with the run.
  always_comb begin
    beat_align = acquisition_resampler_align.valid ? acquisition_resampler_align : align_pending_q;
    if (port_run_start) begin
      beat_align.valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_pending_q <= '0;
    end else if (acquisition_resampler_align.valid || port_valid) begin
      align_pending_q <= port_valid ? '0 : acquisition_resampler_align;
    end
  end

  // Sample gaps
  // A gap seen before the run start says nothing about the run, so the run-start beat
  // never carries one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_pending_q <= 1'b0;
    end else begin
      gap_pending_q <= !port_valid;
    end
  end

  // Stage 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0_q <= 1'b0;
      run_start_s0_q <= 1'b0;
      run_start_step_s0_q <= 1'b0;
    end else begin
      valid_s0_q <= port_valid;
      run_start_s0_q <= port_run_start;
      run_start_step_s0_q <= port_run_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_s0_q <= '0;
    end else if (port_valid) begin
      align_s0_q <= beat_align;
    end
  end

  always_ff @(posedge clk) begin
    if (port_valid) begin
      time_s0_q <= derotator_resampler_beat.time_stamp;
      clip_s0_q <= derotator_resampler_beat.clip_count;
      sample_s0_q <= derotator_resampler_beat.sample;
      rate_s0_q <= rate_next;
      phase_s0_q <= beat_phase;
      gap_s0_q <= gap_pending_q && !derotator_resampler_beat.run_start;
    end
  end

  assign run_start_s0 = valid_s0_q && run_start_s0_q;

  // Run configuration
  // Run-level registers of control are stable around a run start, so we sample them as the
  // run-start beat passes stage 0 and hold them for the whole run.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_step_q <= '0;
      run_phase_q <= '0;
      run_code_length_q <= '0;
      run_bin_start_q <= '0;
    end else if (run_start_s0) begin
      run_step_q <= control_run_cfg.timing_step;
      run_phase_q <= control_run_cfg.timing_phase;
      run_code_length_q <= control_run_cfg.code_length;
      run_bin_start_q <= (control_run_cfg.mode == MODE_TRACKING) ?
          control_capture_cfg.bin_offset : '0;
    end
  end

  // Stage 1: step of the beat
  // The copy needs no valid, since step_s1_q only loads on a valid beat.
  always_comb begin
    if (run_start_step_s0_q) begin
      step_s1_next = NCO_W'(control_run_cfg.timing_step) + NCO_W'(rate_s0_q);
    end else begin
      step_s1_next = NCO_W'(run_step_q) + NCO_W'(rate_s0_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      run_start_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= valid_s0_q;
      run_start_s1_q <= run_start_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0_q) begin
      time_s1_q <= time_s0_q;
      clip_s1_q <= clip_s0_q;
      sample_s1_q <= sample_s0_q;
      phase_s1_q <= phase_s0_q;
      gap_s1_q <= gap_s0_q;
      step_s1_q <= step_s1_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_s1_q <= 1'b0;
      half_sample_s1_q <= 1'b0;
      align_s2_q <= 1'b0;
    end else begin
      if (valid_s0_q) begin
        align_s1_q <= align_s0_q.valid;
        half_sample_s1_q <= align_s0_q.valid && align_s0_q.half_sample;
      end
      if (valid_s1_q) begin
        align_s2_q <= align_s1_q;
      end
    end
  end

  // The delta less N is taken as the beat leaves stage 0, where N is still that of the beat's
  // own run even when a run-start beat follows right behind it.
  always_ff @(posedge clk) begin
    if (valid_s0_q) begin
      bin_delta_s1_q <= align_s0_q.bin_delta;
      bin_delta_wrap_s1_q <= CODE_LEN_W'(align_s0_q.bin_delta) - run_code_length_q;
    end
    if (valid_s1_q) begin
      bin_delta_s2_q <= bin_delta_s1_q;
      bin_delta_wrap_s2_q <= bin_delta_wrap_s1_q;
    end
  end

  // Stage 2: step multiples less four samples
  // An acquired half-sample move is folded in here, as three samples taken off instead of
  // four, so it costs no operand in the instant search below.
  assign beat_end_s1 = half_sample_s1_q ? THREE : FOUR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      run_start_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
      run_start_s2_q <= valid_s1_q && run_start_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      time_s2_q <= time_s1_q;
      clip_s2_q <= clip_s1_q;
      sample_s2_q <= sample_s1_q;
      phase_s2_q <= phase_s1_q;
      gap_s2_q <= gap_s1_q;
      offset_s2_q[0] <= -beat_end_s1;
      offset_s2_q[1] <= step_s1_q - beat_end_s1;
      offset_s2_q[2] <= (step_s1_q <<< 1) - beat_end_s1;
      offset_s2_q[3] <= step_s1_q + (step_s1_q <<< 1) - beat_end_s1;
      half_step_s2_q <= (step_s1_q >>> 1) + FOUR;
    end
  end

  assign run_start_s2  = valid_s2_q && run_start_s2_q;

  // Instant search
  // distance[j] is instant j less four samples, so instant j lies in this beat while it is
  // negative, and the first non-negative one is where the next beat starts.
  assign instant_base  = run_start_s2 ? $signed({{NCO_INT_W{1'b0}}, run_phase_q}) : phase_q;
  assign instant_phase = NCO_W'(phase_s2_q);

  always_comb begin
    for (int lane = 0; lane <= CHIP_LANES; lane++) begin
      distance[lane] = instant_base + instant_phase + offset_s2_q[lane];
    end
    for (int lane = 0; lane <= CHIP_LANES; lane++) begin
      before_end[lane] = distance[lane][NCO_W-1];
    end
  end

  always_comb begin
    phase_next = distance[CHIP_LANES];
    for (int lane = CHIP_LANES - 1; lane >= 0; lane--) begin
      if (!before_end[lane]) begin
        phase_next = distance[lane];
      end
    end
  end

  assign chips_enable = run_active_q || run_start_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (valid_s2_q) begin
      phase_q <= phase_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_active_q <= 1'b0;
    end else if (run_start_s2) begin
      run_active_q <= 1'b1;
    end
  end

  // Stage 3: instants of the newest beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_s3_q <= '0;
      info_s3_q <= '0;
    end else if (valid_s2_q) begin
      for (int lane = 0; lane < CHIP_LANES; lane++) begin
        chip_s3_q[lane] <= chips_enable && before_end[lane];
      end
      info_s3_q.run_start      <= run_start_s2;
      info_s3_q.gap_before     <= gap_s2_q;
      info_s3_q.time_stamp     <= time_s2_q;
      info_s3_q.clip_count     <= clip_s2_q;
      info_s3_q.code_length    <= run_code_length_q;
      info_s3_q.bin_start      <= run_bin_start_q;
      info_s3_q.align          <= align_s2_q;
      info_s3_q.bin_delta      <= CODE_LEN_W'(bin_delta_s2_q);
      info_s3_q.bin_delta_wrap <= bin_delta_wrap_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      for (int lane = 0; lane < CHIP_LANES; lane++) begin
        distance_s3_q[lane] <= distance[lane];
      end
      half_step_s3_q <= half_step_s2_q;
    end
  end

  // Window positions
  // The branch window of a beat starts at the last sample of the previous beat, so an
  // on-time instant at sample n takes position n + 1 and distance + 5.
  always_comb begin
    job_next.info = info_s3_q;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      // mu keeps the top 16 fraction bits of the mid-chip instant
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [NCO_W-1:0] midchip;
      /* verilator lint_on UNUSEDSIGNAL */
      logic signed [NCO_INT_W-1:0] ontime_int;
      logic signed [NCO_INT_W-1:0] midchip_int;
      midchip = distance_s3_q[lane] + half_step_s3_q;
      ontime_int = distance_s3_q[lane][NCO_W-1-:NCO_INT_W];
      midchip_int = midchip[NCO_W-1-:NCO_INT_W];
      job_next.instant[lane].valid = chip_s3_q[lane];
      job_next.instant[lane].ontime_pos = ONTIME_POS_W'(ontime_int + NCO_INT_W'(5));
      job_next.instant[lane].ontime_mu = distance_s3_q[lane][NCO_FRAC_W-1-:MU_W];
      job_next.instant[lane].midchip_pos = MIDCHIP_POS_W'(midchip_int + NCO_INT_W'(1));
      job_next.instant[lane].midchip_mu = midchip[NCO_FRAC_W-1-:MU_W];
      job_next.instant[lane].time_offset =
          TIME_OFFSET_W'((distance_s3_q[lane] >>> (NCO_FRAC_W - 5)) + NCO_W'(128));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_older_q  <= '0;
      job_oldest_q <= '0;
    end else if (valid_s2_q) begin
      job_older_q  <= job_next;
      job_oldest_q <= job_older_q;
    end
  end

  // Token to the filter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      sample_s3_q <= sample_s2_q;
    end
  end

  assign nco_farrow_valid = valid_s3_q;
  assign nco_farrow_sample = sample_s3_q;
  assign nco_farrow_job = job_oldest_q;

endmodule
