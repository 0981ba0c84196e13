// Assertions for tbs_control
module tbs_control_checker
  import tbs_pkg::*;
  import tbs_control_pkg::*;
#(
    // Cycles from the end report of a capture within which the decision of the period that
    // holds its last chip reaches control, and before which its record is never copied
    parameter int unsigned DECISION_WINDOW = 32
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  s_axil_awready,
    input logic                                                  s_axil_wready,
    input logic                                                  s_axil_arready,
    input logic                                                  s_axil_bvalid,
    input logic                                                  s_axil_bready,
    input logic            [             1:0]                    s_axil_bresp,
    input logic                                                  s_axil_rvalid,
    input logic                                                  s_axil_rready,
    input logic            [ AXIL_DATA_W-1:0]                    s_axil_rdata,
    input logic            [             1:0]                    s_axil_rresp,
    input logic                                                  irq,
    input logic                                                  axil_regs_write_valid,
    input logic                                                  regs_axil_mem_write_allowed,
    input logic                                                  control_codegen_mem_write,
    input logic                                                  control_codegen_mem_read,
    input logic                                                  codegen_control_mem_rvalid,
    input logic                                                  mem_busy,
    input logic            [    IRQ_BITS-1:0]                    irq_status,
    input logic            [    IRQ_BITS-1:0]                    irq_enable,
    input seq_state_e                                            sequencer_state,
    input logic                                                  control_ingress_run_start,
    input logic                                                  control_resampler_capture_enable,
    input logic                                                  control_resampler_run_open,
    input logic                                                  resampler_control_run_started,
    input logic                                                  control_resampler_abort,
    input logic                                                  control_resampler_tag_valid,
    input logic            [       TAG_W-1:0]                    control_resampler_tag,
    input logic                                                  control_accumulator_abort_valid,
    input logic            [       TAG_W-1:0]                    control_accumulator_abort_tag,
    input logic            [    CONTEXTS-1:0]                    allocated,
    input logic                                                  contexts_running,
    input logic            [       TAG_W-1:0]                    running_tag,
    input logic                                                  resampler_control_start_valid,
    input logic            [       TAG_W-1:0]                    resampler_control_start_tag,
    input logic                                                  resampler_control_dropped_valid,
    input logic                                                  resampler_control_end_valid,
    input logic            [       TAG_W-1:0]                    resampler_control_end_tag,
    input logic                                                  resampler_control_aborted_valid,
    input logic            [       TAG_W-1:0]                    resampler_control_aborted_tag,
    input logic                                                  run_commit,
    input logic            [      TIME_W-1:0]                    control_time,
    input logic                                                  commit_accept,
    input logic                                                  commit_pending,
    input mode_e                                                 run_mode,
    // Tracking runs
    input logic                                                  control_acquisition_enable,
    input logic                                                  control_tracking_enable,
    input logic                                                  control_resampler_end_request,
    input logic                                                  acquisition_control_lock,
    input logic                                                  tracking_control_carrier_lock,
    input logic                                                  tracking_control_code_lock,
    // Missed periods
    input logic                                                  period_valid,
    input logic            [       TAG_W-1:0]                    period_tag,
    input logic                                                  readout_control_release_valid,
    input logic            [       TAG_W-1:0]                    readout_control_release_tag,
    // Drop counts
    input logic            [             1:0]                    hand_source_hit,
    input logic            [             1:0]                    hand_forward_wanted,
    input logic            [             1:0]                    hand_valid,
    input logic            [       TAG_W-1:0]                    hand_accumulator_tag,
    input logic            [       TAG_W-1:0]                    hand_live_tag,
    // Code-memory refusal
    input logic                                                  run_active,
    input logic                                                  sequencer_armed,
    input logic                                                  memory_live,
    input slot_cfg_t       [       SLOTS-1:0]                    committed_slot,
    input logic            [CODE_COUNT_W-1:0]                    committed_code_count,
    input slot_cfg_t       [       SLOTS-1:0]                    force_slot,
    input logic            [CODE_COUNT_W-1:0]                    force_code_count,
    // Ring stride
    input logic                                                  ring_init,
    input logic            [            23:0]                    ring_stride,
    input logic                                                  force_take_shadow,
    input logic                                                  run_load,
    input capture_cfg_t    [    CONTEXTS-1:0]                    ctx_cfg,
    input logic            [    CONTEXTS-1:0][RECORD_SIZE_W-1:0] ctx_record_beats,
    input capture_status_t [    CONTEXTS-1:0]                    ctx_status,
    // Scrambled captures
    input capture_kind_e                                         resampler_control_start_kind,
    input logic                                                  keystream_control_ready,
    input logic                                                  scramble_hold,
    input logic                                                  scramble_changes,
    input logic                                                  control_scramble_load,
    input capture_cfg_t                                          control_capture_cfg,
    input logic                                                  axil_regs_read_valid,
    input logic            [ AXIL_ADDR_W-1:4]                    axil_regs_read_addr,
    input logic            [ AXIL_DATA_W-1:0]                    regs_axil_read_data,
    input logic                                                  missrun_report
);

  // Checks begin at the first reset
  logic reset_seen;
  logic armed;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  // Nothing is accepted or offered during reset
  // Checked from the first reset the checker has seen. A reset that is already low when the
  // simulation starts has had no falling edge, so the flops only take it at a clock edge.
  reset_quiet_a :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("tbs_control: bus port active or irq high during reset");

  // Responses hold until taken
  bresp_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("tbs_control: write response dropped or changed before bready");

  rdata_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("tbs_control: read data dropped or changed before rready");

  handshake_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq}
  ))
  else $error("tbs_control: unknown bus handshake or irq");

  // The commit checks read a record size two flops behind the shadow set
  write_spacing_a :
  assert property (@(posedge clk) disable iff (!armed)
      axil_regs_write_valid |=> !axil_regs_write_valid ##1 !axil_regs_write_valid)
  else $error("tbs_control: register writes closer than three cycles");

  // Code memory
  mem_write_allowed_a :
  assert property (@(posedge clk) disable iff (!armed) control_codegen_mem_write |-> $past(
      regs_axil_mem_write_allowed
  ))
  else $error("tbs_control: code-memory write issued while refused");

  // The refusal rule of the interface, worked out here from the two configuration sets
  function automatic logic uses_memory(slot_cfg_t [SLOTS-1:0] slots,
                                       logic [CODE_COUNT_W-1:0] count);
    logic found;
    found = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (s < int'(count) && slots[s].kind == SLOT_MEMORY) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic mem_write_refused;
  assign mem_write_refused = memory_live || ((run_active || sequencer_armed) && (uses_memory(
      committed_slot, committed_code_count
  ) || uses_memory(
      force_slot, force_code_count
  )));

  mem_write_rule_a :
  assert property (@(posedge clk) disable iff (!armed) control_codegen_mem_write |-> !$past(
      mem_write_refused
  ))
  else $error("tbs_control: code-memory write taken while a memory slot may be read");

  mem_one_access_a :
  assert property (@(posedge clk) disable iff (!armed)
      (control_codegen_mem_write || control_codegen_mem_read) |-> !$past(
      mem_busy
  ) && !(control_codegen_mem_write && control_codegen_mem_read))
  else $error("tbs_control: code-memory access issued while a read is outstanding");

  mem_rvalid_expected_a :
  assert property (@(posedge clk) disable iff (!armed) codegen_control_mem_rvalid |-> mem_busy)
  else $error("tbs_control: code-memory read data with no read outstanding");

  // Interrupt level
  irq_level_a :
  assert property (@(posedge clk) disable iff (!armed) irq == |(irq_status & irq_enable))
  else $error("tbs_control: irq differs from IRQ_STATUS & IRQ_ENABLE");

  // Sequencer outputs
  enable_in_run_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_resampler_capture_enable |-> sequencer_state == SEQ_RUN)
  else $error("tbs_control: capture enable outside RUN");

  run_start_pulse_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_ingress_run_start |=> !control_ingress_run_start)
  else $error("tbs_control: run start held for more than a cycle");

  run_start_with_enable_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_ingress_run_start && run_mode == MODE_SHARED_REF |->
      control_resampler_capture_enable)
  else $error("tbs_control: shared-reference run start without capture enable");

  // Open run and its run-start beat
  // The numberer arms on the run-start beat while the run is open, so the run must be open
  // whenever capture enable is, and a run may begin only once the last one's beat has arrived.
  logic beat_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_owed_q <= 1'b0;
    end else begin
      beat_owed_q <= control_ingress_run_start || (beat_owed_q && !resampler_control_run_started);
    end
  end

  enable_in_open_run_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_resampler_capture_enable |-> control_resampler_run_open)
  else $error("tbs_control: capture enable while the run is not open");

  run_open_states_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_resampler_run_open |-> sequencer_state == SEQ_ACQUIRE ||
      sequencer_state == SEQ_PULL_IN || sequencer_state == SEQ_RUN)
  else $error("tbs_control: run open outside ACQUIRE, PULL_IN and RUN");

  run_opens_at_start_a :
  assert property (@(posedge clk) disable iff (!armed) $rose(
      control_resampler_run_open
  ) |-> control_ingress_run_start)
  else $error("tbs_control: run opened with no run start");

  run_start_opens_a :
  assert property (@(posedge clk) disable iff (!armed) control_ingress_run_start && !$past(
      run_commit
  ) |-> control_resampler_run_open)
  else $error("tbs_control: run start with the run not open");

  run_start_beat_owed_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_run_started |-> beat_owed_q)
  else $error("tbs_control: run-start beat reported with none on its way");

  run_start_after_beat_a :
  assert property (@(posedge clk) disable iff (!armed) control_ingress_run_start |-> !beat_owed_q)
  else $error("tbs_control: run start while the last run-start beat is still on its way");

  enable_off_at_run_commit_a :
  assert property (@(posedge clk) disable iff (!armed)
      run_commit |=> !control_resampler_capture_enable)
  else $error("tbs_control: capture enable still high after a run-level commit");

  // Aborts: the resampler names the capture it closed, and control passes exactly that on
  aborted_after_abort_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_aborted_valid |-> control_resampler_abort || $past(
      control_resampler_abort, 1
  ) || $past(
      control_resampler_abort, 2
  ) || $past(
      control_resampler_abort, 3
  ) || $past(
      control_resampler_abort, 4
  ))
  else $error("tbs_control: abort reported more than four cycles after the abort request");

  accumulator_abort_reported_a :
  assert property (@(posedge clk) disable iff (!armed) control_accumulator_abort_valid |-> $past(
      resampler_control_aborted_valid
  ) && $past(
      resampler_control_aborted_tag
  ) == control_accumulator_abort_tag)
  else
    $error(
        "tbs_control: accumulator abort of tag %0d that the resampler did not report",
        control_accumulator_abort_tag
    );

  // An abort frees its context at once, and the post-correlator still looks the context up for
  // the buffer's clear-only job a few cycles later. The quiet window after the abort keeps every
  // start, and so every context load, at least this far away.
  localparam int unsigned ABORT_START_SPACING = 32;

  start_after_abort_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_aborted_valid |=> !resampler_control_start_valid [* ABORT_START_SPACING])
  else $error("tbs_control: capture started less than %0d cycles after an abort", ABORT_START_SPACING);

  // Contexts
  offer_is_free_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_resampler_tag_valid |-> !allocated[control_resampler_tag])
  else $error("tbs_control: offered tag %0d is allocated", control_resampler_tag);

  offer_when_free_a :
  assert property (@(posedge clk) disable iff (!armed) $past(
      rst_n
  ) && !control_resampler_tag_valid |-> &allocated)
  else $error("tbs_control: no tag offered with a context free");

  // Captures start only on bin-0 chips, which lie at least 15 chips or 22.5 samples apart at the
  // smallest supported step of 1.5 samples, so two reports are at least five beats apart
  localparam int unsigned CAPTURE_SPACING = 5;

  captures_apart_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_start_valid || resampler_control_dropped_valid |=>
      !(resampler_control_start_valid || resampler_control_dropped_valid) [* (CAPTURE_SPACING - 1)])
  else $error("tbs_control: two captures reported less than %0d cycles apart", CAPTURE_SPACING);

  // A start is reported up to two cycles after the numberer took the offered tag and enable
  start_takes_offer_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_start_valid |->
      (control_resampler_tag_valid && control_resampler_tag == resampler_control_start_tag) ||
      ($past(
      control_resampler_tag_valid, 1
  ) && $past(
      control_resampler_tag, 1
  ) == resampler_control_start_tag) || ($past(
      control_resampler_tag_valid, 2
  ) && $past(
      control_resampler_tag, 2
  ) == resampler_control_start_tag))
  else
    $error(
        "tbs_control: capture started on tag %0d, not offered in the last two cycles",
        resampler_control_start_tag
    );

  start_while_enabled_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_start_valid |-> control_resampler_capture_enable || $past(
      control_resampler_capture_enable, 1
  ) || $past(
      control_resampler_capture_enable, 2
  ))
  else $error("tbs_control: capture started with capture enable low for the last two cycles");

  // The numberer reports a capture's end with the same delay as the next start, so the running
  // capture has ended or been aborted by the time the next start is reported
  one_capture_running_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_start_valid |-> !contexts_running ||
      (resampler_control_end_valid && resampler_control_end_tag == running_tag) ||
      (resampler_control_aborted_valid && resampler_control_aborted_tag == running_tag))
  else $error("tbs_control: capture started while capture %0d is running", running_tag);

  // A hand that moves on to the next follower never meets a new drop of its own source, which
  // would send it to the drops since the last start and so to a later record
  hand_forward_alone_a :
  assert property (@(posedge clk) disable iff (!armed) !(|(hand_forward_wanted & hand_source_hit)))
  else $error("tbs_control: a dropped capture's count moved on in the cycle of another drop");

  // Commit
  commit_pending_set_a :
  assert property (@(posedge clk) disable iff (!armed) commit_accept |=> commit_pending)
  else $error("tbs_control: accepted commit not shown as pending");

  // Timestamp
  time_step_a :
  assert property (@(posedge clk) disable iff (!armed) $past(
      rst_n
  ) |-> control_time == $past(
      control_time
  ) + TIME_W'(TIME_COUNTS_PER_CYCLE))
  else $error("tbs_control: timestamp did not advance by one cycle");

  // Tracking runs
  // The loops run from PULL_IN on, and through STOPPING and RESTART only when the run got there
  // from PULL_IN or RUN
  logic acquisition_states;
  logic tracking_states;
  logic pulled_in;
  logic pulled_in_q;
  logic tracking_run;

  assign acquisition_states = sequencer_state == SEQ_ACQUIRE || tracking_states;
  assign pulled_in = sequencer_state == SEQ_PULL_IN || sequencer_state == SEQ_RUN ||
      (pulled_in_q && (sequencer_state == SEQ_STOPPING || sequencer_state == SEQ_RESTART));
  assign tracking_states = sequencer_state == SEQ_PULL_IN || sequencer_state == SEQ_RUN ||
      sequencer_state == SEQ_STOPPING || sequencer_state == SEQ_RESTART;
  assign tracking_run = run_mode == MODE_TRACKING;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulled_in_q <= 1'b0;
    end else begin
      pulled_in_q <= pulled_in;
    end
  end

  acquisition_enable_states_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_acquisition_enable == (tracking_run && acquisition_states))
  else $error("tbs_control: acquisition enable differs from a tracking run in ACQUIRE..RESTART");

  tracking_enable_states_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_tracking_enable == (tracking_run && pulled_in))
  else $error("tbs_control: tracking enable differs from a tracking run pulled in");

  tracking_run_start_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_ingress_run_start && tracking_run |->
      control_acquisition_enable && !control_resampler_capture_enable)
  else $error("tbs_control: tracking run start without acquisition or with capture enable");

  tracking_capture_enable_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_resampler_capture_enable && tracking_run |-> control_tracking_enable)
  else $error("tbs_control: capture enable in a tracking run with the loops off");

  pull_in_needs_lock_a :
  assert property (@(posedge clk) disable iff (!armed)
      sequencer_state == SEQ_ACQUIRE && !acquisition_control_lock |=>
      sequencer_state != SEQ_PULL_IN)
  else $error("tbs_control: PULL_IN entered without code lock");

  run_needs_loop_locks_a :
  assert property (@(posedge clk) disable iff (!armed)
      sequencer_state == SEQ_PULL_IN &&
      !(tracking_control_carrier_lock && tracking_control_code_lock) |=>
      sequencer_state != SEQ_RUN)
  else $error("tbs_control: RUN entered without carrier and code lock");

  // Lock loss
  // The acquisition clears its lock a cycle after its enable falls. A run that restarts through
  // PENDING raises the enable again in that cycle, so only a lock that falls with the enable
  // high in both cycles is a loss.
  logic lock_prev_q;
  logic acquisition_enable_prev_q;
  logic lock_loss;
  logic lock_loss_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_prev_q <= 1'b0;
      acquisition_enable_prev_q <= 1'b0;
      lock_loss_q <= 1'b0;
    end else begin
      lock_prev_q <= acquisition_control_lock;
      acquisition_enable_prev_q <= control_acquisition_enable;
      lock_loss_q <= lock_loss;
    end
  end

  assign lock_loss = lock_prev_q && acquisition_enable_prev_q && !acquisition_control_lock &&
      control_acquisition_enable;

  pull_in_loss_pending_a :
  assert property (@(posedge clk) disable iff (!armed)
      sequencer_state == SEQ_PULL_IN && lock_loss |=>
      sequencer_state == SEQ_PENDING || sequencer_state == SEQ_IDLE)
  else $error("tbs_control: lock lost in PULL_IN without a return to PENDING");

  end_request_on_loss_a :
  assert property (@(posedge clk) disable iff (!armed)
      lock_loss && (sequencer_state == SEQ_RUN || sequencer_state == SEQ_STOPPING ||
                    (sequencer_state == SEQ_RESTART && contexts_running)) |=>
      control_resampler_end_request || sequencer_state == SEQ_IDLE)
  else $error("tbs_control: lock lost with captures enabled and no end request");

  lock_lost_irq_a :
  assert property (@(posedge clk) disable iff (!armed) lock_loss |=> irq_status[IRQ_LOCK_LOST])
  else $error("tbs_control: lock lost without IRQ_STATUS.LOCK_LOST");

  lock_lost_irq_only_on_loss_a :
  assert property (@(posedge clk) disable iff (!armed) $rose(
      irq_status[IRQ_LOCK_LOST]
  ) |-> lock_loss_q)
  else $error("tbs_control: IRQ_STATUS.LOCK_LOST set with no lock lost");

  lock_loss_in_tracking_a :
  assert property (@(posedge clk) disable iff (!armed) lock_loss |-> tracking_states)
  else $error("tbs_control: lock lost outside PULL_IN, RUN, STOPPING and RESTART");

  end_request_tracking_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_resampler_end_request |-> tracking_run && !control_resampler_capture_enable)
  else $error("tbs_control: end request outside a tracking run or with capture enable");

  end_request_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_resampler_end_request && contexts_running |=>
      control_resampler_end_request || sequencer_state == SEQ_IDLE)
  else $error("tbs_control: end request dropped while the capture is still running");

  // Missed periods
  // A decision reaches its context after the end report of the capture only within the window,
  // and the readout copies a context's status on the last payload beat, a cycle before its
  // release arrives, no earlier than the window after the end report. A decision in the copy
  // cycle or later would miss the record, so none may name a context in its release cycle or the
  // cycle before. An aborted capture's decisions may still arrive after the abort freed it, and a
  // dropped capture's tag is offered again only once its cooling is over.
  localparam int unsigned SINCE_W = $clog2(DECISION_WINDOW + 2);

  logic [ SINCE_W-1:0] since_end_q[CONTEXTS];
  logic [CONTEXTS-1:0] ended_q;
  logic [CONTEXTS-1:0] aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q   <= '0;
      aborted_q <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        since_end_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (resampler_control_start_valid && resampler_control_start_tag == TAG_W'(c)) begin
          ended_q[c] <= 1'b0;
          aborted_q[c] <= 1'b0;
          since_end_q[c] <= '0;
        end else if (resampler_control_end_valid && resampler_control_end_tag == TAG_W'(c)) begin
          ended_q[c] <= 1'b1;
          since_end_q[c] <= SINCE_W'(1);
        end else if (ended_q[c] && since_end_q[c] != '1) begin
          since_end_q[c] <= since_end_q[c] + 1'b1;
        end
        if (resampler_control_aborted_valid && resampler_control_aborted_tag == TAG_W'(c)) begin
          aborted_q[c] <= 1'b1;
        end
      end
    end
  end

  period_context_live_a :
  assert property (@(posedge clk) disable iff (!armed)
      period_valid |-> allocated[period_tag] || aborted_q[period_tag])
  else $error("tbs_control: period decision for context %0d, which is free", period_tag);

  period_within_window_a :
  assert property (@(posedge clk) disable iff (!armed)
      period_valid && ended_q[period_tag] |->
      since_end_q[period_tag] <= SINCE_W'(DECISION_WINDOW))
  else
    $error(
        "tbs_control: period decision for context %0d arrived %0d cycles after its end",
        period_tag,
        since_end_q[period_tag]
    );

  release_after_window_a :
  assert property (@(posedge clk) disable iff (!armed)
      readout_control_release_valid && allocated[readout_control_release_tag] |->
      since_end_q[readout_control_release_tag] > SINCE_W'(DECISION_WINDOW + 1))
  else
    $error(
        "tbs_control: context %0d released %0d cycles after its end report",
        readout_control_release_tag,
        since_end_q[readout_control_release_tag]
    );

  // The decision of the copy cycle is held here and compared with the tag of the release that
  // follows it. A $past of the whole comparison would test the release tag of the copy cycle,
  // which holds the previous release while its valid is low.
  logic             copy_period_valid_q;
  logic [TAG_W-1:0] copy_period_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_period_valid_q <= 1'b0;
      copy_period_tag_q   <= '0;
    end else begin
      copy_period_valid_q <= period_valid;
      copy_period_tag_q   <= period_tag;
    end
  end

  period_before_copy_a :
  assert property (@(posedge clk) disable iff (!armed)
      readout_control_release_valid |->
      !(period_valid && period_tag == readout_control_release_tag) &&
      !(copy_period_valid_q && copy_period_tag_q == readout_control_release_tag))
  else
    $error(
        "tbs_control: period decision for context %0d in or after its copy",
        readout_control_release_tag
    );

  // A dropped capture's count reaches its follower's context before the readout copies the header,
  // which is the cycle before the release, and never after it
  logic [1:0][TAG_W-1:0] hand_tag;
  logic [1:0] hand_copy_valid_q;
  logic [1:0][TAG_W-1:0] hand_copy_tag_q;
  logic [CONTEXTS-1:0] released_q;

  assign hand_tag = {hand_live_tag, hand_accumulator_tag};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_copy_valid_q <= '0;
      hand_copy_tag_q   <= '0;
      released_q        <= '0;
    end else begin
      hand_copy_valid_q <= hand_valid;
      hand_copy_tag_q   <= hand_tag;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (resampler_control_start_valid && resampler_control_start_tag == TAG_W'(c)) begin
          released_q[c] <= 1'b0;
        end else if (readout_control_release_valid && readout_control_release_tag == TAG_W'(c)) begin
          released_q[c] <= 1'b1;
        end
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_hand
    hand_before_copy_a :
    assert property (@(posedge clk) disable iff (!armed)
        !(hand_valid[h] && released_q[hand_tag[h]]) &&
        !(readout_control_release_valid &&
          ((hand_valid[h] && hand_tag[h] == readout_control_release_tag) ||
           (hand_copy_valid_q[h] && hand_copy_tag_q[h] == readout_control_release_tag))))
    else
      $error(
          "tbs_control: dropped captures handed to context %0d in or after its copy", hand_tag[h]
      );
  end

  // Ring stride against live records
  logic [CONTEXTS-1:0] ctx_scrambled;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_kind
    assign ctx_scrambled[c] = ctx_status[c].kind == KIND_SCRAMBLED;
  end

  // Sizes are worked out here from each context's configuration. A context loaded from the reset
  // set, before any commit reached the set in force, is exempt at its load, because no stride is
  // checked against the reset configuration.
  // A scrambled capture's record has three fixed beats and one code of 64 or 128 taps
  function automatic int unsigned record_bytes(
      input logic [CODE_LEN_W-1:0] code_length, input logic [CODE_COUNT_W-1:0] code_count,
      input format_e format, input tap_spacing_e spacing, input logic scrambled);
    int unsigned taps;
    int unsigned beats;
    if (scrambled) begin
      taps = (spacing == SPACING_HALF) ? 128 : 64;
    end else begin
      taps = (spacing == SPACING_HALF) ? 2 * int'(code_length) : int'(code_length);
    end
    unique case (format)
      FORMAT_TAP_FLOAT: beats = (taps + 3) / 4;
      FORMAT_BLOCK_FLOAT: beats = 4 * ((taps + 15) / 16);
      default: beats = 9 * ((taps + 15) / 16);
    endcase
    if (scrambled) begin
      return 16 * (3 + 1 + beats);
    end
    return 16 * (2 + int'(code_count) * (1 + beats));
  endfunction

  logic commit_seen_q;
  logic force_committed_q;
  logic loaded_q;
  logic [TAG_W-1:0] loaded_tag_q;
  logic loaded_checked_q;
  logic live_records_fit;
  int unsigned loaded_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_seen_q <= 1'b0;
      force_committed_q <= 1'b0;
      loaded_q <= 1'b0;
      loaded_tag_q <= '0;
      loaded_checked_q <= 1'b0;
    end else begin
      if (commit_accept) begin
        commit_seen_q <= 1'b1;
      end
      if (force_take_shadow || (run_load && commit_seen_q)) begin
        force_committed_q <= 1'b1;
      end
      loaded_q <= resampler_control_start_valid;
      loaded_tag_q <= resampler_control_start_tag;
      loaded_checked_q <= force_committed_q;
    end
  end

  always_comb begin
    live_records_fit = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (allocated[c] && record_bytes(
              ctx_cfg[c].code_length,
              ctx_cfg[c].code_count,
              ctx_cfg[c].format,
              ctx_cfg[c].tap_spacing,
              ctx_scrambled[c]
          ) > int'(ring_stride)) begin
        live_records_fit = 1'b0;
      end
    end
    loaded_bytes = record_bytes(
      ctx_cfg[loaded_tag_q].code_length,
      ctx_cfg[loaded_tag_q].code_count,
      ctx_cfg[loaded_tag_q].format,
      ctx_cfg[loaded_tag_q].tap_spacing,
      ctx_scrambled[loaded_tag_q]
    );
  end

  ring_init_live_fit_a :
  assert property (@(posedge clk) disable iff (!armed) ring_init |-> live_records_fit)
  else $error("tbs_control: RING_INIT accepted below the record of a live context");

  load_fits_stride_a :
  assert property (@(posedge clk) disable iff (!armed)
      loaded_q && loaded_checked_q |-> loaded_bytes <= int'(ring_stride))
  else $error("tbs_control: context %0d loaded with a record above the stride", loaded_tag_q);

  load_size_stored_a :
  assert property (@(posedge clk) disable iff (!armed)
      loaded_q |-> 16 * int'(ctx_record_beats[loaded_tag_q]) == loaded_bytes)
  else
    $error("tbs_control: context %0d stored a record size unlike its configuration", loaded_tag_q);

  // Scrambler hold
  // The set in force, scrambler fields and all, stays as it was for the whole hold, so a capture
  // that starts in it takes the previous set.
  hold_pending_a :
  assert property (@(posedge clk) disable iff (!armed) scramble_hold |-> commit_pending)
  else $error("tbs_control: scrambler hold without STATUS.COMMIT_PENDING");

  hold_starts_a :
  assert property (@(posedge clk) disable iff (!armed)
      commit_accept && scramble_changes |=> scramble_hold)
  else $error("tbs_control: scrambler commit without a hold");

  // The load follows the commit in the next cycle, or once the settling after a hold has passed
  load_follows_commit_a :
  assert property (@(posedge clk) disable iff (!armed)
      commit_accept && scramble_changes |-> ##[1:SCRAMBLE_SETTLE_CYCLES+1] control_scramble_load)
  else $error("tbs_control: scrambler commit without a load pulse");

  hold_length_a :
  assert property (@(posedge clk) disable iff (!armed)
      commit_accept && scramble_changes |=> scramble_hold [* SCRAMBLE_HOLD_CYCLES])
  else $error("tbs_control: scrambler hold shorter than %0d cycles", SCRAMBLE_HOLD_CYCLES);

  localparam int unsigned COMMIT_AGE_W = $clog2(SCRAMBLE_SETTLE_CYCLES + 3);

  logic [COMMIT_AGE_W-1:0] scramble_commit_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scramble_commit_age_q <= '1;
    end else if (commit_accept && scramble_changes) begin
      scramble_commit_age_q <= COMMIT_AGE_W'(1);
    end else if (scramble_commit_age_q != '1) begin
      scramble_commit_age_q <= scramble_commit_age_q + 1'b1;
    end
  end

  load_at_commit_a :
  assert property (@(posedge clk) disable iff (!armed) control_scramble_load |->
      scramble_commit_age_q <= COMMIT_AGE_W'(SCRAMBLE_SETTLE_CYCLES + 1))
  else $error("tbs_control: scrambler load pulse with no commit");

  hold_stable_a :
  assert property (@(posedge clk) disable iff (!armed) scramble_hold && $past(
      scramble_hold
  ) |-> $stable(
      control_capture_cfg
  ))
  else $error("tbs_control: capture set in force changed during a scrambler hold");

  no_run_load_in_hold_a :
  assert property (@(posedge clk) disable iff (!armed) scramble_hold |-> !run_load)
  else $error("tbs_control: run loaded during a scrambler hold");

  // Derived fields of the pattern in force
  logic [31:0] guard_span;
  logic [31:0] window_end;
  logic [31:0] pattern_expected;
  logic [31:0] burst_expected;

  always_comb begin
    guard_span = 32'(control_capture_cfg.scramble.guard_periods) *
        32'(control_capture_cfg.code_length);
    window_end = 32'(control_capture_cfg.scramble.window_start) + 32'(LIVE_LANES);
    pattern_expected = 32'(control_capture_cfg.scramble.periodic_count) *
        32'(control_capture_cfg.periods) + 32'(control_capture_cfg.scramble.burst_periods) +
        32'(control_capture_cfg.scramble.guard_periods);
    burst_expected = 32'(control_capture_cfg.scramble.burst_periods) *
        32'(control_capture_cfg.code_length);
  end

  guard_periods_a :
  assert property (@(posedge clk) disable iff (!armed) control_capture_cfg.scramble.enable |->
      guard_span >= window_end && guard_span - 32'(control_capture_cfg.code_length) < window_end)
  else $error("tbs_control: guard periods in force are not ceil((D0 + 64) / N)");

  pattern_periods_a :
  assert property (@(posedge clk) disable iff (!armed) control_capture_cfg.scramble.enable |->
      32'(control_capture_cfg.scramble.pattern_periods) == pattern_expected)
  else $error("tbs_control: pattern length in force is not A * P + P_S + G");

  burst_chips_a :
  assert property (@(posedge clk) disable iff (!armed) control_capture_cfg.scramble.enable |->
      32'(control_capture_cfg.scramble.burst_chips) == burst_expected)
  else $error("tbs_control: burst chips in force are not P_S * N");

  // Keystream
  // A start is reported up to two cycles after the numberer took it, so the ready level of any
  // of those cycles will do.
  scrambled_start_ready_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_start_valid && resampler_control_start_kind == KIND_SCRAMBLED &&
      !scramble_hold && !$past(
      scramble_hold, 1
  ) && !$past(
      scramble_hold, 2
  ) |-> keystream_control_ready || $past(
      keystream_control_ready, 1
  ) || $past(
      keystream_control_ready, 2
  ))
  else $error("tbs_control: scrambled capture started with the keystream not ready");

  // The key registers read as zero
  logic key_read;
  assign key_read = axil_regs_read_valid && {axil_regs_read_addr, 4'd0} == ADDR_SCR_KEY_BASE;

  key_reads_zero_a :
  assert property (@(posedge clk) disable iff (!armed) key_read |-> regs_axil_read_data == '0)
  else $error("tbs_control: a key register read returned key bits");

  // Miss runs
  miss_run_irq_a :
  assert property (@(posedge clk) disable iff (!armed) missrun_report |=> irq_status[IRQ_MISS_RUN])
  else $error("tbs_control: miss run reported without IRQ_STATUS.MISS_RUN");

endmodule
