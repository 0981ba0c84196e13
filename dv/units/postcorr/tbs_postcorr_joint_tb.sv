// Accumulator and post-correlator joined as in tbs_top, with the chip stream, the code engines
// and the tap sink left at the ports for the testbench
module tbs_postcorr_joint_tb
  import tbs_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  run_cfg_t                       control_run_cfg,
    input  capture_cfg_t  [  CONTEXTS-1:0] control_ctx_cfg,
    input  logic                           control_codegen_mem_write,
    input  chip_t         [           1:0] resampler_accumulator_chip,
    input  logic          [           1:0] resampler_accumulator_valid,
    output logic                           accumulator_control_ready,
    output logic                           accumulator_control_clean,
    output logic                           accumulator_control_correlating,
    output capture_mark_t                  accumulator_control_dropped,
    output logic                           postcorr_codegen_main_restart,
    output logic          [SLOT_IDX_W-1:0] postcorr_codegen_main_slot,
    output logic          [           1:0] postcorr_codegen_main_take,
    input  code_chip_e    [CHIP_LANES-1:0] codegen_postcorr_main_chip,
    input  logic                           codegen_postcorr_main_valid,
    output logic                           postcorr_codegen_shadow_restart,
    output logic          [SLOT_IDX_W-1:0] postcorr_codegen_shadow_slot,
    output logic          [           1:0] postcorr_codegen_shadow_take,
    input  code_chip_e    [CHIP_LANES-1:0] codegen_postcorr_shadow_chip,
    input  logic                           codegen_postcorr_shadow_valid,
    output logic                           postcorr_compressor_valid,
    input  logic                           compressor_postcorr_ready,
    output tap_pair_t                      postcorr_compressor_taps
);

  // Hand-over nets, watched by the testbench
  logic                  accumulator_postcorr_job_valid;
  logic                  postcorr_accumulator_job_ready;
  logic                  accumulator_postcorr_job_buffer;
  logic [     TAG_W-1:0] accumulator_postcorr_job_tag;
  logic                  accumulator_postcorr_job_clear_only;
  logic                  postcorr_accumulator_read_valid;
  logic                  postcorr_accumulator_read_buffer;
  logic [PAIR_IDX_W-1:0] postcorr_accumulator_read_pair;
  logic                  postcorr_accumulator_read_clear;
  logic                  accumulator_postcorr_read_valid;
  bin_t [           1:0] accumulator_postcorr_read_ontime;
  bin_t [           1:0] accumulator_postcorr_read_midchip;
  logic                  postcorr_accumulator_release_valid;
  logic                  postcorr_accumulator_release_buffer;

  tbs_accumulator u_accumulator (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .control_ctx_cfg                    (control_ctx_cfg),
      .control_accumulator_abort          ('0),
      .resampler_accumulator_chip         (resampler_accumulator_chip),
      .resampler_accumulator_valid        (resampler_accumulator_valid),
      .accumulator_control_ready          (accumulator_control_ready),
      .accumulator_control_clean          (accumulator_control_clean),
      .accumulator_control_correlating    (accumulator_control_correlating),
      .accumulator_control_dropped        (accumulator_control_dropped),
      .accumulator_postcorr_job_valid     (accumulator_postcorr_job_valid),
      .postcorr_accumulator_job_ready     (postcorr_accumulator_job_ready),
      .accumulator_postcorr_job_buffer    (accumulator_postcorr_job_buffer),
      .accumulator_postcorr_job_tag       (accumulator_postcorr_job_tag),
      .accumulator_postcorr_job_clear_only(accumulator_postcorr_job_clear_only),
      .postcorr_accumulator_read_valid    (postcorr_accumulator_read_valid),
      .postcorr_accumulator_read_buffer   (postcorr_accumulator_read_buffer),
      .postcorr_accumulator_read_pair     (postcorr_accumulator_read_pair),
      .postcorr_accumulator_read_clear    (postcorr_accumulator_read_clear),
      .accumulator_postcorr_read_valid    (accumulator_postcorr_read_valid),
      .accumulator_postcorr_read_ontime   (accumulator_postcorr_read_ontime),
      .accumulator_postcorr_read_midchip  (accumulator_postcorr_read_midchip),
      .postcorr_accumulator_release_valid (postcorr_accumulator_release_valid),
      .postcorr_accumulator_release_buffer(postcorr_accumulator_release_buffer)
  );

  tbs_postcorr u_postcorr (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .control_run_cfg                    (control_run_cfg),
      .control_ctx_cfg                    (control_ctx_cfg),
      .control_codegen_mem_write          (control_codegen_mem_write),
      .accumulator_postcorr_job_valid     (accumulator_postcorr_job_valid),
      .postcorr_accumulator_job_ready     (postcorr_accumulator_job_ready),
      .accumulator_postcorr_job_buffer    (accumulator_postcorr_job_buffer),
      .accumulator_postcorr_job_tag       (accumulator_postcorr_job_tag),
      .accumulator_postcorr_job_clear_only(accumulator_postcorr_job_clear_only),
      .postcorr_accumulator_read_valid    (postcorr_accumulator_read_valid),
      .postcorr_accumulator_read_buffer   (postcorr_accumulator_read_buffer),
      .postcorr_accumulator_read_pair     (postcorr_accumulator_read_pair),
      .postcorr_accumulator_read_clear    (postcorr_accumulator_read_clear),
      .accumulator_postcorr_read_valid    (accumulator_postcorr_read_valid),
      .accumulator_postcorr_read_ontime   (accumulator_postcorr_read_ontime),
      .accumulator_postcorr_read_midchip  (accumulator_postcorr_read_midchip),
      .postcorr_accumulator_release_valid (postcorr_accumulator_release_valid),
      .postcorr_accumulator_release_buffer(postcorr_accumulator_release_buffer),
      .postcorr_codegen_main_restart      (postcorr_codegen_main_restart),
      .postcorr_codegen_main_slot         (postcorr_codegen_main_slot),
      .postcorr_codegen_main_take         (postcorr_codegen_main_take),
      .codegen_postcorr_main_chip         (codegen_postcorr_main_chip),
      .codegen_postcorr_main_valid        (codegen_postcorr_main_valid),
      .postcorr_codegen_shadow_restart    (postcorr_codegen_shadow_restart),
      .postcorr_codegen_shadow_slot       (postcorr_codegen_shadow_slot),
      .postcorr_codegen_shadow_take       (postcorr_codegen_shadow_take),
      .codegen_postcorr_shadow_chip       (codegen_postcorr_shadow_chip),
      .codegen_postcorr_shadow_valid      (codegen_postcorr_shadow_valid),
      .livecorr_postcorr_job_pending      (1'b0),
      .livecorr_postcorr_job_valid        (1'b0),
      .postcorr_livecorr_job_ready        (),
      .livecorr_postcorr_job_tag          ('0),
      .postcorr_livecorr_read_valid       (),
      .postcorr_livecorr_read_pair        (),
      .livecorr_postcorr_read_valid       (1'b0),
      .livecorr_postcorr_read_ontime      ('0),
      .livecorr_postcorr_read_midchip     ('0),
      .postcorr_livecorr_release          (),
      .postcorr_compressor_valid          (postcorr_compressor_valid),
      .compressor_postcorr_ready          (compressor_postcorr_ready),
      .postcorr_compressor_taps           (postcorr_compressor_taps)
  );

endmodule
