// Farrow resampler, chip numberer and elastic buffer
//
// The timing NCO places chip instants on the derotated sample stream, and the cubic Farrow
// filter computes each chip's on-time and mid-chip values. The numberer gives every chip its
// bin, shifted by the acquired alignment in tracking mode, decides the capture boundaries and
// copies every chip to tracking. The pattern of scrambled captures decides their slots and
// keystream positions. The elastic buffer hands the accumulator two chips a cycle, or the live
// correlator the chips of scrambled captures, slipping and logging whole slip units when it
// fills.
module tbs_resampler
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
#(
    parameter int unsigned ELASTIC_CHIPS = ELASTIC_DEPTH
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  run_cfg_t                            control_run_cfg,
    input  capture_cfg_t                        control_capture_cfg,
    input  scramble_cfg_t                       control_scramble_next,
    input  logic                                control_scramble_load,
    // Timestamps come with the beats, so the time counter itself is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [      TIME_W-1:0] control_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                control_resampler_capture_enable,
    input  logic                                control_resampler_run_open,
    input  logic                                control_resampler_end_request,
    input  logic                                control_resampler_abort,
    input  logic             [       TAG_W-1:0] control_resampler_tag,
    input  logic                                control_resampler_tag_valid,
    input  logic signed      [      RATE_W-1:0] tracking_resampler_rate,
    input  logic signed      [     PHASE_W-1:0] tracking_resampler_phase,
    input  logic                                tracking_resampler_update,
    input  acq_align_t                          acquisition_resampler_align,
    input  sample_beat_t                        derotator_resampler_beat,
    output capture_start_t                      resampler_control_start,
    output capture_end_t                        resampler_control_end,
    output capture_mark_t                       resampler_control_dropped,
    output capture_mark_t                       resampler_control_aborted,
    output logic                                resampler_control_run_started,
    output capture_slip_t                       resampler_control_slip,
    output capture_mark_t                       resampler_control_gap,
    output capture_clip_t                       resampler_control_clip,
    output chip_t            [             1:0] resampler_accumulator_chip,
    output logic             [             1:0] resampler_accumulator_valid,
    output logic             [             1:0] resampler_livecorr_valid,
    output scrambled_start_t                    resampler_livecorr_start,
    output capture_kind_e                       resampler_control_next_kind,
    output logic             [RUN_PERIOD_W-1:0] resampler_control_run_period,
    output keystream_next_t                     resampler_keystream_next,
    output track_chip_t      [  CHIP_LANES-1:0] resampler_tracking_chip
);

  logic nco_farrow_valid;
  chip_sample_t [SAMPLES_PER_CYCLE-1:0] nco_farrow_sample;
  beat_job_t nco_farrow_job;

  logic farrow_numberer_valid;
  logic farrow_numberer_valid_copy;
  beat_info_t farrow_numberer_info;
  run_starts_t farrow_numberer_run_start;
  logic [BIN_IDX_W-1:0] farrow_numberer_start_last_bin;
  logic [BIN_IDX_W-1:0] farrow_numberer_start_distance;
  farrow_chip_t [CHIP_LANES-1:0] farrow_numberer_chip;
  logic [CHIP_LANES-1:0][CLAMP_COUNT_W-1:0] farrow_numberer_clamp;
  logic farrow_numberer_next_align;
  logic [BIN_IDX_W-1:0] farrow_numberer_next_delta;
  logic [CODE_LEN_W-1:0] farrow_numberer_next_delta_wrap;

  numbered_chip_t [CHIP_LANES-1:0] numberer_elastic_chip;

  logic numberer_pattern_run_start;
  logic numberer_pattern_step;
  logic numberer_pattern_armed;
  logic pattern_numberer_slot;
  logic pattern_numberer_wait;
  logic pattern_numberer_span;
  logic pattern_numberer_first_slot;
  logic [KS_POS_W-1:0] pattern_numberer_position;
  logic [PERIOD_W-1:0] pattern_numberer_span_last;
  logic [RUN_PERIOD_LOW_W-1:0] pattern_numberer_period_low;

  tbs_resampler_nco u_nco (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .control_run_cfg            (control_run_cfg),
      .control_capture_cfg        (control_capture_cfg),
      .tracking_resampler_rate    (tracking_resampler_rate),
      .tracking_resampler_phase   (tracking_resampler_phase),
      .tracking_resampler_update  (tracking_resampler_update),
      .acquisition_resampler_align(acquisition_resampler_align),
      .derotator_resampler_beat   (derotator_resampler_beat),
      .nco_farrow_valid           (nco_farrow_valid),
      .nco_farrow_sample          (nco_farrow_sample),
      .nco_farrow_job             (nco_farrow_job)
  );

  tbs_resampler_farrow u_farrow (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .nco_farrow_valid               (nco_farrow_valid),
      .nco_farrow_sample              (nco_farrow_sample),
      .nco_farrow_job                 (nco_farrow_job),
      .farrow_numberer_valid          (farrow_numberer_valid),
      .farrow_numberer_valid_copy     (farrow_numberer_valid_copy),
      .farrow_numberer_info           (farrow_numberer_info),
      .farrow_numberer_run_start      (farrow_numberer_run_start),
      .farrow_numberer_start_last_bin (farrow_numberer_start_last_bin),
      .farrow_numberer_start_distance (farrow_numberer_start_distance),
      .farrow_numberer_chip           (farrow_numberer_chip),
      .farrow_numberer_clamp          (farrow_numberer_clamp),
      .farrow_numberer_next_align     (farrow_numberer_next_align),
      .farrow_numberer_next_delta     (farrow_numberer_next_delta),
      .farrow_numberer_next_delta_wrap(farrow_numberer_next_delta_wrap)
  );

  tbs_resampler_numberer u_numberer (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .control_capture_cfg             (control_capture_cfg),
      .control_resampler_capture_enable(control_resampler_capture_enable),
      .control_resampler_run_open      (control_resampler_run_open),
      .control_resampler_end_request   (control_resampler_end_request),
      .control_resampler_abort         (control_resampler_abort),
      .control_resampler_tag           (control_resampler_tag),
      .control_resampler_tag_valid     (control_resampler_tag_valid),
      .farrow_numberer_valid           (farrow_numberer_valid),
      .farrow_numberer_valid_copy      (farrow_numberer_valid_copy),
      .farrow_numberer_info            (farrow_numberer_info),
      .farrow_numberer_run_start       (farrow_numberer_run_start),
      .farrow_numberer_start_last_bin  (farrow_numberer_start_last_bin),
      .farrow_numberer_start_distance  (farrow_numberer_start_distance),
      .farrow_numberer_chip            (farrow_numberer_chip),
      .farrow_numberer_clamp           (farrow_numberer_clamp),
      .farrow_numberer_next_align      (farrow_numberer_next_align),
      .farrow_numberer_next_delta      (farrow_numberer_next_delta),
      .farrow_numberer_next_delta_wrap (farrow_numberer_next_delta_wrap),
      .pattern_numberer_slot           (pattern_numberer_slot),
      .pattern_numberer_wait           (pattern_numberer_wait),
      .pattern_numberer_span           (pattern_numberer_span),
      .pattern_numberer_first_slot     (pattern_numberer_first_slot),
      .pattern_numberer_position       (pattern_numberer_position),
      .pattern_numberer_span_last      (pattern_numberer_span_last),
      .pattern_numberer_period_low     (pattern_numberer_period_low),
      .numberer_pattern_run_start      (numberer_pattern_run_start),
      .numberer_pattern_step           (numberer_pattern_step),
      .numberer_pattern_armed          (numberer_pattern_armed),
      .numberer_elastic_chip           (numberer_elastic_chip),
      .resampler_tracking_chip         (resampler_tracking_chip),
      .resampler_control_start         (resampler_control_start),
      .resampler_control_end           (resampler_control_end),
      .resampler_control_dropped       (resampler_control_dropped),
      .resampler_control_aborted       (resampler_control_aborted),
      .resampler_control_gap           (resampler_control_gap),
      .resampler_control_clip          (resampler_control_clip),
      .resampler_livecorr_start        (resampler_livecorr_start),
      .resampler_control_run_started   (resampler_control_run_started)
  );

  tbs_resampler_pattern u_pattern (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .control_scramble            (control_capture_cfg.scramble),
      .control_scramble_next       (control_scramble_next),
      .control_scramble_load       (control_scramble_load),
      .numberer_pattern_run_start  (numberer_pattern_run_start),
      .numberer_pattern_step       (numberer_pattern_step),
      .numberer_pattern_armed      (numberer_pattern_armed),
      .pattern_numberer_slot       (pattern_numberer_slot),
      .pattern_numberer_wait       (pattern_numberer_wait),
      .pattern_numberer_span       (pattern_numberer_span),
      .pattern_numberer_first_slot (pattern_numberer_first_slot),
      .pattern_numberer_position   (pattern_numberer_position),
      .pattern_numberer_span_last  (pattern_numberer_span_last),
      .pattern_numberer_period_low (pattern_numberer_period_low),
      .resampler_control_run_period(resampler_control_run_period),
      .resampler_control_next_kind (resampler_control_next_kind),
      .resampler_keystream_next    (resampler_keystream_next)
  );

  tbs_resampler_elastic #(
      .DEPTH(ELASTIC_CHIPS)
  ) u_elastic (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .numberer_elastic_chip      (numberer_elastic_chip),
      .resampler_accumulator_chip (resampler_accumulator_chip),
      .resampler_accumulator_valid(resampler_accumulator_valid),
      .resampler_livecorr_valid   (resampler_livecorr_valid),
      .resampler_control_slip     (resampler_control_slip)
  );

endmodule
