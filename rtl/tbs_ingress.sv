// Converter ingress
//
// We register the four converter samples, scale every rail to chip-sample units, subtract the DC
// value and clamp to the symmetric chip range, so a beat leaves two cycles after its samples were
// at the port, stamped with control's time of that cycle. The DC value is the programmed offset
// in shared-reference mode and the loop estimate in tracking mode, and the loop only learns while
// control asks it to measure. Power, peak and clip statistics run freely on every valid cycle.
module tbs_ingress
  import tbs_pkg::*;
#(
    localparam int unsigned ADC_DATA_W = SAMPLES_PER_CYCLE * $bits(adc_sample_t)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic           [ADC_DATA_W-1:0] adc_data,
    input  logic                            adc_valid,
    // Only the mode, DC and statistics fields of the run configuration act here
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t                        control_run_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [    TIME_W-1:0] control_time,
    input  logic                            control_ingress_run_start,
    input  logic                            control_ingress_dc_measure,
    output sample_beat_t                    ingress_derotator_beat,
    output ingress_stats_t                  ingress_control_stats
);

  localparam int unsigned RAILS = 2 * SAMPLES_PER_CYCLE;
  localparam int unsigned CHIP_FRACTION = CHIP_W - ADC_W;
  localparam int unsigned DIFF_W = 13;
  localparam int unsigned DC_W = 12;
  localparam int unsigned DC_SUM_W = 12;
  localparam int unsigned DC_ACC_W = 24;
  localparam int unsigned DC_FRACTION = 12;
  localparam int unsigned DC_SUM_SHIFT = DC_FRACTION - $clog2(SAMPLES_PER_CYCLE);
  localparam int unsigned SAMPLE_POWER_W = 16;
  localparam int unsigned CYCLE_POWER_W = 18;
  localparam int unsigned POWER_W = 40;
  localparam int unsigned POWER_LOW_W = 20;
  localparam int unsigned POWER_HIGH_W = POWER_W - POWER_LOW_W;
  localparam int unsigned WINDOW_W = 32;
  localparam int unsigned WINDOW_LOW_W = WINDOW_W / 2;
  localparam int unsigned WINDOW_HIGH_W = WINDOW_W - WINDOW_LOW_W;
  localparam int unsigned WINDOW_GROUPS = 3;
  localparam int unsigned WINDOW_GROUP_COUNT = 0;
  localparam int unsigned WINDOW_GROUP_POWER = 1;
  localparam int unsigned WINDOW_GROUP_PEAK = 2;
  localparam int unsigned WINDOW_LOG2_W = $bits(control_run_cfg.stat_log2_window);
  localparam int unsigned DC_SHIFT_W = $bits(control_run_cfg.dc_shift);
  localparam int unsigned CLIP_TOTAL_W = 32;
  localparam int unsigned CLIP_LOW_W = 8;
  localparam int unsigned CLIP_HIGH_W = CLIP_TOTAL_W - CLIP_LOW_W;

  typedef logic signed [ADC_W-1:0] adc_rail_t;
  typedef logic signed [DC_W-1:0] dc_t;

  localparam adc_rail_t ADC_LOWEST = {1'b1, {(ADC_W - 1) {1'b0}}};
  localparam adc_rail_t ADC_HIGHEST = {1'b0, {(ADC_W - 1) {1'b1}}};

  function automatic logic signed [CHIP_W-1:0] clamp_chip(input logic signed [DIFF_W-1:0] value);
    if (value > DIFF_W'(CHIP_MAX)) begin
      return CHIP_W'(CHIP_MAX);
    end else if (value < DIFF_W'(CHIP_MIN)) begin
      return CHIP_W'(CHIP_MIN);
    end
    return value[CHIP_W-1:0];
  endfunction

  function automatic logic [ADC_W-1:0] magnitude(input adc_rail_t value);
    return value[ADC_W-1] ? ADC_W'(-value) : ADC_W'(value);
  endfunction

  // Run start request
  logic run_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_pending_q <= 1'b0;
    end else begin
      run_pending_q <= control_ingress_run_start || (run_pending_q && !adc_valid);
    end
  end

  // Port register
  logic                                valid_s0;
  logic                                run_start_s0;
  logic                                measure_s0;
  logic        [           TIME_W-1:0] time_s0;
  adc_sample_t [SAMPLES_PER_CYCLE-1:0] sample_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0     <= 1'b0;
      run_start_s0 <= 1'b0;
      measure_s0   <= 1'b0;
    end else begin
      valid_s0 <= adc_valid;
      if (adc_valid) begin
        run_start_s0 <= run_pending_q;
        measure_s0   <= control_ingress_dc_measure;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adc_valid) begin
      time_s0   <= control_time;
      sample_s0 <= adc_data;
    end
  end

  // DC value in use
  logic tracking_mode;
  dc_t  dc_loop_i_q;
  dc_t  dc_loop_q_q;
  dc_t  dc_use_i;
  dc_t  dc_use_q;

  assign tracking_mode = control_run_cfg.mode == MODE_TRACKING;
  assign dc_use_i = tracking_mode ? dc_loop_i_q : control_run_cfg.dc_offset_i;
  assign dc_use_q = tracking_mode ? dc_loop_q_q : control_run_cfg.dc_offset_q;

  // Scale, subtract and clamp
  chip_sample_t [SAMPLES_PER_CYCLE-1:0] chip_s0;
  logic         [            RAILS-1:0] clipped_s0;

  always_comb begin
    for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
      logic signed [DIFF_W-1:0] diff_i;
      logic signed [DIFF_W-1:0] diff_q;
      diff_i = (DIFF_W'(sample_s0[lane].i) <<< CHIP_FRACTION) - DIFF_W'(dc_use_i);
      diff_q = (DIFF_W'(sample_s0[lane].q) <<< CHIP_FRACTION) - DIFF_W'(dc_use_q);
      chip_s0[lane].i = clamp_chip(diff_i);
      chip_s0[lane].q = clamp_chip(diff_q);
      clipped_s0[2*lane] = (sample_s0[lane].i == ADC_LOWEST)
          || (sample_s0[lane].i == ADC_HIGHEST) || (DIFF_W'(chip_s0[lane].i) != diff_i);
      clipped_s0[2*lane+1] = (sample_s0[lane].q == ADC_LOWEST)
          || (sample_s0[lane].q == ADC_HIGHEST) || (DIFF_W'(chip_s0[lane].q) != diff_q);
    end
  end

  // Beat register
  logic                                 beat_valid_q;
  logic                                 beat_run_start_q;
  logic         [           TIME_W-1:0] beat_time_q;
  logic         [            RAILS-1:0] beat_clipped_q;
  logic         [     CLIP_COUNT_W-1:0] beat_clip_count;
  chip_sample_t [SAMPLES_PER_CYCLE-1:0] beat_sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q     <= 1'b0;
      beat_run_start_q <= 1'b0;
    end else begin
      beat_valid_q <= valid_s0;
      if (valid_s0) begin
        beat_run_start_q <= run_start_s0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      beat_time_q    <= time_s0;
      beat_clipped_q <= clipped_s0;
      beat_sample_q  <= chip_s0;
    end
  end

  // The clipped rails are counted behind the beat register, so control's mode and offset
  // reach only the subtract and clamp in the cycle before.
  always_comb begin
    beat_clip_count = '0;
    for (int rail = 0; rail < RAILS; rail++) begin
      beat_clip_count = beat_clip_count + CLIP_COUNT_W'(beat_clipped_q[rail]);
    end
  end

  assign ingress_derotator_beat.valid      = beat_valid_q;
  assign ingress_derotator_beat.run_start  = beat_run_start_q;
  assign ingress_derotator_beat.time_stamp = beat_time_q;
  assign ingress_derotator_beat.clip_count = beat_clip_count;
  assign ingress_derotator_beat.sample     = beat_sample_q;

  // DC loop input
  // The loop's target T is the sum of the four values 4*s of a rail, scaled to 12 fraction bits.
  // Its shifted part and its low bits depend only on the sums and the shift, so they are formed
  // here, a cycle ahead of the update, with the shift of the same cycle. The update then shifts
  // only E. Each rail keeps its own copy of the mask, and three copies of the shift, one for
  // each byte of the shifted E. A single shift register fed the whole barrel shifter through a
  // minimum-size inverter with 25 loads, which missed the clock in the whole block.
  localparam int unsigned DC_SHIFT_COPIES = 3;
  localparam int unsigned DC_SLICE_W = DC_ACC_W / DC_SHIFT_COPIES;

  typedef logic signed [DC_ACC_W-1:0] dc_acc_t;
  typedef logic [DC_SHIFT_COPIES-1:0][DC_SHIFT_W-1:0] dc_shift_copies_t;

  logic                            dc_update_q;
  logic signed      [DC_SUM_W-1:0] dc_sum_i;
  logic signed      [DC_SUM_W-1:0] dc_sum_q;
  dc_acc_t                         dc_target_i;
  dc_acc_t                         dc_target_q;
  logic             [DC_ACC_W-1:0] dc_mask;
  (* keep *)dc_shift_copies_t                dc_shift_i_q;
  (* keep *)dc_shift_copies_t                dc_shift_q_q;
  logic             [DC_ACC_W-1:0] dc_mask_i_q;
  logic             [DC_ACC_W-1:0] dc_mask_q_q;
  dc_acc_t                         dc_target_high_i_q;
  dc_acc_t                         dc_target_high_q_q;
  logic             [DC_ACC_W-1:0] dc_target_low_i_q;
  logic             [DC_ACC_W-1:0] dc_target_low_q_q;

  always_comb begin
    dc_sum_i = '0;
    dc_sum_q = '0;
    for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
      dc_sum_i = dc_sum_i + (DC_SUM_W'(sample_s0[lane].i) <<< CHIP_FRACTION);
      dc_sum_q = dc_sum_q + (DC_SUM_W'(sample_s0[lane].q) <<< CHIP_FRACTION);
    end
  end

  assign dc_target_i = DC_ACC_W'(dc_sum_i) <<< DC_SUM_SHIFT;
  assign dc_target_q = DC_ACC_W'(dc_sum_q) <<< DC_SUM_SHIFT;
  assign dc_mask = ~({DC_ACC_W{1'b1}} << control_run_cfg.dc_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_update_q <= 1'b0;
    end else begin
      dc_update_q <= valid_s0 && measure_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0 && measure_s0) begin
      dc_shift_i_q       <= {DC_SHIFT_COPIES{control_run_cfg.dc_shift}};
      dc_shift_q_q       <= {DC_SHIFT_COPIES{control_run_cfg.dc_shift}};
      dc_mask_i_q        <= dc_mask;
      dc_mask_q_q        <= dc_mask;
      dc_target_high_i_q <= dc_target_i >>> control_run_cfg.dc_shift;
      dc_target_high_q_q <= dc_target_q >>> control_run_cfg.dc_shift;
      dc_target_low_i_q  <= dc_target_i & dc_mask;
      dc_target_low_q_q  <= dc_target_q & dc_mask;
    end
  end

  // DC loop
  // The update is defined per valid cycle, so the recurrence closes in one cycle. We never
  // shift a difference there: (T - E) >>> s is (T >>> s) - (E >>> s), less one where the low s
  // bits of T are below those of E, so the shifter works beside the compare and a single
  // three-input add with the borrow as carry follows them. The compare is a prefix tree rather
  // than a subtraction, because synthesis would chain it into the add's carry.
  localparam int unsigned COMPARE_LEVELS = $clog2(DC_ACC_W);
  localparam int unsigned COMPARE_W = 1 << COMPARE_LEVELS;

  function automatic logic less_than(input logic [DC_ACC_W-1:0] left,
                                     input logic [DC_ACC_W-1:0] right);
    logic [COMPARE_W-1:0] less;
    logic [COMPARE_W-1:0] equal;
    less  = '0;
    equal = '1;
    for (int bit_index = 0; bit_index < DC_ACC_W; bit_index++) begin
      less[bit_index]  = !left[bit_index] && right[bit_index];
      equal[bit_index] = left[bit_index] == right[bit_index];
    end
    for (int level = 0; level < COMPARE_LEVELS; level++) begin
      for (int group = 0; group < (COMPARE_W >> (level + 1)); group++) begin
        less[group]  = less[2*group+1] || (equal[2*group+1] && less[2*group]);
        equal[group] = equal[2*group+1] && equal[2*group];
      end
    end
    return less[0];
  endfunction

  // Sum of two words and a carry in, as a parallel-prefix (Kogge-Stone) adder. It is written out
  // because synthesis maps the loop's add onto a ripple chain, which is too slow here.
  function automatic logic [DC_ACC_W-1:0] prefix_add(
      input logic [DC_ACC_W-1:0] left, input logic [DC_ACC_W-1:0] right, input logic carry_in);
    logic [DC_ACC_W-1:0] propagate;
    logic [DC_ACC_W-1:0] group_generate;
    logic [DC_ACC_W-1:0] group_propagate;
    logic [DC_ACC_W-1:0] sum;
    propagate = left ^ right;
    group_generate = left & right;
    group_generate[0] = group_generate[0] | (propagate[0] & carry_in);
    group_propagate = propagate;
    for (int distance = 1; distance < DC_ACC_W; distance = distance * 2) begin
      for (int bit_index = DC_ACC_W - 1; bit_index >= distance; bit_index--) begin
        group_generate[bit_index] = group_generate[bit_index] |
            (group_propagate[bit_index] & group_generate[bit_index-distance]);
        group_propagate[bit_index] = group_propagate[bit_index] &
            group_propagate[bit_index-distance];
      end
    end
    sum = propagate ^ {group_generate[DC_ACC_W-2:0], carry_in};
    return sum;
  endfunction

  // acc - (acc >>> s) + target_high - borrow is acc + ~(acc >>> s) + target_high + !borrow, one
  // carry-save stage and one add with the borrow's complement as carry in
  function automatic dc_acc_t dc_next(
      input dc_acc_t acc, input dc_acc_t target_high, input logic [DC_ACC_W-1:0] target_low,
      input logic [DC_ACC_W-1:0] mask, input dc_shift_copies_t shift);
    logic    [DC_ACC_W-1:0] acc_high_inverse;
    logic    [DC_ACC_W-1:0] sum_word;
    logic    [DC_ACC_W-1:0] carry_word;
    logic                   borrow;
    dc_acc_t                acc_high;
    for (int copy = 0; copy < DC_SHIFT_COPIES; copy++) begin
      acc_high = acc >>> shift[copy];
      acc_high_inverse[copy*DC_SLICE_W+:DC_SLICE_W] = ~acc_high[copy*DC_SLICE_W+:DC_SLICE_W];
    end
    sum_word = acc ^ acc_high_inverse ^ target_high;
    carry_word = {
      (acc[DC_ACC_W-2:0] & acc_high_inverse[DC_ACC_W-2:0]) |
                  (acc[DC_ACC_W-2:0] & target_high[DC_ACC_W-2:0]) |
                  (acc_high_inverse[DC_ACC_W-2:0] & target_high[DC_ACC_W-2:0]),
      1'b0
    };
    borrow = less_than(target_low, acc & mask);
    return prefix_add(sum_word, carry_word, !borrow);
  endfunction

  dc_acc_t dc_acc_i_q;
  dc_acc_t dc_acc_q_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_acc_i_q <= '0;
      dc_acc_q_q <= '0;
    end else if (dc_update_q) begin
      dc_acc_i_q <= dc_next(
          dc_acc_i_q, dc_target_high_i_q, dc_target_low_i_q, dc_mask_i_q, dc_shift_i_q
      );
      dc_acc_q_q <= dc_next(
          dc_acc_q_q, dc_target_high_q_q, dc_target_low_q_q, dc_mask_q_q, dc_shift_q_q
      );
    end
  end

  // Rounded estimate, (E + 2048) >>> 12
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_loop_i_q <= '0;
      dc_loop_q_q <= '0;
    end else begin
      dc_loop_i_q <= dc_acc_i_q[DC_FRACTION+:DC_W] + DC_W'(dc_acc_i_q[DC_FRACTION-1]);
      dc_loop_q_q <= dc_acc_q_q[DC_FRACTION+:DC_W] + DC_W'(dc_acc_q_q[DC_FRACTION-1]);
    end
  end

  // Sample power and peak
  logic                                             stat_valid_s1;
  logic [SAMPLES_PER_CYCLE-1:0][SAMPLE_POWER_W-1:0] sample_power_s1;
  logic [SAMPLES_PER_CYCLE-1:0][         ADC_W-1:0] sample_peak_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_valid_s1 <= 1'b0;
    end else begin
      stat_valid_s1 <= valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        logic [ADC_W-1:0] magnitude_i;
        logic [ADC_W-1:0] magnitude_q;
        magnitude_i = magnitude(sample_s0[lane].i);
        magnitude_q = magnitude(sample_s0[lane].q);
        sample_power_s1[lane] <= SAMPLE_POWER_W'(magnitude_i) * SAMPLE_POWER_W'(magnitude_i)
            + SAMPLE_POWER_W'(magnitude_q) * SAMPLE_POWER_W'(magnitude_q);
        sample_peak_s1[lane] <= (magnitude_i > magnitude_q) ? magnitude_i : magnitude_q;
      end
    end
  end

  // Cycle power and peak
  logic                     stat_valid_s2;
  logic [CYCLE_POWER_W-1:0] cycle_power_s2;
  logic [        ADC_W-1:0] cycle_peak_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_valid_s2 <= 1'b0;
    end else begin
      stat_valid_s2 <= stat_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (stat_valid_s1) begin
      logic [CYCLE_POWER_W-1:0] lane_power_sum;
      logic [        ADC_W-1:0] lane_peak_max;
      lane_power_sum = '0;
      lane_peak_max  = '0;
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        lane_power_sum = lane_power_sum + CYCLE_POWER_W'(sample_power_s1[lane]);
        if (sample_peak_s1[lane] > lane_peak_max) begin
          lane_peak_max = sample_peak_s1[lane];
        end
      end
      cycle_power_s2 <= lane_power_sum;
      cycle_peak_s2  <= lane_peak_max;
    end
  end

  // Statistics window
  // A change of the window length restarts the window, so every snapshot covers exactly 2^W
  // valid cycles of one setting. The window end is only looked at while the stored length
  // matches the setting, so it is decided from the stored length alone.
  // The power sum adds in its low 20 bits only. The high part's increment and its all-ones test
  // are taken from the sum into flops every cycle. They are a cycle old, which is safe because a
  // cycle adds less than 2^18, so no carry follows a clear or another carry in the next cycle.
  // A change takes effect a cycle after it reaches the port. The restart is decided a cycle
  // ahead from the port and the next stored length, into a flop per register group, because it
  // reaches every statistics flop. The window end, too, gets gates of its own in every group.
  // The window count is split in halves, and the low half's carry reaches the high half a cycle
  // late. The end compare never sees the high half stale, because a carry is pending only while
  // the low half is zero, and a window of 2^17 or more ends with the low half all ones.
  logic [WINDOW_LOG2_W-1:0] window_setting_q;
  logic [WINDOW_LOG2_W-1:0] window_log2_q;
  logic [ WINDOW_LOW_W-1:0] window_low_q;
  logic [WINDOW_HIGH_W-1:0] window_high_q;
  logic                     window_carry_q;
  logic [     WINDOW_W-1:0] window_last_q;
  logic [WINDOW_LOG2_W-1:0] window_log2_next;
  logic                     window_at_last;
  (* keep *)logic [WINDOW_GROUPS-1:0] window_restart_q;
  (* dont_touch *)
  logic [WINDOW_GROUPS-1:0] window_end;
  logic [    POWER_LOW_W:0] power_low_sum;
  logic                     power_carry;
  logic                     power_saturate;
  logic [ POWER_HIGH_W-1:0] power_high_next_q;
  logic                     power_high_full_q;
  logic [      POWER_W-1:0] power_acc_q;
  logic [      POWER_W-1:0] power_next;
  logic [      POWER_W-1:0] power_snap_q;
  logic [        ADC_W-1:0] peak_acc_q;
  logic [        ADC_W-1:0] peak_next;
  logic [        ADC_W-1:0] peak_snap_q;

  assign window_log2_next = window_restart_q[WINDOW_GROUP_COUNT] ? window_setting_q : window_log2_q;
  assign window_at_last = ({window_high_q, window_low_q} == window_last_q);

  for (genvar group = 0; group < WINDOW_GROUPS; group++) begin : g_window_end
    assign window_end[group] = stat_valid_s2 && window_at_last;
  end
  assign power_low_sum = {1'b0, power_acc_q[POWER_LOW_W-1:0]} + (POWER_LOW_W + 1)'(cycle_power_s2);
  assign power_carry = power_low_sum[POWER_LOW_W];
  assign power_saturate = power_carry && power_high_full_q;
  assign peak_next = (cycle_peak_s2 > peak_acc_q) ? cycle_peak_s2 : peak_acc_q;

  always_comb begin
    power_next = {power_acc_q[POWER_W-1:POWER_LOW_W], power_low_sum[POWER_LOW_W-1:0]};
    if (power_saturate) begin
      power_next = '1;
    end else if (power_carry) begin
      power_next[POWER_W-1:POWER_LOW_W] = power_high_next_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_restart_q <= '0;
    end else begin
      window_restart_q <= {WINDOW_GROUPS{window_log2_next != control_run_cfg.stat_log2_window}};
    end
  end

  // Window length and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_log2_q  <= '0;
      window_last_q  <= '0;
      window_low_q   <= '0;
      window_high_q  <= '0;
      window_carry_q <= 1'b0;
    end else if (window_restart_q[WINDOW_GROUP_COUNT]) begin
      window_log2_q  <= window_setting_q;
      window_last_q  <= ~({WINDOW_W{1'b1}} << window_setting_q);
      window_low_q   <= '0;
      window_high_q  <= '0;
      window_carry_q <= 1'b0;
    end else if (window_end[WINDOW_GROUP_COUNT]) begin
      window_low_q   <= '0;
      window_high_q  <= '0;
      window_carry_q <= 1'b0;
    end else begin
      window_carry_q <= stat_valid_s2 && (&window_low_q);
      if (window_carry_q) begin
        window_high_q <= window_high_q + 1'b1;
      end
      if (stat_valid_s2) begin
        window_low_q <= window_low_q + 1'b1;
      end
    end
  end

  // Power sum and snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_acc_q  <= '0;
      power_snap_q <= '0;
    end else if (window_restart_q[WINDOW_GROUP_POWER]) begin
      power_acc_q <= '0;
    end else if (window_end[WINDOW_GROUP_POWER]) begin
      power_acc_q  <= '0;
      power_snap_q <= power_next;
    end else if (stat_valid_s2) begin
      power_acc_q <= power_next;
    end
  end

  // Peak and snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_acc_q  <= '0;
      peak_snap_q <= '0;
    end else if (window_restart_q[WINDOW_GROUP_PEAK]) begin
      peak_acc_q <= '0;
    end else if (window_end[WINDOW_GROUP_PEAK]) begin
      peak_acc_q  <= '0;
      peak_snap_q <= peak_next;
    end else if (stat_valid_s2) begin
      peak_acc_q <= peak_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_high_next_q <= POWER_HIGH_W'(1);
      power_high_full_q <= 1'b0;
      window_setting_q  <= '0;
    end else begin
      power_high_next_q <= power_acc_q[POWER_W-1:POWER_LOW_W] + 1'b1;
      power_high_full_q <= &power_acc_q[POWER_W-1:POWER_LOW_W];
      window_setting_q  <= control_run_cfg.stat_log2_window;
    end
  end

  // Clip total
  // The count adds in its low byte only. The high part's increment and its all-ones test are
  // taken from the count into flops every cycle, and a carry into an all-ones high part
  // saturates the count. They are a cycle old, which is safe because a beat adds at most eight
  // clips, so two carries are never in consecutive cycles.
  logic [   CLIP_LOW_W:0] clip_low_sum;
  logic [ CLIP_LOW_W-1:0] clip_low_q;
  logic [CLIP_HIGH_W-1:0] clip_high_q;
  logic [CLIP_HIGH_W-1:0] clip_high_next_q;
  logic                   clip_high_full_q;
  logic                   clip_carry;
  logic                   clip_saturate;

  assign clip_low_sum  = {1'b0, clip_low_q} + (CLIP_LOW_W + 1)'(beat_clip_count);
  assign clip_carry    = clip_low_sum[CLIP_LOW_W];
  assign clip_saturate = clip_carry && clip_high_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_low_q       <= '0;
      clip_high_q      <= '0;
      clip_high_next_q <= CLIP_HIGH_W'(1);
      clip_high_full_q <= 1'b0;
    end else begin
      clip_high_next_q <= clip_high_q + 1'b1;
      clip_high_full_q <= &clip_high_q;
      if (beat_valid_q) begin
        if (clip_saturate) begin
          clip_low_q <= '1;
        end else begin
          clip_low_q <= clip_low_sum[CLIP_LOW_W-1:0];
        end
        if (clip_carry && !clip_high_full_q) begin
          clip_high_q <= clip_high_next_q;
        end
      end
    end
  end

  // DC in use, as reported
  dc_t dc_report_i_q;
  dc_t dc_report_q_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_report_i_q <= '0;
      dc_report_q_q <= '0;
    end else begin
      dc_report_i_q <= dc_use_i;
      dc_report_q_q <= dc_use_q;
    end
  end

  assign ingress_control_stats.power      = power_snap_q;
  assign ingress_control_stats.peak       = peak_snap_q;
  assign ingress_control_stats.clip_total = {clip_high_q, clip_low_q};
  assign ingress_control_stats.dc_i       = dc_report_i_q;
  assign ingress_control_stats.dc_q       = dc_report_q_q;

endmodule
