// Control unit: registers, capture sequencer, capture contexts, timestamp and trigger
//
// Software reaches the block through the AXI4-Lite front end and the register file, which keeps
// the shadow, committed and in-force configuration sets. The sequencer turns START, STOP, ABORT,
// trigger edges and run-level commits into run starts and capture enable for the chip numberer,
// and the context table follows every capture from its start to the release of its record.
module tbs_control
  import tbs_pkg::*;
  import tbs_control_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  trigger_in,
    input  logic            [    AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic            [                2:0] s_axil_awprot,
    input  logic                                  s_axil_awvalid,
    output logic                                  s_axil_awready,
    input  logic            [    AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic            [  AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                                  s_axil_wvalid,
    output logic                                  s_axil_wready,
    output logic            [                1:0] s_axil_bresp,
    output logic                                  s_axil_bvalid,
    input  logic                                  s_axil_bready,
    input  logic            [    AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic            [                2:0] s_axil_arprot,
    input  logic                                  s_axil_arvalid,
    output logic                                  s_axil_arready,
    output logic            [    AXIL_DATA_W-1:0] s_axil_rdata,
    output logic            [                1:0] s_axil_rresp,
    output logic                                  s_axil_rvalid,
    input  logic                                  s_axil_rready,
    output logic                                  irq,
    output run_cfg_t                              control_run_cfg,
    output capture_cfg_t                          control_capture_cfg,
    output capture_cfg_t    [       CONTEXTS-1:0] control_ctx_cfg,
    output capture_status_t [       CONTEXTS-1:0] control_ctx_status,
    output logic            [         TIME_W-1:0] control_time,
    output logic                                  control_ingress_run_start,
    output logic                                  control_ingress_dc_measure,
    output logic                                  control_resampler_capture_enable,
    output logic                                  control_resampler_end_request,
    output logic                                  control_resampler_abort,
    output logic            [          TAG_W-1:0] control_resampler_tag,
    output logic                                  control_resampler_tag_valid,
    output capture_mark_t                         control_accumulator_abort,
    input  ingress_stats_t                        ingress_control_stats,
    input  capture_start_t                        resampler_control_start,
    input  capture_end_t                          resampler_control_end,
    input  capture_mark_t                         resampler_control_dropped,
    input  capture_slip_t                         resampler_control_slip,
    input  capture_mark_t                         resampler_control_gap,
    input  capture_clip_t                         resampler_control_clip,
    output logic                                  control_codegen_mem_write,
    output logic                                  control_codegen_mem_read,
    output logic            [CODE_MEM_ADDR_W-1:0] control_codegen_mem_addr,
    output logic            [               31:0] control_codegen_mem_wdata,
    input  logic                                  codegen_control_mem_rvalid,
    input  logic            [               31:0] codegen_control_mem_rdata,
    input  logic                                  accumulator_control_ready,
    input  logic                                  accumulator_control_clean,
    input  logic                                  accumulator_control_correlating,
    input  capture_mark_t                         accumulator_control_dropped,
    output ring_cfg_t                             control_readout_ring,
    output logic                                  control_readout_ring_init,
    input  capture_mark_t                         readout_control_release,
    input  logic            [               15:0] readout_control_producer,
    input  logic                                  readout_control_published,
    input  logic                                  readout_control_discarded,
    input  logic                                  readout_control_bus_error,
    input  logic                                  readout_control_fatal
);

  // Register access
  logic reg_write_valid;
  logic [AXIL_ADDR_W-1:0] reg_write_addr;
  logic [AXIL_DATA_W-1:0] reg_write_data;
  logic [3:0] reg_write_strb;
  logic [1:0] reg_write_resp;
  logic reg_read_valid;
  logic [AXIL_ADDR_W-1:0] reg_read_addr;
  logic [AXIL_DATA_W-1:0] reg_read_data;
  logic [1:0] reg_read_resp;

  // Commands and configuration state
  logic regs_code_mem_write_allowed;
  logic regs_start;
  logic regs_stop;
  logic regs_abort;
  logic regs_arm;
  logic regs_disarm;
  logic [1:0] regs_run_kind;
  logic [31:0] regs_capture_count;
  mode_e regs_committed_mode;
  logic regs_run_change;

  // Sequencer
  seq_state_e sequencer_state;
  logic sequencer_armed;
  logic sequencer_run_active;
  logic sequencer_abort;
  logic sequencer_counted;
  logic sequencer_run_cfg_load;
  logic sequencer_run_done;

  // Contexts
  logic contexts_running;
  logic contexts_busy;
  logic contexts_memory_live;
  logic contexts_counted_drop;
  logic contexts_drop_event;
  logic [31:0] contexts_captures_started;
  logic [31:0] contexts_captures_dropped;
  logic [31:0] contexts_slip_total;
  logic [31:0] contexts_slip_last;

  slot_kind_e [SLOTS-1:0] run_slot_kind;

  // Time
  logic trigger_edge;
  logic [TIME_W-1:0] trigger_time;

  // Every register is open to every initiator, so the protection bits are not used. A capture
  // dropped at the chip numberer has no context, so its tag field carries nothing.
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, resampler_control_dropped.tag};

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_kind
    assign run_slot_kind[s] = control_run_cfg.slot[s].kind;
  end

  // Lock lost ends a capture early, and the lock monitor is not in this build
  assign control_resampler_end_request = 1'b0;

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
      .reg_write_valid            (reg_write_valid),
      .reg_write_addr             (reg_write_addr),
      .reg_write_data             (reg_write_data),
      .reg_write_strb             (reg_write_strb),
      .reg_write_resp             (reg_write_resp),
      .reg_read_valid             (reg_read_valid),
      .reg_read_addr              (reg_read_addr),
      .reg_read_data              (reg_read_data),
      .reg_read_resp              (reg_read_resp),
      .regs_code_mem_write_allowed(regs_code_mem_write_allowed),
      .control_codegen_mem_write  (control_codegen_mem_write),
      .control_codegen_mem_read   (control_codegen_mem_read),
      .control_codegen_mem_addr   (control_codegen_mem_addr),
      .control_codegen_mem_wdata  (control_codegen_mem_wdata),
      .codegen_control_mem_rvalid (codegen_control_mem_rvalid),
      .codegen_control_mem_rdata  (codegen_control_mem_rdata)
  );

  tbs_control_regs u_regs (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .reg_write_valid                (reg_write_valid),
      .reg_write_addr                 (reg_write_addr),
      .reg_write_data                 (reg_write_data),
      .reg_write_strb                 (reg_write_strb),
      .reg_write_resp                 (reg_write_resp),
      .reg_read_valid                 (reg_read_valid),
      .reg_read_addr                  (reg_read_addr),
      .reg_read_data                  (reg_read_data),
      .reg_read_resp                  (reg_read_resp),
      .regs_code_mem_write_allowed    (regs_code_mem_write_allowed),
      .regs_start                     (regs_start),
      .regs_stop                      (regs_stop),
      .regs_abort                     (regs_abort),
      .regs_arm                       (regs_arm),
      .regs_disarm                    (regs_disarm),
      .regs_run_kind                  (regs_run_kind),
      .regs_capture_count             (regs_capture_count),
      .regs_committed_mode            (regs_committed_mode),
      .regs_run_change                (regs_run_change),
      .sequencer_state                (sequencer_state),
      .sequencer_armed                (sequencer_armed),
      .sequencer_run_active           (sequencer_run_active),
      .sequencer_run_cfg_load         (sequencer_run_cfg_load),
      .sequencer_run_done             (sequencer_run_done),
      .contexts_busy                  (contexts_busy),
      .contexts_memory_live           (contexts_memory_live),
      .contexts_drop_event            (contexts_drop_event),
      .contexts_captures_started      (contexts_captures_started),
      .contexts_captures_dropped      (contexts_captures_dropped),
      .contexts_slip_total            (contexts_slip_total),
      .contexts_slip_last             (contexts_slip_last),
      .capture_started                (resampler_control_start.valid),
      .slip_event                     (resampler_control_slip.valid),
      .control_time                   (control_time),
      .trigger_time                   (trigger_time),
      .trigger_edge                   (trigger_edge),
      .accumulator_control_ready      (accumulator_control_ready),
      .accumulator_control_correlating(accumulator_control_correlating),
      .ingress_control_stats          (ingress_control_stats),
      .readout_control_producer       (readout_control_producer),
      .readout_control_published      (readout_control_published),
      .readout_control_discarded      (readout_control_discarded),
      .readout_control_bus_error      (readout_control_bus_error),
      .readout_control_fatal          (readout_control_fatal),
      .control_run_cfg                (control_run_cfg),
      .control_capture_cfg            (control_capture_cfg),
      .control_readout_ring           (control_readout_ring),
      .control_readout_ring_init      (control_readout_ring_init),
      .control_ingress_dc_measure     (control_ingress_dc_measure),
      .irq                            (irq)
  );

  tbs_control_sequencer u_sequencer (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .regs_start                      (regs_start),
      .regs_stop                       (regs_stop),
      .regs_abort                      (regs_abort),
      .regs_arm                        (regs_arm),
      .regs_disarm                     (regs_disarm),
      .regs_run_kind                   (regs_run_kind),
      .regs_capture_count              (regs_capture_count),
      .regs_committed_mode             (regs_committed_mode),
      .regs_run_change                 (regs_run_change),
      .trigger_edge                    (trigger_edge),
      .accumulator_control_ready       (accumulator_control_ready),
      .accumulator_control_clean       (accumulator_control_clean),
      .accumulator_control_correlating (accumulator_control_correlating),
      .contexts_free                   (control_resampler_tag_valid),
      .contexts_running                (contexts_running),
      .contexts_counted_drop           (contexts_counted_drop),
      .capture_started                 (resampler_control_start.valid),
      .capture_ended                   (resampler_control_end.valid),
      .capture_dropped                 (resampler_control_dropped.valid),
      .sequencer_state                 (sequencer_state),
      .sequencer_armed                 (sequencer_armed),
      .sequencer_run_active            (sequencer_run_active),
      .sequencer_abort                 (sequencer_abort),
      .sequencer_counted               (sequencer_counted),
      .sequencer_run_cfg_load          (sequencer_run_cfg_load),
      .sequencer_run_done              (sequencer_run_done),
      .control_ingress_run_start       (control_ingress_run_start),
      .control_resampler_capture_enable(control_resampler_capture_enable),
      .control_resampler_abort         (control_resampler_abort)
  );

  tbs_control_contexts u_contexts (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .control_capture_cfg        (control_capture_cfg),
      .run_slot_kind              (run_slot_kind),
      .resampler_control_start    (resampler_control_start),
      .resampler_control_end      (resampler_control_end),
      .resampler_control_dropped  (resampler_control_dropped.valid),
      .resampler_control_slip     (resampler_control_slip),
      .resampler_control_gap      (resampler_control_gap),
      .resampler_control_clip     (resampler_control_clip),
      .accumulator_control_dropped(accumulator_control_dropped),
      .readout_control_release    (readout_control_release),
      .sequencer_abort            (sequencer_abort),
      .sequencer_counted          (sequencer_counted),
      .control_ctx_cfg            (control_ctx_cfg),
      .control_ctx_status         (control_ctx_status),
      .control_resampler_tag      (control_resampler_tag),
      .control_resampler_tag_valid(control_resampler_tag_valid),
      .control_accumulator_abort  (control_accumulator_abort),
      .contexts_running           (contexts_running),
      .contexts_busy              (contexts_busy),
      .contexts_memory_live       (contexts_memory_live),
      .contexts_counted_drop      (contexts_counted_drop),
      .contexts_drop_event        (contexts_drop_event),
      .contexts_captures_started  (contexts_captures_started),
      .contexts_captures_dropped  (contexts_captures_dropped),
      .contexts_slip_total        (contexts_slip_total),
      .contexts_slip_last         (contexts_slip_last)
  );

  tbs_control_time u_time (
      .clk         (clk),
      .rst_n       (rst_n),
      .trigger_in  (trigger_in),
      .control_time(control_time),
      .trigger_edge(trigger_edge),
      .trigger_time(trigger_time)
  );

endmodule
