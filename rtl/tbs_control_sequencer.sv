// Capture sequencer
//
// A start waits in PENDING until the accumulator is ready, a free context exists, the capture
// that comes next has what it needs (a clean buffer, or the first keystream blocks when it is
// scrambled), no scrambler hold is on and the chain has been quiet for a while, and then starts
// the run with one run-start cycle. In tracking mode the run then waits in ACQUIRE and PULL_IN for the locks. Single and
// counted runs give back a capture the accumulator drops, so it is retaken, and STOP, ABORT, a
// committed run-level change or a lost lock end the run. The numberer takes captures only
// while the run is open, from its begin until it can take no more captures, and the next run
// begins only once the numberer has seen this run's run-start beat.
module tbs_control_sequencer
  import tbs_pkg::*;
  import tbs_control_pkg::*;
#(
    // Cycles a chip may take from the chip numberer to the accumulator, with margin
    parameter int unsigned SETTLE_CYCLES = 32
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 regs_sequencer_start,
    input  logic                 regs_sequencer_stop,
    input  logic                 regs_sequencer_abort,
    input  logic                 regs_sequencer_arm,
    input  logic                 regs_sequencer_disarm,
    input  logic          [ 1:0] regs_sequencer_run_kind,
    input  logic          [31:0] regs_sequencer_capture_count,
    input  mode_e                regs_sequencer_mode,
    input  logic                 regs_sequencer_run_change,
    input  logic                 regs_sequencer_run_commit,
    input  logic                 regs_sequencer_hold,
    input  logic                 time_trigger_edge,
    input  logic                 accumulator_control_ready,
    input  logic                 accumulator_control_clean,
    input  logic                 accumulator_control_correlating,
    input  capture_kind_e        resampler_control_next_kind,
    input  logic                 keystream_control_ready,
    input  logic                 contexts_sequencer_free,
    input  logic                 contexts_sequencer_running,
    input  logic                 contexts_sequencer_counted_drop,
    input  logic                 readout_control_busy,
    input  logic                 resampler_control_start_valid,
    input  logic                 resampler_control_end_valid,
    input  logic                 resampler_control_dropped_valid,
    input  logic                 resampler_control_aborted_valid,
    input  logic                 resampler_control_run_started,
    input  logic                 acquisition_control_lock,
    input  logic                 tracking_control_carrier_lock,
    input  logic                 tracking_control_code_lock,
    output seq_state_e           sequencer_regs_state,
    output logic                 sequencer_regs_armed,
    output logic                 sequencer_regs_run_active,
    output logic                 sequencer_regs_run_load,
    output logic                 sequencer_regs_run_done,
    output logic                 sequencer_regs_lock_lost,
    output logic                 sequencer_contexts_counted,
    output logic                 sequencer_contexts_lock_lost,
    output logic                 control_ingress_run_start,
    output logic                 control_resampler_capture_enable,
    output logic                 control_resampler_run_open,
    output logic                 control_resampler_end_request,
    output logic                 control_resampler_abort,
    output logic                 control_acquisition_enable,
    output logic                 control_tracking_enable
);

  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  seq_state_e state_q;
  seq_state_e state_next;
  logic armed_q;
  logic held_start_q;
  logic continuous_q;
  logic restarting_q;
  logic [31:0] remaining_base_q;
  logic [31:0] remaining_base_next;
  logic [31:0] remaining_base_less;
  logic [31:0] remaining_base_more;
  logic [31:0] remaining_base_load;
  logic remaining_down_q;
  logic remaining_up_q;
  logic remaining_zero;
  logic remaining_one;
  logic [SETTLE_W-1:0] settle_q;
  logic settled;
  logic tracking_run_q;
  logic tracking_run_next;
  logic lock_prev_q;
  logic lock_lost_q;
  logic lock_lost_next;
  logic run_open_q;
  logic run_open_next;
  logic start_owed_q;
  logic loops_on_q;

  logic abort;
  logic start_request;
  logic empty_run;
  logic trigger_start;
  logic run_begin;
  logic run_owns_starts;
  logic start_allowed;
  logic counted_run_ends;
  logic restart_wanted;
  logic run_load;
  logic remaining_take;
  logic remaining_give;
  logic remaining_left;
  logic lock_loss;
  logic loops_locked;
  logic acquisition_state;
  logic tracking_state;
  logic next_capture_ready;
  logic run_load_allowed;

  // Commands
  // ABORT and STOP mask a START written with them, and DISARM wins over ARM.
  assign empty_run = regs_sequencer_start && regs_sequencer_run_kind == RUN_COUNTED &&
      regs_sequencer_capture_count == '0;
  assign start_request = regs_sequencer_start && !regs_sequencer_stop && !regs_sequencer_abort &&
      !empty_run;
  assign trigger_start = time_trigger_edge && armed_q && state_q == SEQ_IDLE;

  // The quiet window restarts on every capture event and while capture enable is high, so once
  // it has run out no start can still be on its way from the numberer.
  assign settled = (settle_q == '0);

  // A scrambled capture takes no accumulator buffer, and a run is never loaded during a hold, so
  // that the set it loads is the one in force when the hold ends
  assign next_capture_ready = (resampler_control_next_kind == KIND_SCRAMBLED) ?
      keystream_control_ready : accumulator_control_clean;
  assign run_load_allowed = regs_sequencer_run_change && !accumulator_control_correlating &&
      settled && !regs_sequencer_hold;
  // A run-start beat still on its way would find the next run open, so a run waits for it.
  assign start_allowed = accumulator_control_ready && next_capture_ready &&
      contexts_sequencer_free && !contexts_sequencer_running && settled && !regs_sequencer_hold &&
      (!regs_sequencer_run_change || !accumulator_control_correlating) && !start_owed_q;
  assign counted_run_ends = !continuous_q && remaining_zero &&
      !contexts_sequencer_counted_drop && !contexts_sequencer_running && settled;
  assign restart_wanted = regs_sequencer_run_change && (continuous_q || !remaining_zero);

  // Lock
  // A lock that falls while the acquisition enable stays high is a loss. When we drop the enable
  // the lock follows it down a cycle late, and a run that restarts through PENDING has raised the
  // enable again by then, so only a lock held with the enable high in the cycle before counts.
  assign lock_loss = lock_prev_q && !acquisition_control_lock && control_acquisition_enable;
  assign loops_locked = tracking_control_carrier_lock && tracking_control_code_lock;

  // Next state
  always_comb begin
    state_next = state_q;
    abort = 1'b0;
    sequencer_regs_run_load = 1'b0;
    sequencer_regs_run_done = 1'b0;
    run_begin = 1'b0;
    unique case (state_q)
      SEQ_CLEAR: begin
        if (accumulator_control_ready) begin
          state_next = ((held_start_q && !regs_sequencer_stop && !regs_sequencer_abort) ||
              start_request) ? SEQ_PENDING : SEQ_IDLE;
        end
        sequencer_regs_run_load = run_load_allowed;
        sequencer_regs_run_done = empty_run;
      end
      SEQ_IDLE: begin
        if (start_request || trigger_start) begin
          state_next = SEQ_PENDING;
        end
        sequencer_regs_run_load = run_load_allowed;
        sequencer_regs_run_done = empty_run;
      end
      SEQ_PENDING: begin
        if (regs_sequencer_abort || regs_sequencer_stop) begin
          state_next = SEQ_IDLE;
          abort = regs_sequencer_abort;
          sequencer_regs_run_done = 1'b1;
        end else if (start_allowed) begin
          state_next = (regs_sequencer_mode == MODE_TRACKING) ? SEQ_ACQUIRE : SEQ_RUN;
          sequencer_regs_run_load = 1'b1;
          run_begin = 1'b1;
        end
      end
      SEQ_ACQUIRE: begin
        if (regs_sequencer_abort || regs_sequencer_stop) begin
          state_next = SEQ_IDLE;
          abort = regs_sequencer_abort;
          sequencer_regs_run_done = 1'b1;
        end else if (regs_sequencer_run_change) begin
          state_next = SEQ_RESTART;
        end else if (acquisition_control_lock) begin
          state_next = SEQ_PULL_IN;
        end
      end
      SEQ_PULL_IN: begin
        if (regs_sequencer_abort || regs_sequencer_stop) begin
          state_next = SEQ_IDLE;
          abort = regs_sequencer_abort;
          sequencer_regs_run_done = 1'b1;
        end else if (lock_loss) begin
          state_next = SEQ_PENDING;
        end else if (regs_sequencer_run_change) begin
          state_next = SEQ_RESTART;
        end else if (loops_locked) begin
          state_next = SEQ_RUN;
        end
      end
      SEQ_RUN: begin
        if (regs_sequencer_abort) begin
          state_next = SEQ_IDLE;
          abort = 1'b1;
          sequencer_regs_run_done = 1'b1;
        end else if (regs_sequencer_stop) begin
          state_next = SEQ_STOPPING;
        end else if (restart_wanted) begin
          state_next = SEQ_RESTART;
        end else if (counted_run_ends) begin
          state_next = SEQ_IDLE;
          sequencer_regs_run_done = 1'b1;
        end else if (lock_lost_q && !contexts_sequencer_running && settled) begin
          state_next = SEQ_PENDING;
        end
      end
      SEQ_STOPPING: begin
        if (regs_sequencer_abort) begin
          state_next = SEQ_IDLE;
          abort = 1'b1;
          sequencer_regs_run_done = 1'b1;
        end else if (!contexts_sequencer_running && settled) begin
          state_next = SEQ_IDLE;
          sequencer_regs_run_done = 1'b1;
        end
      end
      SEQ_RESTART: begin
        if (regs_sequencer_abort) begin
          state_next = SEQ_IDLE;
          abort = 1'b1;
          sequencer_regs_run_done = 1'b1;
        end else if (regs_sequencer_stop) begin
          state_next = SEQ_STOPPING;
        end else if (!contexts_sequencer_running && settled &&
                     !accumulator_control_correlating && !readout_control_busy) begin
          state_next = SEQ_PENDING;
        end
      end
    endcase
  end

  // Captures left in a single or counted run
  // A start is reported up to two cycles after the numberer took it, when the run may already
  // be stopping or restarting, so every start from run begin until the run ends counts. Starts
  // reported in IDLE or PENDING belong to a run that was aborted.
  // The count is held as a base and the take or give of the cycle before, which the base
  // absorbs one cycle later. This keeps the start port out of the 32-bit increment and
  // decrement, and the count itself is only ever compared with 0 and 1.
  assign remaining_zero = (!remaining_down_q && !remaining_up_q && remaining_base_q == 32'd0) ||
      (remaining_down_q && remaining_base_q == 32'd1) ||
      (remaining_up_q && remaining_base_q == '1);
  assign remaining_one = (!remaining_down_q && !remaining_up_q && remaining_base_q == 32'd1) ||
      (remaining_down_q && remaining_base_q == 32'd2) ||
      (remaining_up_q && remaining_base_q == 32'd0);
  assign run_load = (state_q == SEQ_CLEAR || state_q == SEQ_IDLE) &&
      (start_request || trigger_start);
  assign run_owns_starts = state_q != SEQ_CLEAR && state_q != SEQ_IDLE && state_q != SEQ_PENDING;
  assign sequencer_contexts_counted = run_owns_starts && !continuous_q &&
      resampler_control_start_valid;
  assign remaining_take = sequencer_contexts_counted && !contexts_sequencer_counted_drop;
  assign remaining_give = !continuous_q && contexts_sequencer_counted_drop &&
      !sequencer_contexts_counted &&
      (run_owns_starts || (state_q == SEQ_PENDING && restarting_q));
  assign remaining_left = remaining_give || (!remaining_zero && !remaining_one) ||
      (remaining_one && !remaining_take);

  // Loop enables and the end request
  // The run's mode is taken at run begin, one cycle before the mode in force follows, so the
  // acquisition enable rises together with the run-start pulse. A loss with a capture open holds
  // the end request until the sequencer leaves for PENDING or IDLE.
  // The loops run through STOPPING and RESTART only if they were already running. A commit early
  // in ACQUIRE would otherwise start them while chips of the previous run, aligned to its lock,
  // are still ahead of the run-start beat, and the fingers would begin a period on them.
  assign tracking_run_next = run_begin ? (regs_sequencer_mode == MODE_TRACKING) : tracking_run_q;
  assign acquisition_state = state_next == SEQ_ACQUIRE || state_next == SEQ_STOPPING ||
      state_next == SEQ_RESTART || tracking_state;
  assign tracking_state = state_next == SEQ_PULL_IN || state_next == SEQ_RUN ||
      ((state_next == SEQ_STOPPING || state_next == SEQ_RESTART) && loops_on_q);

  always_comb begin
    lock_lost_next = lock_lost_q;
    if (lock_loss && (state_q == SEQ_RUN || state_q == SEQ_STOPPING ||
                      (state_q == SEQ_RESTART && contexts_sequencer_running))) begin
      lock_lost_next = 1'b1;
    end
    if (state_next == SEQ_PENDING || state_next == SEQ_IDLE) begin
      lock_lost_next = 1'b0;
    end
  end

  // Open run
  // The run opens at its begin and closes for good once it can take no more captures: STOP,
  // ABORT, a run-level commit or change, a lost lock, or its end. Capture enable may fall and
  // rise again inside an open run when a counted run gets a dropped capture back.
  always_comb begin
    run_open_next = run_begin || (run_open_q && !regs_sequencer_run_change);
    if (!(state_next == SEQ_ACQUIRE || state_next == SEQ_PULL_IN || state_next == SEQ_RUN) ||
        lock_lost_next || regs_sequencer_run_commit) begin
      run_open_next = 1'b0;
    end
  end

  // Step of the base by one, up or down, with its carries from a prefix tree. It is written out
  // because synthesis otherwise folds the late take and give into a ripple chain.
  function automatic logic [31:0] step_by_one(input logic [31:0] value, input logic down);
    logic [31:0] ones;
    ones = down ? ~value : value;
    for (int distance = 1; distance < 32; distance = distance * 2) begin
      for (int bit_index = 31; bit_index >= distance; bit_index--) begin
        ones[bit_index] = ones[bit_index] & ones[bit_index-distance];
      end
    end
    return value ^ {ones[30:0], 1'b1};
  endfunction

  // A START comes from the bus write path late in the cycle, so the base is not loaded by it.
  // Nothing steps the base in IDLE, so it follows the run settings there every cycle and holds
  // the values of the START cycle when the run begins. In CLEAR it follows them until a START is
  // held, which also keeps the values of the START cycle.
  always_comb begin
    remaining_base_load = (regs_sequencer_run_kind == RUN_COUNTED) ?
        regs_sequencer_capture_count : 32'd1;
    remaining_base_next = remaining_base_q;
    if (state_q == SEQ_IDLE || (state_q == SEQ_CLEAR && !held_start_q)) begin
      remaining_base_next = remaining_base_load;
    end else if (remaining_down_q) begin
      remaining_base_next = remaining_base_less;
    end else if (remaining_up_q) begin
      remaining_base_next = remaining_base_more;
    end
  end

  assign remaining_base_less = step_by_one(remaining_base_q, 1'b1);
  assign remaining_base_more = step_by_one(remaining_base_q, 1'b0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_CLEAR;
      armed_q <= 1'b0;
      held_start_q <= 1'b0;
      continuous_q <= 1'b0;
      restarting_q <= 1'b0;
      tracking_run_q <= 1'b0;
      lock_prev_q <= 1'b0;
      lock_lost_q <= 1'b0;
      run_open_q <= 1'b0;
      start_owed_q <= 1'b0;
      loops_on_q <= 1'b0;
      remaining_base_q <= '0;
      remaining_down_q <= 1'b0;
      remaining_up_q <= 1'b0;
      settle_q <= '0;
      control_ingress_run_start <= 1'b0;
      control_resampler_capture_enable <= 1'b0;
      control_resampler_abort <= 1'b0;
      control_acquisition_enable <= 1'b0;
      control_tracking_enable <= 1'b0;
    end else begin
      state_q <= state_next;
      remaining_base_q <= remaining_base_next;
      remaining_down_q <= remaining_take && !run_load;
      remaining_up_q <= remaining_give && !run_load;
      tracking_run_q <= tracking_run_next;
      lock_prev_q <= acquisition_control_lock && control_acquisition_enable;
      lock_lost_q <= lock_lost_next;
      run_open_q <= run_open_next;
      start_owed_q <= run_begin || (start_owed_q && !resampler_control_run_started);
      loops_on_q <= tracking_state;

      if (regs_sequencer_disarm || trigger_start) begin
        armed_q <= 1'b0;
      end else if (regs_sequencer_arm) begin
        armed_q <= 1'b1;
      end

      if (state_q == SEQ_CLEAR) begin
        held_start_q <= (held_start_q || start_request) && !regs_sequencer_abort &&
            !regs_sequencer_stop && !accumulator_control_ready;
      end

      if (run_load) begin
        continuous_q <= (regs_sequencer_run_kind == RUN_CONTINUOUS);
      end

      if ((state_q == SEQ_RESTART || state_q == SEQ_PULL_IN || state_q == SEQ_RUN) &&
          state_next == SEQ_PENDING) begin
        restarting_q <= 1'b1;
      end else if (state_q != SEQ_RESTART && state_q != SEQ_PENDING) begin
        restarting_q <= 1'b0;
      end

      if (resampler_control_start_valid || resampler_control_end_valid ||
          resampler_control_dropped_valid || resampler_control_aborted_valid || abort ||
          run_begin || control_resampler_capture_enable) begin
        settle_q <= SETTLE_W'(SETTLE_CYCLES);
      end else if (!settled) begin
        settle_q <= settle_q - 1'b1;
      end

      // A run-level commit closes the run at once, so the old run takes no capture after it
      control_ingress_run_start <= run_begin;
      control_resampler_capture_enable <= (state_next == SEQ_RUN) &&
          (continuous_q || remaining_left) && run_open_next;
      control_resampler_abort <= abort;
      control_acquisition_enable <= tracking_run_next && acquisition_state;
      control_tracking_enable <= tracking_run_next && tracking_state;
    end
  end

  assign sequencer_regs_state = state_q;
  assign sequencer_regs_armed = armed_q;
  assign sequencer_regs_run_active = (state_q != SEQ_CLEAR) && (state_q != SEQ_IDLE);
  assign sequencer_regs_lock_lost = lock_loss;
  assign control_resampler_run_open = run_open_q;
  assign sequencer_contexts_lock_lost = lock_lost_q;
  assign control_resampler_end_request = lock_lost_q;

endmodule
