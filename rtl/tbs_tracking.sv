// Tracking loops: fingers, shared CORDIC, FLL, PLL, DLL and lock monitor
//
// The fingers sum prompt, early and late products of every code period, the vector stage
// turns period and update sums into CORDIC vectors, and the loop stage closes the FLL, PLL
// and DLL on the CORDIC's results. A run start in tracking mode clears the loops and sends one
// update with zero corrections in the same cycle. Nothing runs while the enable is low. Periods
// that touch a scrambled capture, and while a pattern is committed the periods that acquisition
// reports missed, never reach the loop filters, so the NCOs coast on their last words.
module tbs_tracking
  import tbs_pkg::*;
  import tbs_tracking_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Only the mode and N of the run configuration, the loop half of the loop configuration
    // and the pattern's enable act here
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t                             control_run_cfg,
    input  loop_cfg_t                            control_loop_cfg,
    input  capture_cfg_t                         control_capture_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 control_tracking_enable,
    input  logic                                 control_ingress_run_start,
    input  track_chip_t   [      CHIP_LANES-1:0] resampler_tracking_chip,
    output logic                                 tracking_codegen_restart,
    output logic          [      SLOT_IDX_W-1:0] tracking_codegen_slot,
    output logic          [                 1:0] tracking_codegen_take,
    input  code_chip_e    [      CHIP_LANES-1:0] codegen_tracking_chip,
    input  logic                                 codegen_tracking_valid,
    output logic signed   [                31:0] tracking_derotator_freq,
    output logic          [                31:0] tracking_derotator_phase,
    output logic                                 tracking_derotator_update,
    output logic signed   [                31:0] tracking_resampler_rate,
    output logic signed   [                31:0] tracking_resampler_phase,
    output logic                                 tracking_resampler_update,
    output prompt_power_t                        tracking_acquisition_prompt,
    input  logic                                 acquisition_tracking_verdict_valid,
    input  logic                                 acquisition_tracking_verdict_miss,
    input  logic          [RUN_PERIOD_LOW_W-1:0] acquisition_tracking_verdict_period,
    output logic                                 tracking_control_carrier_lock,
    output logic                                 tracking_control_code_lock,
    output track_status_t                        tracking_control_status
);

  logic tracking_mode;
  logic run_start;
  logic enable;
  logic flush;

  assign tracking_mode         = control_run_cfg.mode == MODE_TRACKING;
  assign run_start             = tracking_mode && control_ingress_run_start;
  assign enable                = tracking_mode && control_tracking_enable;
  assign flush                 = run_start || !enable;

  assign tracking_codegen_slot = '0;

  // Fingers
  logic                                   fingers_loops_valid;
  period_fingers_t                        fingers_loops_period;
  capture_mark_t                          fingers_loops_capture;
  logic            [RUN_PERIOD_LOW_W-1:0] fingers_loops_run_period;
  logic                                   fingers_loops_scrambled;

  tbs_tracking_fingers u_fingers (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .run_start               (run_start),
      .enable                  (enable),
      .code_length             (control_run_cfg.code_length),
      .resampler_tracking_chip (resampler_tracking_chip),
      .tracking_codegen_restart(tracking_codegen_restart),
      .tracking_codegen_take   (tracking_codegen_take),
      .codegen_tracking_chip   (codegen_tracking_chip),
      .codegen_tracking_valid  (codegen_tracking_valid),
      .fingers_loops_valid     (fingers_loops_valid),
      .fingers_loops_period    (fingers_loops_period),
      .fingers_loops_capture   (fingers_loops_capture),
      .fingers_loops_run_period(fingers_loops_run_period),
      .fingers_loops_scrambled (fingers_loops_scrambled)
  );

  // Vectors
  prompt_power_t  prompt;
  logic           fll_stage;
  logic           pull_stage;
  logic           loops_vectors_fll_done;
  logic           vectors_loops_fll_hold;
  logic           cordic_in_valid;
  vector_kind_e   cordic_in_tag;
  cordic_vector_t cordic_in_vector;

  tbs_tracking_vectors u_vectors (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .flush                              (flush),
      .log2_periods                       (control_loop_cfg.track.log2_periods),
      .fll_stage                          (fll_stage),
      .pull_stage                         (pull_stage),
      .loops_vectors_fll_done             (loops_vectors_fll_done),
      .fingers_loops_valid                (fingers_loops_valid),
      .fingers_loops_period               (fingers_loops_period),
      .fingers_loops_capture              (fingers_loops_capture),
      .fingers_loops_run_period           (fingers_loops_run_period),
      .fingers_loops_scrambled            (fingers_loops_scrambled),
      .pattern                            (control_capture_cfg.scramble.enable),
      .acquisition_tracking_verdict_valid (acquisition_tracking_verdict_valid),
      .acquisition_tracking_verdict_miss  (acquisition_tracking_verdict_miss),
      .acquisition_tracking_verdict_period(acquisition_tracking_verdict_period),
      .vectors_loops_fll_hold             (vectors_loops_fll_hold),
      .tracking_acquisition_prompt        (prompt),
      .cordic_in_valid                    (cordic_in_valid),
      .cordic_in_tag                      (cordic_in_tag),
      .cordic_in_vector                   (cordic_in_vector)
  );

  // CORDIC
  logic                   cordic_out_valid;
  logic [            1:0] cordic_out_tag;
  logic [    ANGLE_W-1:0] cordic_out_angle;
  logic [MAGNITUDE_W-1:0] cordic_out_magnitude;

  tbs_tracking_cordic #(
      .VECTOR_TAG_W(2)
  ) u_cordic (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (flush),
      .cordic_in_valid     (cordic_in_valid),
      .cordic_in_tag       (cordic_in_tag),
      .cordic_in_vector    (cordic_in_vector),
      .cordic_out_valid    (cordic_out_valid),
      .cordic_out_tag      (cordic_out_tag),
      .cordic_out_angle    (cordic_out_angle),
      .cordic_out_magnitude(cordic_out_magnitude)
  );

  // Loops
  logic signed [LOOP_W-1:0] loop_derotator_freq;
  logic        [LOOP_W-1:0] loop_derotator_phase;
  logic                     loop_derotator_update;
  logic signed [LOOP_W-1:0] loop_resampler_rate;
  logic signed [LOOP_W-1:0] loop_resampler_phase;
  logic                     loop_resampler_update;

  tbs_tracking_loops u_loops (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .run_start                    (control_ingress_run_start),
      .tracking_mode                (tracking_mode),
      .flush                        (flush),
      .track_cfg                    (control_loop_cfg.track),
      .code_length                  (control_run_cfg.code_length),
      .cordic_out_valid             (cordic_out_valid),
      .cordic_out_tag               (vector_kind_e'(cordic_out_tag)),
      .cordic_out_angle             (cordic_out_angle),
      .cordic_out_magnitude         (cordic_out_magnitude),
      .fll_stage                    (fll_stage),
      .pull_stage                   (pull_stage),
      .loops_vectors_fll_done       (loops_vectors_fll_done),
      .vectors_loops_fll_hold       (vectors_loops_fll_hold),
      .loop_derotator_freq          (loop_derotator_freq),
      .loop_derotator_phase         (loop_derotator_phase),
      .loop_derotator_update        (loop_derotator_update),
      .loop_resampler_rate          (loop_resampler_rate),
      .loop_resampler_phase         (loop_resampler_phase),
      .loop_resampler_update        (loop_resampler_update),
      .tracking_control_carrier_lock(tracking_control_carrier_lock),
      .tracking_control_code_lock   (tracking_control_code_lock),
      .tracking_control_status      (tracking_control_status)
  );

  // Outputs
  // The run start's zero update leaves in the pulse's own cycle, so it reaches the derotator
  // well ahead of the run-start beat, and it replaces any update of the old run. Results
  // already registered when the enable falls are dropped at the port.
  assign tracking_acquisition_prompt.valid = enable && prompt.valid;
  assign tracking_acquisition_prompt.power = prompt.power;
  assign tracking_acquisition_prompt.run_period_low = prompt.run_period_low;
  assign tracking_acquisition_prompt.capture = prompt.capture;

  assign tracking_derotator_update = run_start || (enable && loop_derotator_update);
  assign tracking_derotator_freq = run_start ? '0 : loop_derotator_freq;
  assign tracking_derotator_phase = run_start ? '0 : loop_derotator_phase;
  assign tracking_resampler_update = run_start || (enable && loop_resampler_update);
  assign tracking_resampler_rate = run_start ? '0 : loop_resampler_rate;
  assign tracking_resampler_phase = run_start ? '0 : loop_resampler_phase;

endmodule
