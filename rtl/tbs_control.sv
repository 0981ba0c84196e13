// Control unit: registers, capture sequencer, capture contexts, timestamp and trigger
//
// Software reaches the block through the AXI4-Lite front end and the register file, which keeps
// the shadow, committed and in-force configuration sets. The sequencer turns commands, trigger
// edges, commits and lock flags into run starts, loop enables and capture control, and the
// context table follows every capture until its record is released. The scrambler set with its
// hold and the miss-run reports sit beside the register file. Drop marks, clip counts and period
// decisions are registered here first, because each feeds a wide add.
module tbs_control
  import tbs_pkg::*;
  import tbs_control_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   trigger_in,
    input  logic             [    AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic             [                2:0] s_axil_awprot,
    input  logic                                   s_axil_awvalid,
    output logic                                   s_axil_awready,
    input  logic             [    AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic             [  AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                                   s_axil_wvalid,
    output logic                                   s_axil_wready,
    output logic             [                1:0] s_axil_bresp,
    output logic                                   s_axil_bvalid,
    input  logic                                   s_axil_bready,
    input  logic             [    AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic             [                2:0] s_axil_arprot,
    input  logic                                   s_axil_arvalid,
    output logic                                   s_axil_arready,
    output logic             [    AXIL_DATA_W-1:0] s_axil_rdata,
    output logic             [                1:0] s_axil_rresp,
    output logic                                   s_axil_rvalid,
    input  logic                                   s_axil_rready,
    output logic                                   irq,
    output run_cfg_t                               control_run_cfg,
    output capture_cfg_t                           control_capture_cfg,
    output capture_cfg_t     [       CONTEXTS-1:0] control_ctx_cfg,
    output capture_status_t  [       CONTEXTS-1:0] control_ctx_status,
    output logic             [         TIME_W-1:0] control_time,
    output logic                                   control_ingress_run_start,
    output logic                                   control_ingress_dc_measure,
    output logic                                   control_resampler_capture_enable,
    output logic                                   control_resampler_run_open,
    output logic                                   control_resampler_end_request,
    output logic                                   control_resampler_abort,
    output logic             [          TAG_W-1:0] control_resampler_tag,
    output logic                                   control_resampler_tag_valid,
    output capture_mark_t                          control_accumulator_abort,
    output loop_cfg_t                              control_loop_cfg,
    output logic                                   control_acquisition_enable,
    output logic                                   control_tracking_enable,
    input  logic                                   acquisition_control_lock,
    input  acq_status_t                            acquisition_control_status,
    input  period_decision_t                       acquisition_control_period,
    input  logic                                   tracking_control_carrier_lock,
    input  logic                                   tracking_control_code_lock,
    input  track_status_t                          tracking_control_status,
    input  ingress_stats_t                         ingress_control_stats,
    input  capture_start_t                         resampler_control_start,
    input  capture_end_t                           resampler_control_end,
    input  capture_mark_t                          resampler_control_dropped,
    input  capture_mark_t                          resampler_control_aborted,
    input  logic                                   resampler_control_run_started,
    input  capture_slip_t                          resampler_control_slip,
    input  capture_mark_t                          resampler_control_gap,
    input  capture_clip_t                          resampler_control_clip,
    output logic                                   control_codegen_mem_write,
    output logic                                   control_codegen_mem_read,
    output logic             [CODE_MEM_ADDR_W-1:0] control_codegen_mem_addr,
    output logic             [               31:0] control_codegen_mem_wdata,
    input  logic                                   codegen_control_mem_rvalid,
    input  logic             [               31:0] codegen_control_mem_rdata,
    input  logic                                   accumulator_control_ready,
    input  logic                                   accumulator_control_clean,
    input  logic                                   accumulator_control_correlating,
    input  capture_mark_t                          accumulator_control_dropped,
    output ring_cfg_t                              control_readout_ring,
    output logic                                   control_readout_ring_init,
    input  capture_mark_t                          readout_control_release,
    input  logic             [               15:0] readout_control_producer,
    input  logic                                   readout_control_published,
    input  logic                                   readout_control_discarded,
    input  logic                                   readout_control_bus_error,
    input  logic                                   readout_control_fatal,
    input  logic                                   readout_control_busy,
    output scramble_cfg_t                          control_scramble_next,
    output logic             [     KS_BLOCK_W-1:0] control_keystream_key,
    output logic                                   control_scramble_load,
    input  logic                                   keystream_control_ready,
    input  capture_kind_e                          resampler_control_next_kind,
    input  logic             [   RUN_PERIOD_W-1:0] resampler_control_run_period,
    input  capture_mark_t                          livecorr_control_dropped
);

  // Bus front end and register file
  logic axil_regs_write_valid;
  logic [AXIL_ADDR_W-1:0] axil_regs_write_addr;
  logic [AXIL_DATA_W-1:0] axil_regs_write_data;
  logic [3:0] axil_regs_write_strb;
  logic [1:0] regs_axil_write_resp;
  logic axil_regs_read_valid;
  logic [AXIL_ADDR_W-1:0] axil_regs_read_addr;
  logic [AXIL_DATA_W-1:0] regs_axil_read_data;
  logic [1:0] regs_axil_read_resp;
  logic regs_axil_mem_write_allowed;

  // Register file and sequencer
  logic regs_sequencer_start;
  logic regs_sequencer_stop;
  logic regs_sequencer_abort;
  logic regs_sequencer_arm;
  logic regs_sequencer_disarm;
  logic [1:0] regs_sequencer_run_kind;
  logic [31:0] regs_sequencer_capture_count;
  mode_e regs_sequencer_mode;
  logic regs_sequencer_run_change;
  logic regs_sequencer_run_commit;
  seq_state_e sequencer_regs_state;
  logic sequencer_regs_armed;
  logic sequencer_regs_run_active;
  logic sequencer_regs_run_load;
  logic sequencer_regs_run_done;
  logic sequencer_regs_lock_lost;
  logic sequencer_contexts_lock_lost;

  // Contexts
  logic sequencer_contexts_counted;
  logic contexts_sequencer_running;
  logic contexts_sequencer_counted_drop;
  logic contexts_regs_busy;
  logic [RECORD_SIZE_W-1:0] contexts_regs_live_beats;
  logic [RECORD_SIZE_W-1:0] contexts_regs_recent_beats;
  logic [RECORD_SIZE_W-1:0] regs_contexts_force_beats;
  logic [RECORD_SIZE_W-1:0] regs_contexts_force_scrambled_beats;
  logic contexts_regs_memory_live;
  logic contexts_regs_drop_event;
  logic [31:0] contexts_regs_captures_started;
  logic [31:0] contexts_regs_captures_dropped;
  logic [31:0] contexts_regs_slip_total;
  logic [31:0] contexts_regs_slip_last;
  slot_kind_e [SLOTS-1:0] regs_contexts_slot_kind;

  // Scrambler set and miss runs
  logic regs_scramble_write_valid;
  logic [AXIL_DATA_W-1:0] regs_scramble_write_mask;
  logic [AXIL_DATA_W-1:0] regs_scramble_write_merged;
  mode_e regs_scramble_shadow_mode;
  logic [CODE_LEN_W-1:0] regs_scramble_shadow_code_length;
  logic [PERIOD_W-1:0] regs_scramble_shadow_periods;
  logic [CODE_LEN_W-1:0] regs_scramble_committed_code_length;
  logic regs_scramble_commit_accept;
  logic regs_scramble_take_shadow;
  logic regs_scramble_take_committed;
  logic regs_sequencer_hold;
  scramble_regs_t scramble_regs_shadow;
  logic scramble_regs_valid;
  logic scramble_regs_changes;
  logic scramble_regs_hold;
  logic scramble_regs_hold_end;
  scramble_cfg_t scramble_regs_force;
  logic [31:0] missrun_regs_run_period_lo;
  logic [31:0] missrun_regs_run_period_hi;
  logic [31:0] missrun_regs_start_lo;
  logic [31:0] missrun_regs_start_hi;
  logic [31:0] missrun_regs_length;
  logic missrun_regs_report;

  // Time
  logic time_trigger_edge;
  logic [TIME_W-1:0] time_trigger_time;

  // Registered event inputs
  logic [TAG_W-1:0] accumulator_control_dropped_tag_q;
  logic [CONTEXTS-1:0] accumulator_control_dropped_hot_q;
  logic [TAG_W-1:0] livecorr_control_dropped_tag_q;
  logic [CONTEXTS-1:0] livecorr_control_dropped_hot_q;
  capture_clip_t resampler_control_clip_q;
  logic resampler_control_dropped_valid_q;
  period_decision_t acquisition_control_period_q;

  // Every register is open to every initiator, so the protection bits are not used. A capture
  // dropped at the chip numberer has no context, so its tag field carries nothing.
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, resampler_control_dropped.tag};

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_kind
    assign regs_contexts_slot_kind[s] = control_run_cfg.slot[s].kind;
  end

  // Drop marks, clip counts and period decisions, one cycle late
  // A context outlives the last event of its capture by more than a cycle, and a freed tag is
  // not started again within a cycle, so a late mark still lands in the context it names.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_control_dropped_tag_q <= '0;
      accumulator_control_dropped_hot_q <= '0;
      livecorr_control_dropped_tag_q <= '0;
      livecorr_control_dropped_hot_q <= '0;
      resampler_control_clip_q <= '0;
      resampler_control_dropped_valid_q <= 1'b0;
      acquisition_control_period_q <= '0;
    end else begin
      accumulator_control_dropped_tag_q <= accumulator_control_dropped.tag;
      livecorr_control_dropped_tag_q <= livecorr_control_dropped.tag;
      for (int c = 0; c < CONTEXTS; c++) begin
        accumulator_control_dropped_hot_q[c] <= accumulator_control_dropped.valid &&
            accumulator_control_dropped.tag == TAG_W'(c);
        livecorr_control_dropped_hot_q[c] <= livecorr_control_dropped.valid &&
            livecorr_control_dropped.tag == TAG_W'(c);
      end
      resampler_control_clip_q <= resampler_control_clip;
      resampler_control_dropped_valid_q <= resampler_control_dropped.valid;
      acquisition_control_period_q <= acquisition_control_period;
    end
  end

  tbs_control_axil u_axil (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_axil_awaddr              (s_axil_awaddr),
      .s_axil_awvalid             (s_axil_awvalid),
      .s_axil_awready             (s_axil_awready),
      .s_axil_wdata               (s_axil_wdata),
      .s_axil_wstrb               (s_axil_wstrb),
      .s_axil_wvalid              (s_axil_wvalid),
      .s_axil_wready              (s_axil_wready),
      .s_axil_bresp               (s_axil_bresp),
      .s_axil_bvalid              (s_axil_bvalid),
      .s_axil_bready              (s_axil_bready),
      .s_axil_araddr              (s_axil_araddr),
      .s_axil_arvalid             (s_axil_arvalid),
      .s_axil_arready             (s_axil_arready),
      .s_axil_rdata               (s_axil_rdata),
      .s_axil_rresp               (s_axil_rresp),
      .s_axil_rvalid              (s_axil_rvalid),
      .s_axil_rready              (s_axil_rready),
      .axil_regs_write_valid      (axil_regs_write_valid),
      .axil_regs_write_addr       (axil_regs_write_addr),
      .axil_regs_write_data       (axil_regs_write_data),
      .axil_regs_write_strb       (axil_regs_write_strb),
      .regs_axil_write_resp       (regs_axil_write_resp),
      .axil_regs_read_valid       (axil_regs_read_valid),
      .axil_regs_read_addr        (axil_regs_read_addr),
      .regs_axil_read_data        (regs_axil_read_data),
      .regs_axil_read_resp        (regs_axil_read_resp),
      .regs_axil_mem_write_allowed(regs_axil_mem_write_allowed),
      .control_codegen_mem_write  (control_codegen_mem_write),
      .control_codegen_mem_read   (control_codegen_mem_read),
      .control_codegen_mem_addr   (control_codegen_mem_addr),
      .control_codegen_mem_wdata  (control_codegen_mem_wdata),
      .codegen_control_mem_rvalid (codegen_control_mem_rvalid),
      .codegen_control_mem_rdata  (codegen_control_mem_rdata)
  );

  tbs_control_regs u_regs (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .axil_regs_write_valid              (axil_regs_write_valid),
      .axil_regs_write_addr               (axil_regs_write_addr),
      .axil_regs_write_data               (axil_regs_write_data),
      .axil_regs_write_strb               (axil_regs_write_strb),
      .regs_axil_write_resp               (regs_axil_write_resp),
      .axil_regs_read_valid               (axil_regs_read_valid),
      .axil_regs_read_addr                (axil_regs_read_addr),
      .regs_axil_read_data                (regs_axil_read_data),
      .regs_axil_read_resp                (regs_axil_read_resp),
      .regs_axil_mem_write_allowed        (regs_axil_mem_write_allowed),
      .regs_sequencer_start               (regs_sequencer_start),
      .regs_sequencer_stop                (regs_sequencer_stop),
      .regs_sequencer_abort               (regs_sequencer_abort),
      .regs_sequencer_arm                 (regs_sequencer_arm),
      .regs_sequencer_disarm              (regs_sequencer_disarm),
      .regs_sequencer_run_kind            (regs_sequencer_run_kind),
      .regs_sequencer_capture_count       (regs_sequencer_capture_count),
      .regs_sequencer_mode                (regs_sequencer_mode),
      .regs_sequencer_run_change          (regs_sequencer_run_change),
      .regs_sequencer_run_commit          (regs_sequencer_run_commit),
      .sequencer_regs_state               (sequencer_regs_state),
      .sequencer_regs_armed               (sequencer_regs_armed),
      .sequencer_regs_run_active          (sequencer_regs_run_active),
      .sequencer_regs_run_load            (sequencer_regs_run_load),
      .sequencer_regs_run_done            (sequencer_regs_run_done),
      .sequencer_regs_lock_lost           (sequencer_regs_lock_lost),
      .contexts_regs_busy                 (contexts_regs_busy),
      .contexts_regs_live_beats           (contexts_regs_live_beats),
      .contexts_regs_recent_beats         (contexts_regs_recent_beats),
      .regs_contexts_force_beats          (regs_contexts_force_beats),
      .regs_contexts_force_scrambled_beats(regs_contexts_force_scrambled_beats),
      .contexts_regs_memory_live          (contexts_regs_memory_live),
      .contexts_regs_drop_event           (contexts_regs_drop_event),
      .contexts_regs_captures_started     (contexts_regs_captures_started),
      .contexts_regs_captures_dropped     (contexts_regs_captures_dropped),
      .contexts_regs_slip_total           (contexts_regs_slip_total),
      .contexts_regs_slip_last            (contexts_regs_slip_last),
      .resampler_control_start_valid      (resampler_control_start.valid),
      .resampler_control_start_kind       (resampler_control_start.kind),
      .resampler_control_start_epoch      (resampler_control_start.epoch),
      .resampler_control_slip_valid       (resampler_control_slip.valid),
      .control_time                       (control_time),
      .time_trigger_time                  (time_trigger_time),
      .time_trigger_edge                  (time_trigger_edge),
      .accumulator_control_ready          (accumulator_control_ready),
      .accumulator_control_correlating    (accumulator_control_correlating),
      .ingress_control_stats              (ingress_control_stats),
      .acquisition_control_lock           (acquisition_control_lock),
      .acquisition_control_status         (acquisition_control_status),
      .tracking_control_carrier_lock      (tracking_control_carrier_lock),
      .tracking_control_status            (tracking_control_status),
      .readout_control_producer           (readout_control_producer),
      .readout_control_published          (readout_control_published),
      .readout_control_discarded          (readout_control_discarded),
      .readout_control_bus_error          (readout_control_bus_error),
      .readout_control_fatal              (readout_control_fatal),
      .readout_control_busy               (readout_control_busy),
      .control_run_cfg                    (control_run_cfg),
      .control_capture_cfg                (control_capture_cfg),
      .control_loop_cfg                   (control_loop_cfg),
      .control_readout_ring               (control_readout_ring),
      .control_readout_ring_init          (control_readout_ring_init),
      .control_ingress_dc_measure         (control_ingress_dc_measure),
      .irq                                (irq),
      .regs_scramble_write_valid          (regs_scramble_write_valid),
      .regs_scramble_write_mask           (regs_scramble_write_mask),
      .regs_scramble_write_merged         (regs_scramble_write_merged),
      .regs_scramble_shadow_mode          (regs_scramble_shadow_mode),
      .regs_scramble_shadow_code_length   (regs_scramble_shadow_code_length),
      .regs_scramble_shadow_periods       (regs_scramble_shadow_periods),
      .regs_scramble_committed_code_length(regs_scramble_committed_code_length),
      .regs_scramble_commit_accept        (regs_scramble_commit_accept),
      .regs_scramble_take_shadow          (regs_scramble_take_shadow),
      .regs_scramble_take_committed       (regs_scramble_take_committed),
      .regs_sequencer_hold                (regs_sequencer_hold),
      .scramble_regs_shadow               (scramble_regs_shadow),
      .scramble_regs_valid                (scramble_regs_valid),
      .scramble_regs_changes              (scramble_regs_changes),
      .scramble_regs_hold                 (scramble_regs_hold),
      .scramble_regs_hold_end             (scramble_regs_hold_end),
      .scramble_regs_force                (scramble_regs_force),
      .missrun_regs_run_period_lo         (missrun_regs_run_period_lo),
      .missrun_regs_run_period_hi         (missrun_regs_run_period_hi),
      .missrun_regs_start_lo              (missrun_regs_start_lo),
      .missrun_regs_start_hi              (missrun_regs_start_hi),
      .missrun_regs_length                (missrun_regs_length),
      .missrun_regs_report                (missrun_regs_report)
  );

  tbs_control_scramble u_scramble (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .regs_scramble_write_valid          (regs_scramble_write_valid),
      .regs_scramble_write_addr           (axil_regs_write_addr[AXIL_ADDR_W-1:2]),
      .regs_scramble_write_data           (axil_regs_write_data),
      .regs_scramble_write_mask           (regs_scramble_write_mask),
      .regs_scramble_write_merged         (regs_scramble_write_merged),
      .regs_scramble_shadow_mode          (regs_scramble_shadow_mode),
      .regs_scramble_shadow_code_length   (regs_scramble_shadow_code_length),
      .regs_scramble_shadow_periods       (regs_scramble_shadow_periods),
      .regs_scramble_committed_code_length(regs_scramble_committed_code_length),
      .regs_scramble_commit_accept        (regs_scramble_commit_accept),
      .regs_scramble_take_shadow          (regs_scramble_take_shadow),
      .regs_scramble_take_committed       (regs_scramble_take_committed),
      .scramble_regs_shadow               (scramble_regs_shadow),
      .scramble_regs_valid                (scramble_regs_valid),
      .scramble_regs_changes              (scramble_regs_changes),
      .scramble_regs_hold                 (scramble_regs_hold),
      .scramble_regs_hold_end             (scramble_regs_hold_end),
      .scramble_regs_force                (scramble_regs_force),
      .control_scramble_next              (control_scramble_next),
      .control_keystream_key              (control_keystream_key),
      .control_scramble_load              (control_scramble_load)
  );

  tbs_control_missrun u_missrun (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .acquisition_missrun_valid     (acquisition_control_period_q.valid),
      .acquisition_missrun_miss      (acquisition_control_period_q.miss),
      .acquisition_missrun_period_low(acquisition_control_period_q.run_period_low),
      .resampler_control_run_period  (resampler_control_run_period),
      .sequencer_missrun_run_start   (control_ingress_run_start),
      .sequencer_missrun_loss        (sequencer_regs_lock_lost),
      .regs_missrun_read_valid       (axil_regs_read_valid),
      .regs_missrun_read_addr        (axil_regs_read_addr[AXIL_ADDR_W-1:2]),
      .missrun_regs_run_period_lo    (missrun_regs_run_period_lo),
      .missrun_regs_run_period_hi    (missrun_regs_run_period_hi),
      .missrun_regs_start_lo         (missrun_regs_start_lo),
      .missrun_regs_start_hi         (missrun_regs_start_hi),
      .missrun_regs_length           (missrun_regs_length),
      .missrun_regs_report           (missrun_regs_report)
  );

  tbs_control_sequencer u_sequencer (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .regs_sequencer_start            (regs_sequencer_start),
      .regs_sequencer_stop             (regs_sequencer_stop),
      .regs_sequencer_abort            (regs_sequencer_abort),
      .regs_sequencer_arm              (regs_sequencer_arm),
      .regs_sequencer_disarm           (regs_sequencer_disarm),
      .regs_sequencer_run_kind         (regs_sequencer_run_kind),
      .regs_sequencer_capture_count    (regs_sequencer_capture_count),
      .regs_sequencer_mode             (regs_sequencer_mode),
      .regs_sequencer_run_change       (regs_sequencer_run_change),
      .regs_sequencer_run_commit       (regs_sequencer_run_commit),
      .regs_sequencer_hold             (regs_sequencer_hold),
      .time_trigger_edge               (time_trigger_edge),
      .accumulator_control_ready       (accumulator_control_ready),
      .accumulator_control_clean       (accumulator_control_clean),
      .accumulator_control_correlating (accumulator_control_correlating),
      .resampler_control_next_kind     (resampler_control_next_kind),
      .keystream_control_ready         (keystream_control_ready),
      .contexts_sequencer_free         (control_resampler_tag_valid),
      .contexts_sequencer_running      (contexts_sequencer_running),
      .contexts_sequencer_counted_drop (contexts_sequencer_counted_drop),
      .readout_control_busy            (readout_control_busy),
      .resampler_control_start_valid   (resampler_control_start.valid),
      .resampler_control_end_valid     (resampler_control_end.valid),
      .resampler_control_dropped_valid (resampler_control_dropped.valid),
      .resampler_control_aborted_valid (resampler_control_aborted.valid),
      .resampler_control_run_started   (resampler_control_run_started),
      .acquisition_control_lock        (acquisition_control_lock),
      .tracking_control_carrier_lock   (tracking_control_carrier_lock),
      .tracking_control_code_lock      (tracking_control_code_lock),
      .sequencer_regs_state            (sequencer_regs_state),
      .sequencer_regs_armed            (sequencer_regs_armed),
      .sequencer_regs_run_active       (sequencer_regs_run_active),
      .sequencer_regs_run_load         (sequencer_regs_run_load),
      .sequencer_regs_run_done         (sequencer_regs_run_done),
      .sequencer_regs_lock_lost        (sequencer_regs_lock_lost),
      .sequencer_contexts_counted      (sequencer_contexts_counted),
      .sequencer_contexts_lock_lost    (sequencer_contexts_lock_lost),
      .control_ingress_run_start       (control_ingress_run_start),
      .control_resampler_capture_enable(control_resampler_capture_enable),
      .control_resampler_run_open      (control_resampler_run_open),
      .control_resampler_end_request   (control_resampler_end_request),
      .control_resampler_abort         (control_resampler_abort),
      .control_acquisition_enable      (control_acquisition_enable),
      .control_tracking_enable         (control_tracking_enable)
  );

  tbs_control_contexts u_contexts (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .control_capture_cfg                (control_capture_cfg),
      .regs_contexts_take_committed       (regs_scramble_take_committed),
      .regs_contexts_slot_kind            (regs_contexts_slot_kind),
      .regs_contexts_force_beats          (regs_contexts_force_beats),
      .regs_contexts_force_scrambled_beats(regs_contexts_force_scrambled_beats),
      .resampler_control_start            (resampler_control_start),
      .resampler_control_end              (resampler_control_end),
      .resampler_control_dropped_valid    (resampler_control_dropped.valid),
      .resampler_control_dropped_valid_q  (resampler_control_dropped_valid_q),
      .resampler_control_aborted          (resampler_control_aborted),
      .resampler_control_slip             (resampler_control_slip),
      .resampler_control_gap              (resampler_control_gap),
      .resampler_control_clip_q           (resampler_control_clip_q),
      .acquisition_control_period_q       (acquisition_control_period_q),
      .accumulator_control_dropped_tag_q  (accumulator_control_dropped_tag_q),
      .accumulator_control_dropped_hot_q  (accumulator_control_dropped_hot_q),
      .livecorr_control_dropped_tag_q     (livecorr_control_dropped_tag_q),
      .livecorr_control_dropped_hot_q     (livecorr_control_dropped_hot_q),
      .readout_control_release            (readout_control_release),
      .sequencer_contexts_counted         (sequencer_contexts_counted),
      .sequencer_contexts_lock_lost       (sequencer_contexts_lock_lost),
      .control_ctx_cfg                    (control_ctx_cfg),
      .control_ctx_status                 (control_ctx_status),
      .control_resampler_tag              (control_resampler_tag),
      .control_resampler_tag_valid        (control_resampler_tag_valid),
      .control_accumulator_abort          (control_accumulator_abort),
      .contexts_sequencer_running         (contexts_sequencer_running),
      .contexts_sequencer_counted_drop    (contexts_sequencer_counted_drop),
      .contexts_regs_busy                 (contexts_regs_busy),
      .contexts_regs_live_beats           (contexts_regs_live_beats),
      .contexts_regs_recent_beats         (contexts_regs_recent_beats),
      .contexts_regs_memory_live          (contexts_regs_memory_live),
      .contexts_regs_drop_event           (contexts_regs_drop_event),
      .contexts_regs_captures_started     (contexts_regs_captures_started),
      .contexts_regs_captures_dropped     (contexts_regs_captures_dropped),
      .contexts_regs_slip_total           (contexts_regs_slip_total),
      .contexts_regs_slip_last            (contexts_regs_slip_last)
  );

  tbs_control_time u_time (
      .clk              (clk),
      .rst_n            (rst_n),
      .trigger_in       (trigger_in),
      .control_time     (control_time),
      .time_trigger_edge(time_trigger_edge),
      .time_trigger_time(time_trigger_time)
  );

endmodule
