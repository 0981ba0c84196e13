// Tabernas-UWB channel-sounding and ranging baseband
//
// The front end cleans, derotates and resamples four converter samples a cycle onto the
// transmitter's chip grid. The accumulator averages P code periods into one of two buffers
// while the post-correlator turns the other into up to four CIRs, which the compressor and the
// readout write to a ring in system memory, with the first-path TOA of every code. In tracking
// mode acquisition finds the code phase on the ingress beats, and the loops then steer the
// derotator and the resampler's timing NCO from the chip stream ahead of the elastic buffer.
// Scrambled captures bypass the accumulator: the live correlator sums their chips against an
// AES counter-mode keystream, and its result joins the correlator's tap stream.
module tbs_top
  import tbs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Converter
    input logic [63:0] adc_data,
    input logic        adc_valid,
    input logic        trigger_in,

    // Register slave
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,

    // Record write master
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic [             3:0] m_axi_awqos,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,

    output logic irq
);

  logic                                   rst_n_sync;

  // Configuration and contexts
  run_cfg_t                               control_run_cfg;
  capture_cfg_t                           control_capture_cfg;
  capture_cfg_t     [       CONTEXTS-1:0] control_ctx_cfg;
  capture_status_t  [       CONTEXTS-1:0] control_ctx_status;
  logic             [         TIME_W-1:0] control_time;

  // Sequencer
  loop_cfg_t                              control_loop_cfg;
  logic                                   control_acquisition_enable;
  logic                                   control_tracking_enable;
  logic                                   control_ingress_run_start;
  logic                                   control_ingress_dc_measure;
  logic                                   control_resampler_capture_enable;
  logic                                   control_resampler_run_open;
  logic                                   resampler_control_run_started;
  logic                                   control_resampler_end_request;
  logic                                   control_resampler_abort;
  logic             [          TAG_W-1:0] control_resampler_tag;
  logic                                   control_resampler_tag_valid;
  capture_mark_t                          control_accumulator_abort;

  // Front end
  sample_beat_t                           ingress_derotator_beat;
  ingress_stats_t                         ingress_control_stats;
  sample_beat_t                           derotator_resampler_beat;
  capture_start_t                         resampler_control_start;
  capture_end_t                           resampler_control_end;
  capture_mark_t                          resampler_control_dropped;
  capture_mark_t                          resampler_control_aborted;
  capture_slip_t                          resampler_control_slip;
  capture_mark_t                          resampler_control_gap;
  capture_clip_t                          resampler_control_clip;
  chip_t            [                1:0] resampler_accumulator_chip;
  logic             [                1:0] resampler_accumulator_valid;

  // Code generator
  logic                                   control_codegen_mem_write;
  logic                                   control_codegen_mem_read;
  logic             [CODE_MEM_ADDR_W-1:0] control_codegen_mem_addr;
  logic             [               31:0] control_codegen_mem_wdata;
  logic                                   codegen_control_mem_rvalid;
  logic             [               31:0] codegen_control_mem_rdata;
  logic                                   postcorr_codegen_main_restart;
  logic             [     SLOT_IDX_W-1:0] postcorr_codegen_main_slot;
  logic             [                1:0] postcorr_codegen_main_take;
  code_chip_e       [     CHIP_LANES-1:0] codegen_postcorr_main_chip;
  logic                                   codegen_postcorr_main_valid;
  logic                                   postcorr_codegen_shadow_restart;
  logic             [     SLOT_IDX_W-1:0] postcorr_codegen_shadow_slot;
  logic             [                1:0] postcorr_codegen_shadow_take;
  code_chip_e       [     CHIP_LANES-1:0] codegen_postcorr_shadow_chip;
  logic                                   codegen_postcorr_shadow_valid;
  logic                                   tracking_codegen_restart;
  logic             [     SLOT_IDX_W-1:0] tracking_codegen_slot;
  logic             [                1:0] tracking_codegen_take;
  code_chip_e       [     CHIP_LANES-1:0] codegen_tracking_chip;
  logic                                   codegen_tracking_valid;
  logic                                   acquisition_codegen_restart;
  logic             [     SLOT_IDX_W-1:0] acquisition_codegen_slot;
  logic             [                1:0] acquisition_codegen_take;
  code_chip_e       [     CHIP_LANES-1:0] codegen_acquisition_chip;
  logic                                   codegen_acquisition_valid;

  // Acquisition and tracking
  acq_align_t                             acquisition_resampler_align;
  logic                                   acquisition_control_lock;
  acq_status_t                            acquisition_control_status;
  period_decision_t                       acquisition_control_period;
  track_chip_t      [     CHIP_LANES-1:0] resampler_tracking_chip;
  prompt_power_t                          tracking_acquisition_prompt;
  logic                                   acquisition_tracking_verdict_valid;
  logic                                   acquisition_tracking_verdict_miss;
  logic [RUN_PERIOD_LOW_W-1:0]            acquisition_tracking_verdict_period;
  logic signed      [               31:0] tracking_derotator_freq;
  logic             [               31:0] tracking_derotator_phase;
  logic                                   tracking_derotator_update;
  logic signed      [               31:0] tracking_resampler_rate;
  logic signed      [               31:0] tracking_resampler_phase;
  logic                                   tracking_resampler_update;
  logic                                   tracking_control_carrier_lock;
  logic                                   tracking_control_code_lock;
  track_status_t                          tracking_control_status;

  // Accumulator and post-correlator
  logic                                   accumulator_control_ready;
  logic                                   accumulator_control_clean;
  logic                                   accumulator_control_correlating;
  capture_mark_t                          accumulator_control_dropped;
  logic                                   accumulator_postcorr_job_valid;
  logic                                   postcorr_accumulator_job_ready;
  logic                                   accumulator_postcorr_job_buffer;
  logic             [          TAG_W-1:0] accumulator_postcorr_job_tag;
  logic                                   accumulator_postcorr_job_clear_only;
  logic                                   postcorr_accumulator_read_valid;
  logic                                   postcorr_accumulator_read_buffer;
  logic             [     PAIR_IDX_W-1:0] postcorr_accumulator_read_pair;
  logic                                   postcorr_accumulator_read_clear;
  logic                                   accumulator_postcorr_read_valid;
  bin_t             [                1:0] accumulator_postcorr_read_ontime;
  bin_t             [                1:0] accumulator_postcorr_read_midchip;
  logic                                   postcorr_accumulator_release_valid;
  logic                                   postcorr_accumulator_release_buffer;

  // Tap and payload streams
  logic                                   postcorr_compressor_valid;
  logic                                   compressor_postcorr_ready;
  tap_pair_t                              postcorr_compressor_taps;
  logic                                   compressor_readout_valid;
  logic                                   readout_compressor_ready;
  payload_beat_t                          compressor_readout_beat;
  logic                                   postcorr_firstpath_valid;
  logic                                   compressor_firstpath_noise_valid;
  noise_result_t                          compressor_firstpath_noise;
  logic                                   firstpath_readout_valid;
  toa_result_t                            firstpath_readout_toa;

  // Scrambled captures
  scramble_cfg_t                          control_scramble_next;
  logic             [     KS_BLOCK_W-1:0] control_keystream_key;
  logic                                   control_scramble_load;
  keystream_next_t                        resampler_keystream_next;
  logic                                   keystream_control_ready;
  logic             [                2:0] keystream_livecorr_count;
  logic             [KS_CHIPS_PER_CYCLE-1:0] keystream_livecorr_chips;
  logic             [                2:0] livecorr_keystream_take;
  logic                                   livecorr_keystream_start;
  logic             [       KS_POS_W-1:0] livecorr_keystream_position;
  logic                                   livecorr_keystream_epoch;
  // A late keystream start cannot happen under the specified conditions, and only the
  // keystream's checker watches for one
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   keystream_control_late;
  /* verilator lint_on UNUSEDSIGNAL */
  scrambled_start_t                       resampler_livecorr_start;
  logic             [                1:0] resampler_livecorr_valid;
  capture_kind_e                          resampler_control_next_kind;
  logic             [   RUN_PERIOD_W-1:0] resampler_control_run_period;
  logic                                   livecorr_postcorr_job_pending;
  logic                                   livecorr_postcorr_job_valid;
  logic                                   postcorr_livecorr_job_ready;
  logic             [          TAG_W-1:0] livecorr_postcorr_job_tag;
  logic                                   postcorr_livecorr_read_valid;
  logic             [LIVE_PAIR_IDX_W-1:0] postcorr_livecorr_read_pair;
  logic                                   livecorr_postcorr_read_valid;
  tap_t             [                1:0] livecorr_postcorr_read_ontime;
  tap_t             [                1:0] livecorr_postcorr_read_midchip;
  logic                                   postcorr_livecorr_release;
  capture_mark_t                          livecorr_control_dropped;

  // Readout and ring
  ring_cfg_t                              control_readout_ring;
  logic                                   control_readout_ring_init;
  capture_mark_t                          readout_control_release;
  logic             [               15:0] readout_control_producer;
  logic                                   readout_control_published;
  logic                                   readout_control_discarded;
  logic                                   readout_control_bus_error;
  logic                                   readout_control_fatal;
  logic                                   readout_control_busy;

  tbs_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  tbs_control u_control (
      .clk                             (clk),
      .rst_n                           (rst_n_sync),
      .trigger_in                      (trigger_in),
      .s_axil_awaddr                   (s_axil_awaddr),
      .s_axil_awprot                   (s_axil_awprot),
      .s_axil_awvalid                  (s_axil_awvalid),
      .s_axil_awready                  (s_axil_awready),
      .s_axil_wdata                    (s_axil_wdata),
      .s_axil_wstrb                    (s_axil_wstrb),
      .s_axil_wvalid                   (s_axil_wvalid),
      .s_axil_wready                   (s_axil_wready),
      .s_axil_bresp                    (s_axil_bresp),
      .s_axil_bvalid                   (s_axil_bvalid),
      .s_axil_bready                   (s_axil_bready),
      .s_axil_araddr                   (s_axil_araddr),
      .s_axil_arprot                   (s_axil_arprot),
      .s_axil_arvalid                  (s_axil_arvalid),
      .s_axil_arready                  (s_axil_arready),
      .s_axil_rdata                    (s_axil_rdata),
      .s_axil_rresp                    (s_axil_rresp),
      .s_axil_rvalid                   (s_axil_rvalid),
      .s_axil_rready                   (s_axil_rready),
      .irq                             (irq),
      .control_run_cfg                 (control_run_cfg),
      .control_capture_cfg             (control_capture_cfg),
      .control_ctx_cfg                 (control_ctx_cfg),
      .control_ctx_status              (control_ctx_status),
      .control_time                    (control_time),
      .control_loop_cfg                (control_loop_cfg),
      .control_acquisition_enable      (control_acquisition_enable),
      .control_tracking_enable         (control_tracking_enable),
      .acquisition_control_lock        (acquisition_control_lock),
      .acquisition_control_status      (acquisition_control_status),
      .acquisition_control_period      (acquisition_control_period),
      .tracking_control_carrier_lock   (tracking_control_carrier_lock),
      .tracking_control_code_lock      (tracking_control_code_lock),
      .tracking_control_status         (tracking_control_status),
      .control_ingress_run_start       (control_ingress_run_start),
      .control_ingress_dc_measure      (control_ingress_dc_measure),
      .control_resampler_capture_enable(control_resampler_capture_enable),
      .control_resampler_run_open      (control_resampler_run_open),
      .control_resampler_end_request   (control_resampler_end_request),
      .control_resampler_abort         (control_resampler_abort),
      .control_resampler_tag           (control_resampler_tag),
      .control_resampler_tag_valid     (control_resampler_tag_valid),
      .control_accumulator_abort       (control_accumulator_abort),
      .ingress_control_stats           (ingress_control_stats),
      .resampler_control_start         (resampler_control_start),
      .resampler_control_end           (resampler_control_end),
      .resampler_control_dropped       (resampler_control_dropped),
      .resampler_control_aborted       (resampler_control_aborted),
      .resampler_control_run_started   (resampler_control_run_started),
      .resampler_control_slip          (resampler_control_slip),
      .resampler_control_gap           (resampler_control_gap),
      .resampler_control_clip          (resampler_control_clip),
      .control_codegen_mem_write       (control_codegen_mem_write),
      .control_codegen_mem_read        (control_codegen_mem_read),
      .control_codegen_mem_addr        (control_codegen_mem_addr),
      .control_codegen_mem_wdata       (control_codegen_mem_wdata),
      .codegen_control_mem_rvalid      (codegen_control_mem_rvalid),
      .codegen_control_mem_rdata       (codegen_control_mem_rdata),
      .accumulator_control_ready       (accumulator_control_ready),
      .accumulator_control_clean       (accumulator_control_clean),
      .accumulator_control_correlating (accumulator_control_correlating),
      .accumulator_control_dropped     (accumulator_control_dropped),
      .control_readout_ring            (control_readout_ring),
      .control_readout_ring_init       (control_readout_ring_init),
      .readout_control_release         (readout_control_release),
      .readout_control_producer        (readout_control_producer),
      .readout_control_published       (readout_control_published),
      .readout_control_discarded       (readout_control_discarded),
      .readout_control_bus_error       (readout_control_bus_error),
      .readout_control_fatal           (readout_control_fatal),
      .readout_control_busy            (readout_control_busy),
      .control_scramble_next           (control_scramble_next),
      .control_keystream_key           (control_keystream_key),
      .control_scramble_load           (control_scramble_load),
      .keystream_control_ready         (keystream_control_ready),
      .resampler_control_next_kind     (resampler_control_next_kind),
      .resampler_control_run_period    (resampler_control_run_period),
      .livecorr_control_dropped        (livecorr_control_dropped)
  );

  tbs_ingress u_ingress (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .adc_data                  (adc_data),
      .adc_valid                 (adc_valid),
      .control_run_cfg           (control_run_cfg),
      .control_time              (control_time),
      .control_ingress_run_start (control_ingress_run_start),
      .control_ingress_dc_measure(control_ingress_dc_measure),
      .ingress_derotator_beat    (ingress_derotator_beat),
      .ingress_control_stats     (ingress_control_stats)
  );

  tbs_acquisition u_acquisition (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .control_run_cfg            (control_run_cfg),
      .control_capture_cfg        (control_capture_cfg),
      .control_loop_cfg           (control_loop_cfg),
      .control_acquisition_enable (control_acquisition_enable),
      .ingress_derotator_beat     (ingress_derotator_beat),
      .tracking_acquisition_prompt(tracking_acquisition_prompt),
      .acquisition_codegen_restart(acquisition_codegen_restart),
      .acquisition_codegen_slot   (acquisition_codegen_slot),
      .acquisition_codegen_take   (acquisition_codegen_take),
      .codegen_acquisition_chip   (codegen_acquisition_chip),
      .codegen_acquisition_valid  (codegen_acquisition_valid),
      .acquisition_resampler_align(acquisition_resampler_align),
      .acquisition_control_lock   (acquisition_control_lock),
      .acquisition_control_status (acquisition_control_status),
      .acquisition_control_period (acquisition_control_period),
      .acquisition_tracking_verdict_valid(acquisition_tracking_verdict_valid),
      .acquisition_tracking_verdict_miss(acquisition_tracking_verdict_miss),
      .acquisition_tracking_verdict_period(acquisition_tracking_verdict_period)
  );

  tbs_derotator u_derotator (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .control_run_cfg          (control_run_cfg),
      .tracking_derotator_freq  (tracking_derotator_freq),
      .tracking_derotator_phase (tracking_derotator_phase),
      .tracking_derotator_update(tracking_derotator_update),
      .ingress_derotator_beat   (ingress_derotator_beat),
      .derotator_resampler_beat (derotator_resampler_beat)
  );

  tbs_resampler u_resampler (
      .clk                             (clk),
      .rst_n                           (rst_n_sync),
      .control_run_cfg                 (control_run_cfg),
      .control_capture_cfg             (control_capture_cfg),
      .control_time                    (control_time),
      .control_resampler_capture_enable(control_resampler_capture_enable),
      .control_resampler_run_open      (control_resampler_run_open),
      .control_resampler_end_request   (control_resampler_end_request),
      .control_resampler_abort         (control_resampler_abort),
      .control_resampler_tag           (control_resampler_tag),
      .control_resampler_tag_valid     (control_resampler_tag_valid),
      .tracking_resampler_rate         (tracking_resampler_rate),
      .tracking_resampler_phase        (tracking_resampler_phase),
      .tracking_resampler_update       (tracking_resampler_update),
      .acquisition_resampler_align     (acquisition_resampler_align),
      .derotator_resampler_beat        (derotator_resampler_beat),
      .resampler_control_start         (resampler_control_start),
      .resampler_control_end           (resampler_control_end),
      .resampler_control_dropped       (resampler_control_dropped),
      .resampler_control_aborted       (resampler_control_aborted),
      .resampler_control_run_started   (resampler_control_run_started),
      .resampler_control_slip          (resampler_control_slip),
      .resampler_control_gap           (resampler_control_gap),
      .resampler_control_clip          (resampler_control_clip),
      .resampler_accumulator_chip      (resampler_accumulator_chip),
      .resampler_accumulator_valid     (resampler_accumulator_valid),
      .resampler_tracking_chip         (resampler_tracking_chip),
      .control_scramble_next           (control_scramble_next),
      .control_scramble_load           (control_scramble_load),
      .resampler_keystream_next        (resampler_keystream_next),
      .resampler_livecorr_start        (resampler_livecorr_start),
      .resampler_livecorr_valid        (resampler_livecorr_valid),
      .resampler_control_next_kind     (resampler_control_next_kind),
      .resampler_control_run_period    (resampler_control_run_period)
  );

  tbs_keystream u_keystream (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .control_scramble_next   (control_scramble_next),
      .control_keystream_key   (control_keystream_key),
      .control_scramble_load   (control_scramble_load),
      .control_keystream_epoch (control_capture_cfg.scramble.epoch),
      .resampler_keystream_next(resampler_keystream_next),
      .resampler_livecorr_start(resampler_livecorr_start),
      .livecorr_keystream_start(livecorr_keystream_start),
      .livecorr_keystream_position(livecorr_keystream_position),
      .livecorr_keystream_epoch(livecorr_keystream_epoch),
      .keystream_control_late(keystream_control_late),
      .livecorr_keystream_take (livecorr_keystream_take),
      .keystream_livecorr_count(keystream_livecorr_count),
      .keystream_livecorr_chips(keystream_livecorr_chips),
      .keystream_control_ready (keystream_control_ready)
  );

  tbs_livecorr u_livecorr (
      .clk                           (clk),
      .rst_n                         (rst_n_sync),
      .resampler_accumulator_chip    (resampler_accumulator_chip),
      .resampler_accumulator_valid   (resampler_accumulator_valid),
      .resampler_livecorr_valid      (resampler_livecorr_valid),
      .resampler_livecorr_start      (resampler_livecorr_start),
      .keystream_livecorr_count      (keystream_livecorr_count),
      .keystream_livecorr_chips      (keystream_livecorr_chips),
      .livecorr_keystream_take       (livecorr_keystream_take),
      .livecorr_keystream_start      (livecorr_keystream_start),
      .livecorr_keystream_position   (livecorr_keystream_position),
      .livecorr_keystream_epoch      (livecorr_keystream_epoch),
      .livecorr_postcorr_job_pending (livecorr_postcorr_job_pending),
      .livecorr_postcorr_job_valid   (livecorr_postcorr_job_valid),
      .postcorr_livecorr_job_ready   (postcorr_livecorr_job_ready),
      .livecorr_postcorr_job_tag     (livecorr_postcorr_job_tag),
      .postcorr_livecorr_read_valid  (postcorr_livecorr_read_valid),
      .postcorr_livecorr_read_pair   (postcorr_livecorr_read_pair),
      .livecorr_postcorr_read_valid  (livecorr_postcorr_read_valid),
      .livecorr_postcorr_read_ontime (livecorr_postcorr_read_ontime),
      .livecorr_postcorr_read_midchip(livecorr_postcorr_read_midchip),
      .postcorr_livecorr_release     (postcorr_livecorr_release),
      .livecorr_control_dropped      (livecorr_control_dropped)
  );

  tbs_tracking u_tracking (
      .clk                          (clk),
      .rst_n                        (rst_n_sync),
      .control_run_cfg              (control_run_cfg),
      .control_capture_cfg          (control_capture_cfg),
      .control_loop_cfg             (control_loop_cfg),
      .control_tracking_enable      (control_tracking_enable),
      .control_ingress_run_start    (control_ingress_run_start),
      .resampler_tracking_chip      (resampler_tracking_chip),
      .tracking_codegen_restart     (tracking_codegen_restart),
      .tracking_codegen_slot        (tracking_codegen_slot),
      .tracking_codegen_take        (tracking_codegen_take),
      .codegen_tracking_chip        (codegen_tracking_chip),
      .codegen_tracking_valid       (codegen_tracking_valid),
      .tracking_derotator_freq      (tracking_derotator_freq),
      .tracking_derotator_phase     (tracking_derotator_phase),
      .tracking_derotator_update    (tracking_derotator_update),
      .tracking_resampler_rate      (tracking_resampler_rate),
      .tracking_resampler_phase     (tracking_resampler_phase),
      .tracking_resampler_update    (tracking_resampler_update),
      .tracking_acquisition_prompt  (tracking_acquisition_prompt),
      .acquisition_tracking_verdict_valid(acquisition_tracking_verdict_valid),
      .acquisition_tracking_verdict_miss(acquisition_tracking_verdict_miss),
      .acquisition_tracking_verdict_period(acquisition_tracking_verdict_period),
      .tracking_control_carrier_lock(tracking_control_carrier_lock),
      .tracking_control_code_lock   (tracking_control_code_lock),
      .tracking_control_status      (tracking_control_status)
  );

  tbs_codegen u_codegen (
      .clk                            (clk),
      .rst_n                          (rst_n_sync),
      .control_run_cfg                (control_run_cfg),
      .control_codegen_mem_write      (control_codegen_mem_write),
      .control_codegen_mem_read       (control_codegen_mem_read),
      .control_codegen_mem_addr       (control_codegen_mem_addr),
      .control_codegen_mem_wdata      (control_codegen_mem_wdata),
      .codegen_control_mem_rvalid     (codegen_control_mem_rvalid),
      .codegen_control_mem_rdata      (codegen_control_mem_rdata),
      .tracking_codegen_restart       (tracking_codegen_restart),
      .tracking_codegen_slot          (tracking_codegen_slot),
      .tracking_codegen_take          (tracking_codegen_take),
      .codegen_tracking_chip          (codegen_tracking_chip),
      .codegen_tracking_valid         (codegen_tracking_valid),
      .acquisition_codegen_restart    (acquisition_codegen_restart),
      .acquisition_codegen_slot       (acquisition_codegen_slot),
      .acquisition_codegen_take       (acquisition_codegen_take),
      .codegen_acquisition_chip       (codegen_acquisition_chip),
      .codegen_acquisition_valid      (codegen_acquisition_valid),
      .postcorr_codegen_main_restart  (postcorr_codegen_main_restart),
      .postcorr_codegen_main_slot     (postcorr_codegen_main_slot),
      .postcorr_codegen_main_take     (postcorr_codegen_main_take),
      .codegen_postcorr_main_chip     (codegen_postcorr_main_chip),
      .codegen_postcorr_main_valid    (codegen_postcorr_main_valid),
      .postcorr_codegen_shadow_restart(postcorr_codegen_shadow_restart),
      .postcorr_codegen_shadow_slot   (postcorr_codegen_shadow_slot),
      .postcorr_codegen_shadow_take   (postcorr_codegen_shadow_take),
      .codegen_postcorr_shadow_chip   (codegen_postcorr_shadow_chip),
      .codegen_postcorr_shadow_valid  (codegen_postcorr_shadow_valid)
  );

  tbs_accumulator u_accumulator (
      .clk                                (clk),
      .rst_n                              (rst_n_sync),
      .control_ctx_cfg                    (control_ctx_cfg),
      .control_accumulator_abort          (control_accumulator_abort),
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
      .rst_n                              (rst_n_sync),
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
      .livecorr_postcorr_job_pending      (livecorr_postcorr_job_pending),
      .livecorr_postcorr_job_valid        (livecorr_postcorr_job_valid),
      .postcorr_livecorr_job_ready        (postcorr_livecorr_job_ready),
      .livecorr_postcorr_job_tag          (livecorr_postcorr_job_tag),
      .postcorr_livecorr_read_valid       (postcorr_livecorr_read_valid),
      .postcorr_livecorr_read_pair        (postcorr_livecorr_read_pair),
      .livecorr_postcorr_read_valid       (livecorr_postcorr_read_valid),
      .livecorr_postcorr_read_ontime      (livecorr_postcorr_read_ontime),
      .livecorr_postcorr_read_midchip     (livecorr_postcorr_read_midchip),
      .postcorr_livecorr_release          (postcorr_livecorr_release),
      .postcorr_compressor_valid          (postcorr_compressor_valid),
      .compressor_postcorr_ready          (compressor_postcorr_ready),
      .postcorr_compressor_taps           (postcorr_compressor_taps)
  );

  tbs_compressor u_compressor (
      .clk                             (clk),
      .rst_n                           (rst_n_sync),
      .control_ctx_cfg                 (control_ctx_cfg),
      .postcorr_compressor_valid       (postcorr_compressor_valid),
      .compressor_postcorr_ready       (compressor_postcorr_ready),
      .postcorr_compressor_taps        (postcorr_compressor_taps),
      .compressor_readout_valid        (compressor_readout_valid),
      .readout_compressor_ready        (readout_compressor_ready),
      .compressor_readout_beat         (compressor_readout_beat),
      .compressor_firstpath_noise_valid(compressor_firstpath_noise_valid),
      .compressor_firstpath_noise      (compressor_firstpath_noise)
  );

  // The estimator watches the tap stream and never stalls it
  assign postcorr_firstpath_valid = postcorr_compressor_valid && compressor_postcorr_ready;

  tbs_firstpath u_firstpath (
      .clk                             (clk),
      .rst_n                           (rst_n_sync),
      .control_ctx_cfg                 (control_ctx_cfg),
      .control_ctx_status              (control_ctx_status),
      .postcorr_firstpath_valid        (postcorr_firstpath_valid),
      .postcorr_firstpath_taps         (postcorr_compressor_taps),
      .compressor_firstpath_noise_valid(compressor_firstpath_noise_valid),
      .compressor_firstpath_noise      (compressor_firstpath_noise),
      .firstpath_readout_valid         (firstpath_readout_valid),
      .firstpath_readout_toa           (firstpath_readout_toa)
  );

  tbs_readout u_readout (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .control_ctx_cfg          (control_ctx_cfg),
      .control_ctx_status       (control_ctx_status),
      .control_readout_ring     (control_readout_ring),
      .control_readout_ring_init(control_readout_ring_init),
      .compressor_readout_valid (compressor_readout_valid),
      .readout_compressor_ready (readout_compressor_ready),
      .compressor_readout_beat  (compressor_readout_beat),
      .firstpath_readout_valid  (firstpath_readout_valid),
      .firstpath_readout_toa    (firstpath_readout_toa),
      .readout_control_release  (readout_control_release),
      .readout_control_producer (readout_control_producer),
      .readout_control_published(readout_control_published),
      .readout_control_discarded(readout_control_discarded),
      .readout_control_bus_error(readout_control_bus_error),
      .readout_control_fatal    (readout_control_fatal),
      .readout_control_busy     (readout_control_busy),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awlock             (m_axi_awlock),
      .m_axi_awcache            (m_axi_awcache),
      .m_axi_awprot             (m_axi_awprot),
      .m_axi_awqos              (m_axi_awqos),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready)
  );

endmodule
