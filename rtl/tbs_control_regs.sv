// Register file of the control unit
//
// We hold the shadow and committed configuration sets, the run and capture sets in force, the
// ring registers, the interrupt status and the record counters, and decode CTRL into one-cycle
// commands. COMMIT copies the shadow set into the committed set in one cycle when the checks of
// tbs_control_commit pass. A commit that changes run-level fields is flagged for the sequencer,
// and its capture-level fields stay out of force until the run restarts with the new run fields.
// A commit that changes the scrambler keeps the whole capture set out of force until its hold
// ends, and so does every commit that comes during a hold.
module tbs_control_regs
  import tbs_pkg::*;
  import tbs_control_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               axil_regs_write_valid,
    input  logic           [  AXIL_ADDR_W-1:0] axil_regs_write_addr,
    input  logic           [  AXIL_DATA_W-1:0] axil_regs_write_data,
    input  logic           [              3:0] axil_regs_write_strb,
    output logic           [              1:0] regs_axil_write_resp,
    input  logic                               axil_regs_read_valid,
    input  logic           [  AXIL_ADDR_W-1:0] axil_regs_read_addr,
    output logic           [  AXIL_DATA_W-1:0] regs_axil_read_data,
    output logic           [              1:0] regs_axil_read_resp,
    output logic                               regs_axil_mem_write_allowed,
    output logic                               regs_sequencer_start,
    output logic                               regs_sequencer_stop,
    output logic                               regs_sequencer_abort,
    output logic                               regs_sequencer_arm,
    output logic                               regs_sequencer_disarm,
    output logic           [              1:0] regs_sequencer_run_kind,
    output logic           [             31:0] regs_sequencer_capture_count,
    output mode_e                              regs_sequencer_mode,
    output logic                               regs_sequencer_run_change,
    output logic                               regs_sequencer_run_commit,
    input  seq_state_e                         sequencer_regs_state,
    input  logic                               sequencer_regs_armed,
    input  logic                               sequencer_regs_run_active,
    input  logic                               sequencer_regs_run_load,
    input  logic                               sequencer_regs_run_done,
    input  logic                               sequencer_regs_lock_lost,
    input  logic                               contexts_regs_busy,
    input  logic           [RECORD_SIZE_W-1:0] contexts_regs_live_beats,
    input  logic           [RECORD_SIZE_W-1:0] contexts_regs_recent_beats,
    output logic           [RECORD_SIZE_W-1:0] regs_contexts_force_beats,
    output logic           [RECORD_SIZE_W-1:0] regs_contexts_force_scrambled_beats,
    input  logic                               contexts_regs_memory_live,
    input  logic                               contexts_regs_drop_event,
    input  logic           [             31:0] contexts_regs_captures_started,
    input  logic           [             31:0] contexts_regs_captures_dropped,
    input  logic           [             31:0] contexts_regs_slip_total,
    input  logic           [             31:0] contexts_regs_slip_last,
    input  logic                               resampler_control_start_valid,
    input  capture_kind_e                      resampler_control_start_kind,
    input  logic                               resampler_control_start_epoch,
    input  logic                               resampler_control_slip_valid,
    input  logic           [       TIME_W-1:0] control_time,
    input  logic           [       TIME_W-1:0] time_trigger_time,
    input  logic                               time_trigger_edge,
    input  logic                               accumulator_control_ready,
    input  logic                               accumulator_control_correlating,
    input  ingress_stats_t                     ingress_control_stats,
    input  logic                               acquisition_control_lock,
    input  acq_status_t                        acquisition_control_status,
    input  logic                               tracking_control_carrier_lock,
    input  track_status_t                      tracking_control_status,
    input  logic           [             15:0] readout_control_producer,
    input  logic                               readout_control_published,
    input  logic                               readout_control_discarded,
    input  logic                               readout_control_bus_error,
    input  logic                               readout_control_fatal,
    input  logic                               readout_control_busy,
    output run_cfg_t                           control_run_cfg,
    output capture_cfg_t                       control_capture_cfg,
    output loop_cfg_t                          control_loop_cfg,
    output ring_cfg_t                          control_readout_ring,
    output logic                               control_readout_ring_init,
    output logic                               control_ingress_dc_measure,
    output logic                               irq,
    output logic                               regs_scramble_write_valid,
    output logic           [  AXIL_DATA_W-1:0] regs_scramble_write_mask,
    output logic           [  AXIL_DATA_W-1:0] regs_scramble_write_merged,
    output mode_e                              regs_scramble_shadow_mode,
    output logic           [   CODE_LEN_W-1:0] regs_scramble_shadow_code_length,
    output logic           [     PERIOD_W-1:0] regs_scramble_shadow_periods,
    output logic           [   CODE_LEN_W-1:0] regs_scramble_committed_code_length,
    output logic                               regs_scramble_commit_accept,
    output logic                               regs_scramble_take_shadow,
    output logic                               regs_scramble_take_committed,
    output logic                               regs_sequencer_hold,
    input  scramble_regs_t                     scramble_regs_shadow,
    input  logic                               scramble_regs_valid,
    input  logic                               scramble_regs_changes,
    input  logic                               scramble_regs_hold,
    input  logic                               scramble_regs_hold_end,
    input  scramble_cfg_t                      scramble_regs_force,
    input  logic           [             31:0] missrun_regs_run_period_lo,
    input  logic           [             31:0] missrun_regs_run_period_hi,
    input  logic           [             31:0] missrun_regs_start_lo,
    input  logic           [             31:0] missrun_regs_start_hi,
    input  logic           [             31:0] missrun_regs_length,
    input  logic                               missrun_regs_report
);

  localparam int unsigned PORT_READ = 0;
  localparam int unsigned PORT_WRITE = 1;
  localparam logic [4:0] STAT_WINDOW_RESET = 5'd10;

  // Acquisition and loop settings of a run set, which reads only the loop fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic loop_cfg_t loop_settings(run_regs_t run);
    loop_cfg_t loop;
    loop.acq.segments = run.acq_segments;
    loop.acq.detect_factor = run.acq_detect;
    loop.acq.bit_factor = run.acq_bit;
    loop.acq.lock_count = run.acq_lock_count;
    loop.acq.loss_count = run.acq_loss_count;
    loop.acq.noise_shift = run.acq_noise_shift;
    loop.track.log2_periods = run.track_log2_periods;
    loop.track.fll_enable = run.track_fll_enable;
    loop.track.pll_proportional = run.pll_proportional;
    loop.track.pll_integral = run.pll_integral;
    loop.track.dll_proportional = run.dll_proportional;
    loop.track.dll_integral = run.dll_integral;
    loop.track.fll_shift = run.fll_shift;
    loop.track.carrier_threshold = run.lock_threshold;
    loop.track.code_threshold = run.code_threshold;
    return loop;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam loop_cfg_t LOOP_RESET = loop_settings(RUN_REGS_RESET);

  // Configuration sets
  run_regs_t run_shadow_q;
  run_regs_t run_committed_q;
  capture_regs_t capture_shadow_q;
  capture_regs_t capture_committed_q;
  capture_regs_t capture_force_q;
  run_regs_t run_shadow_next;
  capture_regs_t capture_shadow_next;

  // Run configuration in force
  mode_e force_mode_q;
  logic [CODE_LEN_W-1:0] force_code_length_q;
  logic [BIN_IDX_W-1:0] force_bin_offset_q;
  logic [31:0] force_carrier_freq_q;
  logic [31:0] force_carrier_phase_q;
  logic [34:0] force_timing_step_q;
  logic [31:0] force_timing_phase_q;
  logic [3:0] force_dc_shift_q;
  logic [11:0] force_dc_offset_i_q;
  logic [11:0] force_dc_offset_q_q;
  slot_cfg_t [SLOTS-1:0] force_slot_q;
  loop_cfg_t force_loop_q;
  loop_cfg_t committed_loop;

  // Registers that act at once
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [1:0] run_kind_q;
  logic [31:0] capture_count_q;
  logic dc_measure_q;
  logic [4:0] stat_window_q;
  logic [15:0] ring_consumer_q;

  // Ring registers and the ring in force
  logic [31:4] ring_base_lo_q;
  logic [7:0] ring_base_hi_q;
  logic [23:4] ring_stride_q;
  logic [15:0] ring_count_q;
  logic [AXI_ADDR_W-1:0] ring_force_base_q;
  logic [23:0] ring_force_stride_q;
  logic [15:0] ring_force_count_q;
  logic ring_init_q;
  logic ring_halted_q;

  // Status and counters
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;
  logic [IRQ_BITS-1:0] irq_status_next;
  logic [IRQ_BITS-1:0] irq_enable_next;
  logic irq_q;
  logic commit_pending_q;
  logic commit_error_q;
  logic run_change_q;
  logic [31:0] records_published;
  logic [31:0] records_discarded;
  logic count_published_q;
  logic count_discarded_q;
  logic [31:0] time_hi_q;
  logic [31:0] trigger_time_hi_q;
  logic [7:0] stat_power_hi_q;

  // Commit checks
  logic run_differs;
  logic shadow_valid;
  logic shadow_fits;
  logic record_fits;
  logic live_fits;
  logic committed_has_memory;
  logic force_has_memory;
  logic [23:4] commit_stride;
  logic capture_take_shadow;
  logic capture_take_committed;
  logic sets_valid;

  // Access decode
  logic [1:0][AXIL_ADDR_W-1:2] port_addr;
  logic [1:0][31:0] port_view;
  logic [1:0] port_mapped;
  logic [31:0] write_mask;
  logic [31:0] write_merged;
  logic write_ok;
  logic ctrl_write;
  logic ring_init_refused;
  logic commit_request;
  logic commit_accept;
  logic commit_refuse;
  logic ring_init_request;
  logic readout_busy;
  logic [15:0] status_word;
  logic [AXIL_ADDR_W-1:0] read_word_addr;

  // Registers are whole words, and the strobes pick the byte lanes
  logic unused_byte_address;
  assign unused_byte_address   = ^{axil_regs_write_addr[1:0], axil_regs_read_addr[1:0]};

  // Register views, one decoder shared by the read and the write port
  assign port_addr[PORT_READ]  = axil_regs_read_addr[AXIL_ADDR_W-1:2];
  assign port_addr[PORT_WRITE] = axil_regs_write_addr[AXIL_ADDR_W-1:2];

  always_comb begin
    status_word = '0;
    status_word[0] = accumulator_control_ready;
    status_word[1] = commit_pending_q;
    status_word[2] = commit_error_q;
    status_word[3] = sequencer_regs_armed;
    status_word[4] = ring_halted_q;
    status_word[5] = readout_busy;
    status_word[6] = acquisition_control_lock;
    status_word[7] = tracking_control_carrier_lock;
    status_word[8] = accumulator_control_correlating;
    status_word[14:12] = sequencer_regs_state;
  end

  tbs_control_views u_views (
      .regs_views_addr             (port_addr),
      .regs_views_status           (status_word),
      .regs_views_irq_status       (irq_status_q),
      .regs_views_irq_enable       (irq_enable_q),
      .regs_views_run_kind         (run_kind_q),
      .regs_views_capture_count    (capture_count_q),
      .regs_views_time_lo          (control_time[31:0]),
      .regs_views_time_hi          (time_hi_q),
      .regs_views_trigger_time_lo  (time_trigger_time[31:0]),
      .regs_views_trigger_time_hi  (trigger_time_hi_q),
      .regs_views_captures_started (contexts_regs_captures_started),
      .regs_views_captures_dropped (contexts_regs_captures_dropped),
      .regs_views_records_published(records_published),
      .regs_views_records_discarded(records_discarded),
      .regs_views_slip_total       (contexts_regs_slip_total),
      .regs_views_slip_last        (contexts_regs_slip_last),
      .regs_views_dc_measure       (dc_measure_q),
      .ingress_control_stats       (ingress_control_stats),
      .regs_views_stat_power_hi    (stat_power_hi_q),
      .regs_views_stat_window      (stat_window_q),
      .regs_views_run_shadow       (run_shadow_q),
      .regs_views_capture_shadow   (capture_shadow_q),
      .regs_views_scramble_shadow  (scramble_regs_shadow),
      .acquisition_control_status  (acquisition_control_status),
      .tracking_control_status     (tracking_control_status),
      .missrun_regs_run_period_lo  (missrun_regs_run_period_lo),
      .missrun_regs_run_period_hi  (missrun_regs_run_period_hi),
      .missrun_regs_start_lo       (missrun_regs_start_lo),
      .missrun_regs_start_hi       (missrun_regs_start_hi),
      .missrun_regs_length         (missrun_regs_length),
      .regs_views_ring_base_lo     (ring_base_lo_q),
      .regs_views_ring_base_hi     (ring_base_hi_q),
      .regs_views_ring_stride      (ring_stride_q),
      .regs_views_ring_count       (ring_count_q),
      .readout_control_producer    (readout_control_producer),
      .regs_views_ring_consumer    (ring_consumer_q),
      .views_regs_view             (port_view),
      .views_regs_mapped           (port_mapped)
  );

  assign regs_axil_read_data = port_view[PORT_READ];
  assign regs_axil_read_resp = port_mapped[PORT_READ] ? RESP_OKAY : RESP_DECERR;

  // Write decode
  assign ctrl_write = axil_regs_write_valid &&
      {axil_regs_write_addr[AXIL_ADDR_W-1:2], 2'b00} == ADDR_CTRL && axil_regs_write_strb[0];
  assign ring_init_request = ctrl_write && axil_regs_write_data[CTRL_RING_INIT];
  assign commit_request = ctrl_write && axil_regs_write_data[CTRL_COMMIT];
  assign readout_busy = contexts_regs_busy || readout_control_busy;

  // A COMMIT checks the stride in force, which in a write that also carries RING_INIT is the new
  // one. A RING_INIT checks its new stride against the set committed before the write, every live
  // capture context with a start in this cycle, and the shadow set when it travels with a COMMIT.
  // A refused RING_INIT refuses the whole write, and a COMMIT in it counts as refused.
  assign commit_stride = ring_init_request ? ring_stride_q : ring_force_stride_q[23:4];
  assign ring_init_refused = ring_init_request &&
      (readout_busy || !live_fits || !record_fits || (commit_request && !shadow_fits));
  assign write_ok = axil_regs_write_valid && port_mapped[PORT_WRITE] && !ring_init_refused;

  always_comb begin
    if (!port_mapped[PORT_WRITE]) begin
      regs_axil_write_resp = RESP_DECERR;
    end else if (ring_init_refused) begin
      regs_axil_write_resp = RESP_SLVERR;
    end else begin
      regs_axil_write_resp = RESP_OKAY;
    end
  end

  for (genvar b = 0; b < 4; b++) begin : g_write_mask
    assign write_mask[8*b+:8] = {8{axil_regs_write_strb[b]}};
  end

  assign write_merged = (port_view[PORT_WRITE] & ~write_mask) | (axil_regs_write_data & write_mask);

  // CTRL commands
  assign regs_sequencer_start = write_ok && ctrl_write && axil_regs_write_data[CTRL_START];
  assign regs_sequencer_stop = write_ok && ctrl_write && axil_regs_write_data[CTRL_STOP];
  assign regs_sequencer_abort = write_ok && ctrl_write && axil_regs_write_data[CTRL_ABORT];
  assign regs_sequencer_arm = write_ok && ctrl_write && axil_regs_write_data[CTRL_ARM];
  assign regs_sequencer_disarm = write_ok && ctrl_write && axil_regs_write_data[CTRL_DISARM];
  assign sets_valid = shadow_valid && scramble_regs_valid;
  assign commit_accept = write_ok && commit_request && sets_valid && shadow_fits;
  assign commit_refuse = commit_request && !(write_ok && sets_valid && shadow_fits);
  assign regs_sequencer_run_kind = run_kind_q;
  assign regs_sequencer_capture_count = capture_count_q;
  assign regs_sequencer_mode = run_committed_q.mode;
  assign regs_sequencer_run_change = run_change_q;
  assign regs_sequencer_run_commit = commit_accept && run_differs;

  // Shadow writes
  always_comb begin
    run_shadow_next = run_shadow_q;
    capture_shadow_next = capture_shadow_q;
    if (write_ok) begin
      unique casez ({
        axil_regs_write_addr[AXIL_ADDR_W-1:2], 2'b00
      })
        ADDR_MODE: run_shadow_next.mode = mode_e'(write_merged[0]);
        ADDR_CODE_LENGTH: run_shadow_next.code_length = write_merged[CODE_LEN_W-1:0];
        ADDR_CODE_COUNT: capture_shadow_next.code_count = write_merged[CODE_COUNT_W-1:0];
        ADDR_PERIODS: capture_shadow_next.periods = write_merged[PERIOD_W-1:0];
        ADDR_FORMAT: capture_shadow_next.format = write_merged[1:0];
        ADDR_FLOOR_REMOVAL: capture_shadow_next.floor_removal = write_merged[SLOTS-1:0];
        ADDR_BIN_OFFSET: run_shadow_next.bin_offset = write_merged[BIN_IDX_W-1:0];
        ADDR_NOISE_WINDOW: begin
          capture_shadow_next.noise_start = write_merged[BIN_IDX_W-1:0];
          capture_shadow_next.noise_log2  = write_merged[19:16];
        end
        ADDR_CARRIER_FREQ: run_shadow_next.carrier_freq = write_merged;
        ADDR_CARRIER_PHASE: run_shadow_next.carrier_phase = write_merged;
        ADDR_TIMING_STEP_LO: run_shadow_next.timing_step[31:0] = write_merged;
        ADDR_TIMING_STEP_HI: run_shadow_next.timing_step[34:32] = write_merged[2:0];
        ADDR_TIMING_PHASE: run_shadow_next.timing_phase = write_merged;
        ADDR_DC_SHIFT: run_shadow_next.dc_shift = write_merged[3:0];
        ADDR_DC_OFFSET: begin
          run_shadow_next.dc_offset_i = write_merged[11:0];
          run_shadow_next.dc_offset_q = write_merged[27:16];
        end
        ADDR_FP_CONTROL: begin
          capture_shadow_next.fp_threshold = write_merged[15:0];
          capture_shadow_next.fp_window = write_merged[22:16];
        end
        ADDR_TAP_SPACING: capture_shadow_next.tap_spacing = tap_spacing_e'(write_merged[0]);
        ADDR_ACQ_CONTROL: run_shadow_next.acq_segments = write_merged[3:0];
        ADDR_ACQ_DETECT: run_shadow_next.acq_detect = write_merged[15:0];
        ADDR_ACQ_BIT: run_shadow_next.acq_bit = write_merged[15:0];
        ADDR_ACQ_COUNTS: begin
          run_shadow_next.acq_lock_count  = write_merged[7:0];
          run_shadow_next.acq_loss_count  = write_merged[15:8];
          run_shadow_next.acq_noise_shift = write_merged[19:16];
        end
        ADDR_TRACK_CONTROL: begin
          run_shadow_next.track_log2_periods = write_merged[3:0];
          run_shadow_next.track_fll_enable   = write_merged[4];
        end
        ADDR_PLL_GAINS: begin
          run_shadow_next.pll_proportional = write_merged[4:0];
          run_shadow_next.pll_integral = write_merged[12:8];
        end
        ADDR_DLL_GAINS: begin
          run_shadow_next.dll_proportional = write_merged[4:0];
          run_shadow_next.dll_integral = write_merged[12:8];
        end
        ADDR_FLL_GAIN: run_shadow_next.fll_shift = write_merged[4:0];
        ADDR_LOCK_THRESHOLD: begin
          run_shadow_next.lock_threshold = write_merged[15:0];
          run_shadow_next.code_threshold = write_merged[31:16];
        end
        {
          ADDR_SLOT_BASE[15:6], 6'b??_??00
        } : begin
          unique case (axil_regs_write_addr[3:2])
            SLOT_REG_KIND:
            run_shadow_next.slot[axil_regs_write_addr[5:4]].kind = slot_kind_e'(write_merged[1:0]);
            SLOT_REG_LFSR_A: begin
              run_shadow_next.slot[axil_regs_write_addr[5:4]].lfsr_a.taps   = write_merged[9:0];
              run_shadow_next.slot[axil_regs_write_addr[5:4]].lfsr_a.seed   = write_merged[19:10];
              run_shadow_next.slot[axil_regs_write_addr[5:4]].lfsr_a.degree = write_merged[27:24];
            end
            SLOT_REG_LFSR_B: begin
              run_shadow_next.slot[axil_regs_write_addr[5:4]].lfsr_b.taps   = write_merged[9:0];
              run_shadow_next.slot[axil_regs_write_addr[5:4]].lfsr_b.seed   = write_merged[19:10];
              run_shadow_next.slot[axil_regs_write_addr[5:4]].lfsr_b.degree = write_merged[27:24];
            end
            SLOT_REG_MEM_BASE:
            run_shadow_next.slot[axil_regs_write_addr[5:4]].mem_base = write_merged[9:0];
          endcase
        end
        default: ;
      endcase
    end
  end

  tbs_control_commit u_commit (
      .clk                                  (clk),
      .rst_n                                (rst_n),
      .regs_commit_run_shadow               (run_shadow_q),
      .regs_commit_code_count               (capture_shadow_q.code_count),
      .regs_commit_periods                  (capture_shadow_q.periods),
      .regs_commit_format                   (capture_shadow_q.format),
      .regs_commit_tap_spacing              (capture_shadow_q.tap_spacing),
      .regs_commit_scramble_enable          (scramble_regs_shadow.enable),
      .regs_commit_run_committed            (run_committed_q),
      .regs_commit_committed_code_count     (capture_committed_q.code_count),
      .regs_commit_stride                   (commit_stride),
      .regs_commit_ring_stride              (ring_stride_q),
      .regs_commit_accept                   (commit_accept),
      .regs_commit_force_take_shadow        (capture_take_shadow),
      .regs_commit_force_take_committed     (capture_take_committed),
      .regs_commit_start_valid              (resampler_control_start_valid),
      .regs_commit_start_kind               (resampler_control_start_kind),
      .contexts_commit_live_beats           (contexts_regs_live_beats),
      .contexts_commit_recent_beats         (contexts_regs_recent_beats),
      .commit_regs_shadow_valid             (shadow_valid),
      .commit_regs_shadow_fits              (shadow_fits),
      .commit_regs_record_fits              (record_fits),
      .commit_regs_live_fits                (live_fits),
      .commit_regs_run_differs              (run_differs),
      .commit_regs_has_memory               (committed_has_memory),
      .commit_contexts_force_beats          (regs_contexts_force_beats),
      .commit_contexts_force_scrambled_beats(regs_contexts_force_scrambled_beats)
  );

  // Code-memory write refusal
  // The set in force is tested as well as the committed one, because a committed change that drops
  // a memory slot leaves the acquisition and tracking streams on the old code until the run
  // restarts. An armed trigger would start a run in the middle of a multi-word rewrite.
  always_comb begin
    force_has_memory = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (CODE_COUNT_W'(s) < capture_force_q.code_count &&
          force_slot_q[s].kind == SLOT_MEMORY) begin
        force_has_memory = 1'b1;
      end
    end
  end

  assign regs_axil_mem_write_allowed = !((sequencer_regs_run_active || sequencer_regs_armed) &&
      (committed_has_memory || force_has_memory)) && !contexts_regs_memory_live;

  // Configuration flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_shadow_q <= RUN_REGS_RESET;
      capture_shadow_q <= CAPTURE_REGS_RESET;
      run_committed_q <= RUN_REGS_RESET;
      capture_committed_q <= CAPTURE_REGS_RESET;
      capture_force_q <= CAPTURE_REGS_RESET;
      commit_pending_q <= 1'b0;
      commit_error_q <= 1'b0;
      run_change_q <= 1'b0;
    end else begin
      run_shadow_q <= run_shadow_next;
      capture_shadow_q <= capture_shadow_next;
      if (commit_accept) begin
        run_committed_q <= run_shadow_q;
        capture_committed_q <= capture_shadow_q;
      end
      if (capture_take_shadow) begin
        capture_force_q <= capture_shadow_q;
      end else if (capture_take_committed) begin
        capture_force_q <= capture_committed_q;
      end
      if (commit_accept) begin
        commit_pending_q <= 1'b1;
      end else if (resampler_control_start_valid && !run_change_q && !scramble_regs_hold &&
                   resampler_control_start_epoch == scramble_regs_force.epoch) begin
        commit_pending_q <= 1'b0;
      end
      if (commit_accept) begin
        commit_error_q <= 1'b0;
      end else if (commit_refuse) begin
        commit_error_q <= 1'b1;
      end
      if (commit_accept && run_differs) begin
        run_change_q <= 1'b1;
      end else if (sequencer_regs_run_load) begin
        run_change_q <= 1'b0;
      end
    end
  end

  // A capture-level commit is in force from the next cycle, unless a run-level change waits for
  // its restart, in which case the run load brings both, or a scrambler hold is on. The sequencer
  // never loads a run during a hold.
  assign capture_take_shadow = commit_accept && !run_differs && !scramble_regs_changes &&
      !scramble_regs_hold && (!run_change_q || sequencer_regs_run_load);
  assign capture_take_committed = sequencer_regs_run_load ||
      (scramble_regs_hold_end && !run_change_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_mode_q <= RUN_REGS_RESET.mode;
      force_code_length_q <= RUN_REGS_RESET.code_length;
      force_bin_offset_q <= RUN_REGS_RESET.bin_offset;
      force_carrier_freq_q <= RUN_REGS_RESET.carrier_freq;
      force_carrier_phase_q <= RUN_REGS_RESET.carrier_phase;
      force_timing_step_q <= RUN_REGS_RESET.timing_step;
      force_timing_phase_q <= RUN_REGS_RESET.timing_phase;
      force_dc_shift_q <= RUN_REGS_RESET.dc_shift;
      force_dc_offset_i_q <= RUN_REGS_RESET.dc_offset_i;
      force_dc_offset_q_q <= RUN_REGS_RESET.dc_offset_q;
      force_slot_q <= RUN_REGS_RESET.slot;
      force_loop_q <= LOOP_RESET;
    end else if (sequencer_regs_run_load) begin
      force_mode_q <= run_committed_q.mode;
      force_code_length_q <= run_committed_q.code_length;
      force_bin_offset_q <= run_committed_q.bin_offset;
      force_carrier_freq_q <= run_committed_q.carrier_freq;
      force_carrier_phase_q <= run_committed_q.carrier_phase;
      force_timing_step_q <= run_committed_q.timing_step;
      force_timing_phase_q <= run_committed_q.timing_phase;
      force_dc_shift_q <= run_committed_q.dc_shift;
      force_dc_offset_i_q <= run_committed_q.dc_offset_i;
      force_dc_offset_q_q <= run_committed_q.dc_offset_q;
      force_slot_q <= run_committed_q.slot;
      force_loop_q <= committed_loop;
    end
  end

  assign committed_loop   = loop_settings(run_committed_q);
  assign control_loop_cfg = force_loop_q;

  always_comb begin
    control_run_cfg.mode = force_mode_q;
    control_run_cfg.code_length = force_code_length_q;
    control_run_cfg.carrier_freq = force_carrier_freq_q;
    control_run_cfg.carrier_phase = force_carrier_phase_q;
    control_run_cfg.timing_step = force_timing_step_q;
    control_run_cfg.timing_phase = force_timing_phase_q;
    control_run_cfg.dc_shift = force_dc_shift_q;
    control_run_cfg.dc_offset_i = force_dc_offset_i_q;
    control_run_cfg.dc_offset_q = force_dc_offset_q_q;
    control_run_cfg.stat_log2_window = stat_window_q;
    control_run_cfg.slot = force_slot_q;
  end

  // The capture set takes mode, N and D from the run in force, so a capture always matches its run
  always_comb begin
    control_capture_cfg.mode = force_mode_q;
    control_capture_cfg.code_length = force_code_length_q;
    control_capture_cfg.code_count = capture_force_q.code_count;
    control_capture_cfg.periods = capture_force_q.periods;
    control_capture_cfg.format = format_e'(capture_force_q.format);
    control_capture_cfg.floor_removal = capture_force_q.floor_removal;
    control_capture_cfg.bin_offset = force_bin_offset_q;
    control_capture_cfg.noise_start = capture_force_q.noise_start;
    control_capture_cfg.noise_log2 = capture_force_q.noise_log2;
    control_capture_cfg.fp_threshold = capture_force_q.fp_threshold;
    control_capture_cfg.fp_window = capture_force_q.fp_window;
    control_capture_cfg.tap_spacing = capture_force_q.tap_spacing;
    control_capture_cfg.scramble = scramble_regs_force;
  end

  // Registers that act at once, and the ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_kind_q <= '0;
      capture_count_q <= 32'd1;
      dc_measure_q <= 1'b0;
      stat_window_q <= STAT_WINDOW_RESET;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_stride_q <= '0;
      ring_count_q <= '0;
      ring_consumer_q <= '0;
      ring_force_base_q <= '0;
      ring_force_stride_q <= '0;
      ring_force_count_q <= '0;
      ring_init_q <= 1'b0;
      ring_halted_q <= 1'b0;
    end else begin
      if (write_ok) begin
        unique case ({
          axil_regs_write_addr[AXIL_ADDR_W-1:2], 2'b00
        })
          ADDR_RUN_CONTROL: run_kind_q <= write_merged[1:0];
          ADDR_CAPTURE_COUNT: capture_count_q <= write_merged;
          ADDR_DC_CONTROL: dc_measure_q <= write_merged[0];
          ADDR_STAT_WINDOW: stat_window_q <= write_merged[4:0];
          ADDR_RING_BASE_LO: ring_base_lo_q <= write_merged[31:4];
          ADDR_RING_BASE_HI: ring_base_hi_q <= write_merged[7:0];
          ADDR_RING_STRIDE: ring_stride_q <= write_merged[23:4];
          ADDR_RING_COUNT: ring_count_q <= write_merged[15:0];
          ADDR_RING_CONSUMER: ring_consumer_q <= write_merged[15:0];
          default: ;
        endcase
      end
      ring_init_q <= write_ok && ring_init_request;
      if (write_ok && ring_init_request) begin
        ring_force_base_q <= {ring_base_hi_q, ring_base_lo_q, 4'd0};
        ring_force_stride_q <= {ring_stride_q, 4'd0};
        ring_force_count_q <= ring_count_q;
        ring_consumer_q <= '0;
      end
      if (write_ok && ring_init_request) begin
        ring_halted_q <= 1'b0;
      end else if (readout_control_fatal) begin
        ring_halted_q <= 1'b1;
      end
    end
  end

  assign control_readout_ring.base = ring_force_base_q;
  assign control_readout_ring.stride = ring_force_stride_q;
  assign control_readout_ring.count = ring_force_count_q;
  assign control_readout_ring.consumer = ring_consumer_q;
  assign control_readout_ring_init = ring_init_q;
  assign control_ingress_dc_measure = dc_measure_q;

  // Interrupt status
  // A clearing write loses against an event in the same cycle, so no event is ever missed.
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_RECORD] = readout_control_published;
    irq_set[IRQ_DISCARD] = readout_control_discarded;
    irq_set[IRQ_DROP] = contexts_regs_drop_event;
    irq_set[IRQ_BUS_ERROR] = readout_control_bus_error;
    irq_set[IRQ_LOCK_LOST] = sequencer_regs_lock_lost;
    irq_set[IRQ_FATAL] = readout_control_fatal;
    irq_set[IRQ_SLIP] = resampler_control_slip_valid;
    irq_set[IRQ_COMMIT_ERROR] = commit_refuse;
    irq_set[IRQ_TRIGGER] = time_trigger_edge;
    irq_set[IRQ_RUN_DONE] = sequencer_regs_run_done;
    irq_set[IRQ_MISS_RUN] = missrun_regs_report;
    irq_clear = '0;
    if (write_ok && {axil_regs_write_addr[AXIL_ADDR_W-1:2], 2'b00} == ADDR_IRQ_STATUS) begin
      irq_clear = axil_regs_write_data[IRQ_BITS-1:0] & write_mask[IRQ_BITS-1:0];
    end
    irq_status_next = (irq_status_q & ~irq_clear) | irq_set;
    irq_enable_next = irq_enable_q;
    if (write_ok && {axil_regs_write_addr[AXIL_ADDR_W-1:2], 2'b00} == ADDR_IRQ_ENABLE) begin
      irq_enable_next = write_merged[IRQ_BITS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_q;

  // Counters and the high-word snapshots
  // The record counters take their events a cycle late, which keeps the readout ports out of the
  // adders. Reading the low word of TIME, TRIGGER_TIME or STAT_POWER latches its high word, so an
  // update between the two reads cannot tear the pair.
  assign read_word_addr = {axil_regs_read_addr[AXIL_ADDR_W-1:2], 2'b00};

  tbs_control_counter #(
      .WIDTH(32)
  ) u_records_published (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_step (count_published_q),
      .count_value(records_published)
  );

  tbs_control_counter #(
      .WIDTH(32)
  ) u_records_discarded (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_step (count_discarded_q),
      .count_value(records_discarded)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_published_q <= 1'b0;
      count_discarded_q <= 1'b0;
      time_hi_q <= '0;
      trigger_time_hi_q <= '0;
      stat_power_hi_q <= '0;
    end else begin
      count_published_q <= readout_control_published;
      count_discarded_q <= readout_control_discarded;
      if (axil_regs_read_valid && read_word_addr == ADDR_TIME_LO) begin
        time_hi_q <= control_time[63:32];
      end
      if (axil_regs_read_valid && read_word_addr == ADDR_TRIGGER_TIME_LO) begin
        trigger_time_hi_q <= time_trigger_time[63:32];
      end
      if (axil_regs_read_valid && read_word_addr == ADDR_STAT_POWER_LO) begin
        stat_power_hi_q <= ingress_control_stats.power[39:32];
      end
    end
  end

  // Scrambler set
  assign regs_scramble_write_valid = write_ok;
  assign regs_scramble_write_mask = write_mask;
  assign regs_scramble_write_merged = write_merged;
  assign regs_scramble_shadow_mode = run_shadow_q.mode;
  assign regs_scramble_shadow_code_length = run_shadow_q.code_length;
  assign regs_scramble_shadow_periods = capture_shadow_q.periods;
  assign regs_scramble_committed_code_length = run_committed_q.code_length;
  assign regs_scramble_commit_accept = commit_accept;
  assign regs_scramble_take_shadow = capture_take_shadow;
  assign regs_scramble_take_committed = capture_take_committed;
  assign regs_sequencer_hold = scramble_regs_hold;

endmodule
