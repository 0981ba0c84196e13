// Discriminators, loop filters, stage machine and lock monitor of the tracking loops
//
// CORDIC results arrive tagged. An FLL result gives df against the previous period's angle
// and moves F once per period. The prompt, early and late results of an update block give dp
// and dd, which move F and R and send one phase correction each, and feed the lock monitor.
// The FLL stage ends after four consecutive periods inside the carrier threshold.
module tbs_tracking_loops
  import tbs_pkg::*;
  import tbs_tracking_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            run_start,
    input  logic                            tracking_mode,
    input  logic                            flush,
    // The block length acts in the vector stage
    /* verilator lint_off UNUSEDSIGNAL */
    input  track_cfg_t                      track_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [ CODE_LEN_W-1:0] code_length,
    input  logic                            cordic_out_valid,
    input  vector_kind_e                    cordic_out_tag,
    input  logic          [    ANGLE_W-1:0] cordic_out_angle,
    input  logic          [MAGNITUDE_W-1:0] cordic_out_magnitude,
    output logic                            fll_stage,
    output logic                            pull_stage,
    output logic                            loops_vectors_fll_done,
    input  logic                            vectors_loops_fll_hold,
    output logic signed   [     LOOP_W-1:0] loop_derotator_freq,
    output logic          [     LOOP_W-1:0] loop_derotator_phase,
    output logic                            loop_derotator_update,
    output logic signed   [     LOOP_W-1:0] loop_resampler_rate,
    output logic signed   [     LOOP_W-1:0] loop_resampler_phase,
    output logic                            loop_resampler_update,
    output logic                            tracking_control_carrier_lock,
    output logic                            tracking_control_code_lock,
    output track_status_t                   tracking_control_status
);

  localparam int unsigned THRESHOLD_W = ANGLE_W + 2;
  localparam int unsigned LOOP_SHIFT_W = 6;
  localparam int unsigned LOG2_W = 4;
  localparam logic signed [ANGLE_W-1:0] ANGLE_MAX = 16'sh7fff;
  localparam logic signed [ANGLE_W-1:0] ANGLE_MIN = 16'sh8000;

  function automatic logic signed [LOOP_W-1:0] loop_step(input logic signed [ANGLE_W-1:0] error,
                                                         input logic [LOOP_SHIFT_W-1:0] shift);
    logic signed [LOOP_W-1:0] scaled;
    scaled = {error, 16'h0000};
    return scaled >>> (shift > LOOP_SHIFT_W'(LOOP_W - 1) ? LOOP_SHIFT_W'(LOOP_W - 1) : shift);
  endfunction

  function automatic logic inside_window(input logic signed [ANGLE_W-1:0] error,
                                         input logic [ANGLE_W-1:0] threshold);
    logic signed [THRESHOLD_W-1:0] wide;
    logic signed [THRESHOLD_W-1:0] limit;
    wide  = THRESHOLD_W'(error);
    limit = THRESHOLD_W'({2'b00, threshold});
    return wide <= limit && wide >= -limit;
  endfunction

  function automatic logic [POSITION_W-1:0] leading_one(input logic [MAGNITUDE_W-1:0] value);
    logic [POSITION_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < MAGNITUDE_W; bit_index++) begin
      if (value[bit_index]) begin
        position = POSITION_W'(bit_index);
      end
    end
    return position;
  endfunction

  // Run constants
  // L2 = ceil(log2(2N)) is the bit length of 2N - 1.
  logic [      LOG2_W-1:0] log2_twice_q;
  logic [LOOP_SHIFT_W-1:0] fll_shift_q;
  logic [    CODE_LEN_W:0] twice_less;

  assign twice_less = {code_length, 1'b0} - (CODE_LEN_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log2_twice_q <= '0;
      fll_shift_q  <= '0;
    end else begin
      log2_twice_q <= '0;
      for (int bit_index = 0; bit_index <= CODE_LEN_W; bit_index++) begin
        if (twice_less[bit_index]) begin
          log2_twice_q <= LOG2_W'(bit_index + 1);
        end
      end
      fll_shift_q <= LOOP_SHIFT_W'(log2_twice_q) + LOOP_SHIFT_W'(track_cfg.fll_shift);
    end
  end

  // Copies of the flush, one per register group. The flush comes late from control through the
  // mode and the enable, and a single net would steer every loop register.
  localparam int unsigned FLUSH_COPIES = 12;

  (* dont_touch *)
  logic [FLUSH_COPIES-1:0] flush_copy;

  assign flush_copy = {FLUSH_COPIES{flush}};

  // Stage machine
  track_stage_e stage_q;
  logic         carrier_lock_q;
  logic         code_lock_q;

  assign fll_stage  = stage_q == TRACK_FLL;
  assign pull_stage = stage_q == TRACK_PULL;

  // CORDIC results
  logic                           result_valid_q;
  vector_kind_e                   result_tag_q;
  logic         [    ANGLE_W-1:0] result_angle_q;
  logic         [MAGNITUDE_W-1:0] result_magnitude_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else if (flush_copy[0]) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= cordic_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_out_valid) begin
      result_tag_q       <= cordic_out_tag;
      result_angle_q     <= cordic_out_angle;
      result_magnitude_q <= cordic_out_magnitude;
    end
  end

  // FLL discriminator
  // Results that land after the stage ended belong to periods already in the update blocks,
  // so they are dropped.
  logic                           fll_result;
  logic                           have_angle_q;
  logic        [     ANGLE_W-1:0] last_angle_q;
  logic                           fll_valid_f1;
  logic                           fll_first_f1;
  logic signed [     ANGLE_W-1:0] df_f1;
  logic                           fll_apply_f2;
  logic signed [      LOOP_W-1:0] fll_step_f2;
  logic        [LOCK_COUNT_W-1:0] fll_count_q;
  logic                           fll_inside;

  assign fll_result = result_valid_q && result_tag_q == VECTOR_FLL && fll_stage;
  assign fll_inside = inside_window(df_f1, track_cfg.carrier_threshold);
  assign loops_vectors_fll_done = fll_valid_f1 && fll_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_valid_f1 <= 1'b0;
      fll_first_f1 <= 1'b0;
      have_angle_q <= 1'b0;
      last_angle_q <= '0;
      fll_apply_f2 <= 1'b0;
    end else if (flush_copy[1]) begin
      fll_valid_f1 <= 1'b0;
      have_angle_q <= 1'b0;
      fll_apply_f2 <= 1'b0;
    end else begin
      fll_valid_f1 <= fll_result;
      fll_apply_f2 <= loops_vectors_fll_done && !fll_first_f1 && !vectors_loops_fll_hold;
      if (fll_result) begin
        fll_first_f1 <= !have_angle_q;
        have_angle_q <= 1'b1;
        last_angle_q <= result_angle_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fll_result) begin
      df_f1 <= result_angle_q - last_angle_q;
    end
    if (fll_valid_f1) begin
      fll_step_f2 <= loop_step(df_f1, fll_shift_q);
    end
  end

  // PLL and DLL discriminators
  logic                           update_result;
  logic signed [     ANGLE_W-1:0] dp_hold_q;
  logic        [ MAGNITUDE_W-1:0] early_magnitude_q;
  logic        [  POSITION_W-1:0] prompt_position_q;
  logic                           prompt_zero_q;
  logic                           update_valid_s1;
  logic                           update_valid_s2;
  logic                           update_valid_s3;
  logic                           update_valid_s4;
  logic signed [     ANGLE_W-1:0] dp_s1;
  logic signed [     ANGLE_W-1:0] dp_s2;
  logic signed [     ANGLE_W-1:0] dp_s3;
  logic signed [DIFFERENCE_W-1:0] difference_s1;
  logic        [  POSITION_W-1:0] position_s1;
  logic                           zero_s1;
  logic                           zero_s2;
  logic signed [      LOOP_W-1:0] scaled_s2;
  logic signed [     ANGLE_W-1:0] dd_s3;
  logic signed [      LOOP_W-1:0] pll_step_s4;
  logic signed [      LOOP_W-1:0] pll_phase_s4;
  logic signed [      LOOP_W-1:0] dll_step_s4;
  logic signed [      LOOP_W-1:0] dll_phase_s4;
  logic                           carrier_inside_s4;
  logic                           code_inside_s4;
  logic signed [     ANGLE_W-1:0] dp_s4;
  logic signed [     ANGLE_W-1:0] dd_s4;

  assign update_result = result_valid_q && result_tag_q == VECTOR_LATE && pull_stage;

  always_ff @(posedge clk) begin
    if (result_valid_q && result_tag_q == VECTOR_PROMPT) begin
      dp_hold_q         <= result_angle_q;
      prompt_position_q <= leading_one(result_magnitude_q);
      prompt_zero_q     <= result_magnitude_q == '0;
    end
    if (result_valid_q && result_tag_q == VECTOR_EARLY) begin
      early_magnitude_q <= result_magnitude_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_s1 <= 1'b0;
      update_valid_s2 <= 1'b0;
      update_valid_s3 <= 1'b0;
      update_valid_s4 <= 1'b0;
    end else if (flush_copy[2]) begin
      update_valid_s1 <= 1'b0;
      update_valid_s2 <= 1'b0;
      update_valid_s3 <= 1'b0;
      update_valid_s4 <= 1'b0;
    end else begin
      update_valid_s1 <= update_result;
      update_valid_s2 <= update_valid_s1;
      update_valid_s3 <= update_valid_s2;
      update_valid_s4 <= update_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (update_result) begin
      dp_s1         <= dp_hold_q;
      difference_s1 <= DIFFERENCE_W'(result_magnitude_q) - DIFFERENCE_W'(early_magnitude_q);
      position_s1   <= prompt_position_q;
      zero_s1       <= prompt_zero_q;
    end
    if (update_valid_s1) begin
      dp_s2     <= dp_s1;
      zero_s2   <= zero_s1;
      scaled_s2 <= (LOOP_W'(difference_s1) <<< 14) >>> position_s1;
    end
    if (update_valid_s2) begin
      dp_s3 <= dp_s2;
      if (zero_s2) begin
        dd_s3 <= '0;
      end else if (scaled_s2 > LOOP_W'(ANGLE_MAX)) begin
        dd_s3 <= ANGLE_MAX;
      end else if (scaled_s2 < LOOP_W'(ANGLE_MIN)) begin
        dd_s3 <= ANGLE_MIN;
      end else begin
        dd_s3 <= ANGLE_W'(scaled_s2);
      end
    end
    if (update_valid_s3) begin
      dp_s4             <= dp_s3;
      dd_s4             <= dd_s3;
      pll_step_s4       <= loop_step(dp_s3, LOOP_SHIFT_W'(track_cfg.pll_integral));
      pll_phase_s4      <= loop_step(dp_s3, LOOP_SHIFT_W'(track_cfg.pll_proportional));
      dll_step_s4       <= loop_step(dd_s3, LOOP_SHIFT_W'(track_cfg.dll_integral));
      dll_phase_s4      <= loop_step(dd_s3, LOOP_SHIFT_W'(track_cfg.dll_proportional));
      carrier_inside_s4 <= inside_window(dp_s3, track_cfg.carrier_threshold);
      code_inside_s4    <= inside_window(dd_s3, track_cfg.code_threshold);
    end
  end

  // Loop filters and outputs
  logic signed [ LOOP_W-1:0] freq_q;
  logic signed [ LOOP_W-1:0] rate_q;
  logic signed [ LOOP_W-1:0] freq_next;
  logic signed [ LOOP_W-1:0] rate_next;
  logic signed [ANGLE_W-1:0] phase_error_q;
  logic signed [ANGLE_W-1:0] code_error_q;

  assign freq_next = freq_q + (fll_apply_f2 ? fll_step_f2 : pll_step_s4);
  assign rate_next = rate_q + dll_step_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q                <= '0;
      rate_q                <= '0;
      phase_error_q         <= '0;
      code_error_q          <= '0;
      loop_derotator_update <= 1'b0;
      loop_resampler_update <= 1'b0;
      loop_derotator_freq   <= '0;
      loop_derotator_phase  <= '0;
      loop_resampler_rate   <= '0;
      loop_resampler_phase  <= '0;
    end else if (run_start) begin
      freq_q                <= '0;
      rate_q                <= '0;
      phase_error_q         <= '0;
      code_error_q          <= '0;
      loop_derotator_update <= 1'b0;
      loop_resampler_update <= 1'b0;
    end else begin
      loop_derotator_update <= !flush_copy[3] && (fll_apply_f2 || update_valid_s4);
      loop_resampler_update <= !flush_copy[4] && update_valid_s4;
      if (!flush_copy[5] && (fll_apply_f2 || update_valid_s4)) begin
        freq_q <= freq_next;
      end
      if (!flush_copy[6] && (fll_apply_f2 || update_valid_s4)) begin
        loop_derotator_freq <= freq_next;
      end
      if (!flush_copy[9] && (fll_apply_f2 || update_valid_s4)) begin
        loop_derotator_phase <= fll_apply_f2 ? '0 : pll_phase_s4;
      end
      if (!flush_copy[10] && update_valid_s4) begin
        rate_q              <= rate_next;
        loop_resampler_rate <= rate_next;
      end
      if (!flush_copy[11] && update_valid_s4) begin
        loop_resampler_phase <= dll_phase_s4;
        phase_error_q        <= dp_s4;
        code_error_q         <= dd_s4;
      end
    end
  end

  // Lock monitor and stages
  // Each flag counts consecutive updates that disagree with it and flips at the fourth.
  logic [LOCK_COUNT_W-1:0] carrier_count_q;
  logic [LOCK_COUNT_W-1:0] code_count_q;
  logic [LOCK_COUNT_W-1:0] fll_count_next;
  logic                    fll_inside_f2;
  logic                    lock_update;
  logic                    fll_leaves;

  always_ff @(posedge clk) begin
    if (fll_valid_f1) begin
      fll_inside_f2 <= fll_inside;
    end
  end

  assign fll_count_next = fll_inside_f2 ? fll_count_q + LOCK_COUNT_W'(1) : '0;
  assign lock_update    = !flush_copy[7] && update_valid_s4;
  assign fll_leaves     = fll_apply_f2 && fll_count_next == LOCK_COUNT_W'(TRACK_LOCK_UPDATES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q         <= TRACK_OFF;
      fll_count_q     <= '0;
      carrier_lock_q  <= 1'b0;
      code_lock_q     <= 1'b0;
      carrier_count_q <= '0;
      code_count_q    <= '0;
    end else if (run_start) begin
      stage_q         <= !tracking_mode ? TRACK_OFF : track_cfg.fll_enable ? TRACK_FLL : TRACK_PULL;
      fll_count_q     <= '0;
      carrier_lock_q  <= 1'b0;
      code_lock_q     <= 1'b0;
      carrier_count_q <= '0;
      code_count_q    <= '0;
    end else if (!flush_copy[8]) begin
      if (fll_leaves) begin
        stage_q <= TRACK_PULL;
      end
      if (fll_apply_f2) begin
        fll_count_q <= fll_count_next;
      end
      if (lock_update) begin
        if (carrier_inside_s4 == carrier_lock_q) begin
          carrier_count_q <= '0;
        end else if (carrier_count_q == LOCK_COUNT_W'(TRACK_LOCK_UPDATES - 1)) begin
          carrier_count_q <= '0;
          carrier_lock_q  <= carrier_inside_s4;
        end else begin
          carrier_count_q <= carrier_count_q + LOCK_COUNT_W'(1);
        end
        if (code_inside_s4 == code_lock_q) begin
          code_count_q <= '0;
        end else if (code_count_q == LOCK_COUNT_W'(TRACK_LOCK_UPDATES - 1)) begin
          code_count_q <= '0;
          code_lock_q  <= code_inside_s4;
        end else begin
          code_count_q <= code_count_q + LOCK_COUNT_W'(1);
        end
      end
    end
  end

  // Status
  assign tracking_control_carrier_lock = carrier_lock_q;
  assign tracking_control_code_lock    = code_lock_q;

  always_comb begin
    tracking_control_status.stage = stage_q;
    if (stage_q == TRACK_PULL && carrier_lock_q && code_lock_q) begin
      tracking_control_status.stage = TRACK_LOCKED;
    end
    tracking_control_status.carrier_lock = carrier_lock_q;
    tracking_control_status.code_lock    = code_lock_q;
    tracking_control_status.freq         = freq_q;
    tracking_control_status.rate         = rate_q;
    tracking_control_status.phase_error  = phase_error_q;
    tracking_control_status.code_error   = code_error_q;
  end

endmodule
