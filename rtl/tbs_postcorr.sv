// Tabernas-UWB post-correlator
//
// The post-correlator turns a buffer that the accumulator has finished into up to four CIRs.
// Each pass streams the buffer once, two bins a cycle, past 128 lanes that each build one
// on-time and one mid-chip tap while a 129-chip code window shifts along, so a code of N chips
// costs ceil(N/2) x ceil(N/128) cycles. Finished passes drain through a holding bank as pairs of
// taps, with the m-sequence floor removed where the slot asks for it, and the last pass of a
// capture clears the buffer behind its reads before the buffer is released. A scrambled
// capture's job instead moves the live correlator's result bank onto the same tap stream, in
// the order in which the captures ended.
module tbs_postcorr
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  run_cfg_t                           control_run_cfg,
    input  capture_cfg_t [       CONTEXTS-1:0] control_ctx_cfg,
    input  logic                               control_codegen_mem_write,
    input  logic                               accumulator_postcorr_job_valid,
    output logic                               postcorr_accumulator_job_ready,
    input  logic                               accumulator_postcorr_job_buffer,
    input  logic         [          TAG_W-1:0] accumulator_postcorr_job_tag,
    input  logic                               accumulator_postcorr_job_clear_only,
    output logic                               postcorr_accumulator_read_valid,
    output logic                               postcorr_accumulator_read_buffer,
    output logic         [     PAIR_IDX_W-1:0] postcorr_accumulator_read_pair,
    output logic                               postcorr_accumulator_read_clear,
    input  logic                               accumulator_postcorr_read_valid,
    input  bin_t         [                1:0] accumulator_postcorr_read_ontime,
    input  bin_t         [                1:0] accumulator_postcorr_read_midchip,
    output logic                               postcorr_accumulator_release_valid,
    output logic                               postcorr_accumulator_release_buffer,
    output logic                               postcorr_codegen_main_restart,
    output logic         [     SLOT_IDX_W-1:0] postcorr_codegen_main_slot,
    output logic         [                1:0] postcorr_codegen_main_take,
    input  code_chip_e   [     CHIP_LANES-1:0] codegen_postcorr_main_chip,
    input  logic                               codegen_postcorr_main_valid,
    output logic                               postcorr_codegen_shadow_restart,
    output logic         [     SLOT_IDX_W-1:0] postcorr_codegen_shadow_slot,
    output logic         [                1:0] postcorr_codegen_shadow_take,
    input  code_chip_e   [     CHIP_LANES-1:0] codegen_postcorr_shadow_chip,
    input  logic                               codegen_postcorr_shadow_valid,
    input  logic                               livecorr_postcorr_job_pending,
    input  logic                               livecorr_postcorr_job_valid,
    output logic                               postcorr_livecorr_job_ready,
    input  logic         [          TAG_W-1:0] livecorr_postcorr_job_tag,
    output logic                               postcorr_livecorr_read_valid,
    output logic         [LIVE_PAIR_IDX_W-1:0] postcorr_livecorr_read_pair,
    input  logic                               livecorr_postcorr_read_valid,
    input  tap_t         [                1:0] livecorr_postcorr_read_ontime,
    input  tap_t         [                1:0] livecorr_postcorr_read_midchip,
    output logic                               postcorr_livecorr_release,
    output logic                               postcorr_compressor_valid,
    input  logic                               compressor_postcorr_ready,
    output tap_pair_t                          postcorr_compressor_taps
);

  // The read data is timed by our own request pipeline, so its valid is only looked at by the
  // bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_read_valid;
  logic unused_live_read_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_read_valid = accumulator_postcorr_read_valid;
  assign unused_live_read_valid = livecorr_postcorr_read_valid;

  logic                                               sequencer_loader_valid;
  logic        [    SLOT_IDX_W-1:0]                   sequencer_loader_code;
  logic        [    CODE_LEN_W-1:0]                   sequencer_loader_length;
  logic        [        PASS_W-1:0]                   sequencer_loader_pass_last;
  logic                                               loader_sequencer_accept;
  logic                                               sequencer_loader_flush;
  logic                                               loader_sequencer_shadow_full;
  logic                                               sequencer_loader_swap;
  logic        [       ENGINES-1:0][FEED_COUNT_W-1:0] loader_sequencer_feed_count;
  code_chip_e  [       ENGINES-1:0][             1:0] loader_sequencer_feed_chip;
  logic        [       ENGINES-1:0][             1:0] sequencer_loader_feed_pop;
  code_chip_e  [        WINDOW-1:0]                   loader_lanes_handover;
  logic        [       ENGINES-1:0]                   loader_codegen_restart;
  logic        [       ENGINES-1:0][  SLOT_IDX_W-1:0] loader_codegen_slot;
  logic        [       ENGINES-1:0][             1:0] loader_codegen_take;
  code_chip_e  [       ENGINES-1:0][  CHIP_LANES-1:0] codegen_loader_chip;
  logic        [       ENGINES-1:0]                   codegen_loader_valid;
  lane_ctrl_t                                         sequencer_lanes_ctrl;
  lane_ctrl_t                                         lanes_dc_ctrl;
  bin_t        [               1:0]                   lanes_dc_ontime;
  bin_t        [               1:0]                   lanes_dc_midchip;
  logic        [CONTROL_COPIES-1:0]                   holding_lanes_shift_next;
  logic                                               lanes_holding_capture;
  pass_desc_t                                         lanes_holding_desc;
  hold_entry_t [               1:0]                   lanes_holding_head;
  tap_t                                               dc_holding_ontime;
  tap_t                                               dc_holding_midchip;
  logic                                               holding_sequencer_tap_fire;
  logic                                               drain_sequencer_job_valid;
  logic                                               sequencer_drain_job_ready;
  logic                                               holding_drain_valid;
  logic                                               drain_holding_ready;
  tap_pair_t                                          holding_drain_taps;

  // Engine ports
  assign postcorr_codegen_main_restart = loader_codegen_restart[0];
  assign postcorr_codegen_main_slot = loader_codegen_slot[0];
  assign postcorr_codegen_main_take = loader_codegen_take[0];
  assign postcorr_codegen_shadow_restart = loader_codegen_restart[1];
  assign postcorr_codegen_shadow_slot = loader_codegen_slot[1];
  assign postcorr_codegen_shadow_take = loader_codegen_take[1];
  assign codegen_loader_chip[0] = codegen_postcorr_main_chip;
  assign codegen_loader_chip[1] = codegen_postcorr_shadow_chip;
  assign codegen_loader_valid = {codegen_postcorr_shadow_valid, codegen_postcorr_main_valid};

  tbs_postcorr_sequencer u_sequencer (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .control_run_cfg                    (control_run_cfg),
      .control_ctx_cfg                    (control_ctx_cfg),
      .control_codegen_mem_write          (control_codegen_mem_write),
      .accumulator_postcorr_job_valid     (drain_sequencer_job_valid),
      .postcorr_accumulator_job_ready     (sequencer_drain_job_ready),
      .accumulator_postcorr_job_buffer    (accumulator_postcorr_job_buffer),
      .accumulator_postcorr_job_tag       (accumulator_postcorr_job_tag),
      .accumulator_postcorr_job_clear_only(accumulator_postcorr_job_clear_only),
      .postcorr_accumulator_read_valid    (postcorr_accumulator_read_valid),
      .postcorr_accumulator_read_buffer   (postcorr_accumulator_read_buffer),
      .postcorr_accumulator_read_pair     (postcorr_accumulator_read_pair),
      .postcorr_accumulator_read_clear    (postcorr_accumulator_read_clear),
      .postcorr_accumulator_release_valid (postcorr_accumulator_release_valid),
      .postcorr_accumulator_release_buffer(postcorr_accumulator_release_buffer),
      .sequencer_loader_valid             (sequencer_loader_valid),
      .sequencer_loader_code              (sequencer_loader_code),
      .sequencer_loader_length            (sequencer_loader_length),
      .sequencer_loader_pass_last         (sequencer_loader_pass_last),
      .loader_sequencer_accept            (loader_sequencer_accept),
      .sequencer_loader_flush             (sequencer_loader_flush),
      .loader_sequencer_shadow_full       (loader_sequencer_shadow_full),
      .sequencer_loader_swap              (sequencer_loader_swap),
      .loader_sequencer_feed_count        (loader_sequencer_feed_count),
      .loader_sequencer_feed_chip         (loader_sequencer_feed_chip),
      .sequencer_loader_feed_pop          (sequencer_loader_feed_pop),
      .sequencer_lanes_ctrl               (sequencer_lanes_ctrl),
      .holding_sequencer_tap_fire         (holding_sequencer_tap_fire)
  );

  tbs_postcorr_codeload u_codeload (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sequencer_loader_valid      (sequencer_loader_valid),
      .sequencer_loader_code       (sequencer_loader_code),
      .sequencer_loader_length     (sequencer_loader_length),
      .sequencer_loader_pass_last  (sequencer_loader_pass_last),
      .loader_sequencer_accept     (loader_sequencer_accept),
      .sequencer_loader_flush      (sequencer_loader_flush),
      .loader_sequencer_shadow_full(loader_sequencer_shadow_full),
      .sequencer_loader_swap       (sequencer_loader_swap),
      .loader_sequencer_feed_count (loader_sequencer_feed_count),
      .loader_sequencer_feed_chip  (loader_sequencer_feed_chip),
      .sequencer_loader_feed_pop   (sequencer_loader_feed_pop),
      .loader_lanes_handover       (loader_lanes_handover),
      .loader_codegen_restart      (loader_codegen_restart),
      .loader_codegen_slot         (loader_codegen_slot),
      .loader_codegen_take         (loader_codegen_take),
      .codegen_loader_chip         (codegen_loader_chip),
      .codegen_loader_valid        (codegen_loader_valid)
  );

  tbs_postcorr_lane_array u_lane_array (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .sequencer_lanes_ctrl             (sequencer_lanes_ctrl),
      .accumulator_postcorr_read_ontime (accumulator_postcorr_read_ontime),
      .accumulator_postcorr_read_midchip(accumulator_postcorr_read_midchip),
      .loader_lanes_handover            (loader_lanes_handover),
      .lanes_dc_ctrl                    (lanes_dc_ctrl),
      .lanes_dc_ontime                  (lanes_dc_ontime),
      .lanes_dc_midchip                 (lanes_dc_midchip),
      .holding_lanes_shift_next         (holding_lanes_shift_next),
      .lanes_holding_capture            (lanes_holding_capture),
      .lanes_holding_desc               (lanes_holding_desc),
      .lanes_holding_head               (lanes_holding_head)
  );

  tbs_postcorr_dc u_dc (
      .clk               (clk),
      .rst_n             (rst_n),
      .lanes_dc_ctrl     (lanes_dc_ctrl),
      .lanes_dc_ontime   (lanes_dc_ontime),
      .lanes_dc_midchip  (lanes_dc_midchip),
      .dc_holding_ontime (dc_holding_ontime),
      .dc_holding_midchip(dc_holding_midchip)
  );

  tbs_postcorr_holding u_holding (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lanes_holding_capture     (lanes_holding_capture),
      .lanes_holding_desc        (lanes_holding_desc),
      .lanes_holding_head        (lanes_holding_head),
      .holding_lanes_shift_next  (holding_lanes_shift_next),
      .dc_holding_ontime         (dc_holding_ontime),
      .dc_holding_midchip        (dc_holding_midchip),
      .postcorr_compressor_valid (holding_drain_valid),
      .compressor_postcorr_ready (drain_holding_ready),
      .postcorr_compressor_taps  (holding_drain_taps),
      .holding_sequencer_tap_fire(holding_sequencer_tap_fire)
  );

  tbs_postcorr_drain u_drain (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .livecorr_postcorr_job_pending      (livecorr_postcorr_job_pending),
      .livecorr_postcorr_job_valid        (livecorr_postcorr_job_valid),
      .postcorr_livecorr_job_ready        (postcorr_livecorr_job_ready),
      .livecorr_postcorr_job_tag          (livecorr_postcorr_job_tag),
      .postcorr_livecorr_read_valid       (postcorr_livecorr_read_valid),
      .postcorr_livecorr_read_pair        (postcorr_livecorr_read_pair),
      .livecorr_postcorr_read_ontime      (livecorr_postcorr_read_ontime),
      .livecorr_postcorr_read_midchip     (livecorr_postcorr_read_midchip),
      .postcorr_livecorr_release          (postcorr_livecorr_release),
      .accumulator_postcorr_job_valid     (accumulator_postcorr_job_valid),
      .postcorr_accumulator_job_ready     (postcorr_accumulator_job_ready),
      .accumulator_postcorr_job_clear_only(accumulator_postcorr_job_clear_only),
      .drain_sequencer_job_valid          (drain_sequencer_job_valid),
      .sequencer_drain_job_ready          (sequencer_drain_job_ready),
      .holding_drain_valid                (holding_drain_valid),
      .drain_holding_ready                (drain_holding_ready),
      .holding_drain_taps                 (holding_drain_taps),
      .postcorr_compressor_valid          (postcorr_compressor_valid),
      .compressor_postcorr_ready          (compressor_postcorr_ready),
      .postcorr_compressor_taps           (postcorr_compressor_taps)
  );

endmodule
