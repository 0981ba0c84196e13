// Assertions for tbs_postcorr
module tbs_postcorr_checker
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                       accumulator_postcorr_job_valid,
    input logic                       postcorr_accumulator_job_ready,
    input logic                       accumulator_postcorr_job_buffer,
    input logic      [     TAG_W-1:0] accumulator_postcorr_job_tag,
    input logic                       accumulator_postcorr_job_clear_only,
    input logic                       postcorr_accumulator_read_valid,
    input logic                       postcorr_accumulator_read_buffer,
    input logic      [PAIR_IDX_W-1:0] postcorr_accumulator_read_pair,
    input logic                       postcorr_accumulator_read_clear,
    input logic                       accumulator_postcorr_read_valid,
    input logic                       postcorr_accumulator_release_valid,
    input logic                       postcorr_accumulator_release_buffer,
    input logic                       postcorr_codegen_main_restart,
    input logic      [           1:0] postcorr_codegen_main_take,
    input logic                       codegen_postcorr_main_valid,
    input logic                       postcorr_codegen_shadow_restart,
    input logic      [           1:0] postcorr_codegen_shadow_take,
    input logic                       codegen_postcorr_shadow_valid,
    input logic                       postcorr_compressor_valid,
    input logic                       compressor_postcorr_ready,
    input tap_pair_t                  postcorr_compressor_taps,

    // Internals
    input logic                                               sequencer_job_valid,
    input logic                                               sequencer_job_ready,
    input logic                                               queue_push_valid,
    input logic                                               queue_push_ready,
    input logic                                               hold_capture,
    input logic                                               hold_pop,
    input logic        [    TRANSFER_W-1:0]                   hold_remaining,
    input logic        [        OWED_W-1:0]                   owed,
    input logic                                               job_pop,
    input logic                                               load_advance,
    input logic        [               1:0]                   load_slot,
    input logic                                               shadow_full,
    input logic                                               swap,
    input logic                                               filling,
    input logic        [       ENGINES-1:0][FEED_COUNT_W-1:0] feed_count,
    input logic        [       ENGINES-1:0][             1:0] feed_pop,
    input logic        [       ENGINES-1:0][             1:0] feed_push,
    input logic                                               spec,
    input logic                                               flush,
    input logic                                               load_accept,
    // Only the flags of the control words matter to the copies
    /* verilator lint_off UNUSEDSIGNAL */
    input lane_ctrl_t                                         root_ctrl,
    input lane_ctrl_t                                         group_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input lane_flags_t [CONTROL_COPIES-1:0]                   root_flags,
    input lane_flags_t [CONTROL_COPIES-1:0]                   group_flags,
    input logic        [CONTROL_COPIES-1:0]                   shift_copies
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

  // Tap stream
  tap_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_compressor_valid && !compressor_postcorr_ready
      |=> postcorr_compressor_valid && $stable(
      postcorr_compressor_taps
  ))
  else $error("tbs_postcorr: tap pair dropped or changed before it was taken");

  tap_known_a :
  assert property (@(posedge clk) disable iff (!armed) postcorr_compressor_valid |-> !$isunknown(
      postcorr_compressor_taps
  ))
  else $error("tbs_postcorr: unknown tap pair while valid");

  tap_index_even_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_compressor_valid |-> !postcorr_compressor_taps.index[0])
  else $error("tbs_postcorr: odd tap index %0d", postcorr_compressor_taps.index);

  tap_capture_last_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_compressor_valid && postcorr_compressor_taps.capture_last
      |-> postcorr_compressor_taps.code_last)
  else $error("tbs_postcorr: capture_last without code_last");

  // Job offers, which the accumulator must hold until taken
  job_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      accumulator_postcorr_job_valid && !postcorr_accumulator_job_ready
      |=> accumulator_postcorr_job_valid && $stable(
      {accumulator_postcorr_job_buffer,
          accumulator_postcorr_job_tag, accumulator_postcorr_job_clear_only}
  ))
  else $error("tbs_postcorr: job offer withdrawn or changed before it was taken");

  // The accumulator has two buffers and offers a buffer's job only once the buffer is back, so
  // the sequencer never holds more than one other job and takes every job the drain passes on at
  // once, from the second cycle after reset. A clear-only job is therefore looked up three
  // cycles after its abort reached the accumulator, long before a new run can load the freed
  // context again. A scrambled result ahead in the job order holds the job in the drain for
  // longer, which this does not bound.
  job_taken_at_once_a :
  assert property (@(posedge clk) disable iff (!armed)
      sequencer_job_valid && $past(rst_n) |-> sequencer_job_ready)
  else $error("tbs_postcorr: job passed to the sequencer and not taken in the same cycle");

  // Nothing moves in reset
  // Checked from the first reset the checker has seen. A reset that is already low when the
  // simulation starts has had no falling edge, so the flops only take it at a clock edge.
  quiet_in_reset_a :
  assert property (@(posedge clk)
      reset_seen && !rst_n |-> !postcorr_accumulator_job_ready && !postcorr_accumulator_read_valid
      && !postcorr_accumulator_release_valid && !postcorr_compressor_valid
      && !postcorr_codegen_main_restart && !postcorr_codegen_shadow_restart
      && (postcorr_codegen_main_take == '0) && (postcorr_codegen_shadow_take == '0))
  else $error("tbs_postcorr: a port is active during reset");

  control_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {
        postcorr_accumulator_job_ready,
        postcorr_accumulator_read_valid,
        postcorr_accumulator_release_valid,
        postcorr_compressor_valid,
        postcorr_codegen_main_restart,
        postcorr_codegen_shadow_restart,
        postcorr_codegen_main_take,
        postcorr_codegen_shadow_take
      }
  ))
  else $error("tbs_postcorr: unknown control output");

  // Read port
  read_known_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_accumulator_read_valid |-> !$isunknown(
      {
        postcorr_accumulator_read_buffer,
        postcorr_accumulator_read_pair,
        postcorr_accumulator_read_clear
      }
  ))
  else $error("tbs_postcorr: unknown read request");

  // Requests made before a reset have no data to match, so the check waits out the latency
  logic [1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != 2'(ACC_READ_LATENCY)) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  read_latency_a :
  assert property (@(posedge clk) disable iff (!armed)
      (settled_q == 2'(ACC_READ_LATENCY)) |->
      accumulator_postcorr_read_valid == $past(
      postcorr_accumulator_read_valid, ACC_READ_LATENCY
  ))
  else
    $error("tbs_postcorr: read data not returned %0d cycles after its request", ACC_READ_LATENCY);

  release_after_clear_a :
  assert property (@(posedge clk) disable iff (!armed) postcorr_accumulator_release_valid |-> $past(
      postcorr_accumulator_read_valid && postcorr_accumulator_read_clear
  ) && (postcorr_accumulator_release_buffer == $past(
      postcorr_accumulator_read_buffer
  )))
  else $error("tbs_postcorr: release not right behind a clearing read of its buffer");

  // The accumulator offers a job while its last writes may still be in flight, and relies on
  // the first read of the job coming two or more cycles after the take. It also hands a released
  // buffer to a new capture in the release cycle, so no read of that buffer may come then.
  logic [1:0] taking;
  logic [1:0] took_q;

  for (genvar b = 0; b < 2; b++) begin : g_take
    assign taking[b] = accumulator_postcorr_job_valid && postcorr_accumulator_job_ready
        && (accumulator_postcorr_job_buffer == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        took_q[b] <= 1'b0;
      end else begin
        took_q[b] <= taking[b];
      end
    end
  end

  read_after_take_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_accumulator_read_valid
      |-> !taking[postcorr_accumulator_read_buffer] && !took_q[postcorr_accumulator_read_buffer])
  else
    $error(
        "tbs_postcorr: read of buffer %0d less than two cycles after its job was taken",
        postcorr_accumulator_read_buffer
    );

  no_read_at_release_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_accumulator_release_valid && postcorr_accumulator_read_valid
      |-> (postcorr_accumulator_read_buffer != postcorr_accumulator_release_buffer))
  else
    $error(
        "tbs_postcorr: read of buffer %0d in its release cycle", postcorr_accumulator_read_buffer
    );

  release_pulse_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_accumulator_release_valid |=> !postcorr_accumulator_release_valid)
  else $error("tbs_postcorr: release held for more than one cycle");

  // Code stream engines
  main_take_valid_a :
  assert property (@(posedge clk) disable iff (!armed)
      (postcorr_codegen_main_take != '0) |-> codegen_postcorr_main_valid)
  else $error("tbs_postcorr: main engine take while its chips are not valid");

  shadow_take_valid_a :
  assert property (@(posedge clk) disable iff (!armed)
      (postcorr_codegen_shadow_take != '0) |-> codegen_postcorr_shadow_valid)
  else $error("tbs_postcorr: shadow engine take while its chips are not valid");

  main_no_take_at_restart_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_codegen_main_restart |-> (postcorr_codegen_main_take == '0))
  else $error("tbs_postcorr: main engine take in its restart cycle");

  shadow_no_take_at_restart_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_codegen_shadow_restart |-> (postcorr_codegen_shadow_take == '0))
  else $error("tbs_postcorr: shadow engine take in its restart cycle");

  // Copies of the lane control
  for (genvar copy = 0; copy < CONTROL_COPIES; copy++) begin : g_copy
    root_copy_a :
    assert property (@(posedge clk) disable iff (!armed)
        root_flags[copy].valid == root_ctrl.valid && root_flags[copy].first == root_ctrl.first
        && root_flags[copy].last == root_ctrl.last)
    else $error("tbs_postcorr: lane control copy %0d differs from the root register", copy);

    group_copy_a :
    assert property (@(posedge clk) disable iff (!armed)
        group_flags[copy].valid == group_ctrl.valid && group_flags[copy].first == group_ctrl.first
        && group_flags[copy].last == group_ctrl.last)
    else $error("tbs_postcorr: lane control copy %0d differs from the group register", copy);
  end

  shift_copies_a :
  assert property (@(posedge clk) disable iff (!armed) (shift_copies == '0) || (shift_copies == '1))
  else $error("tbs_postcorr: the holding bank's pop copies disagree");

  shift_copies_pop_a :
  assert property (@(posedge clk) disable iff (!armed) shift_copies[0] |=> hold_pop)
  else $error("tbs_postcorr: the lanes shifted without the holding bank's pop");

  // Code windows and chip queues
  swap_needs_full_a :
  assert property (@(posedge clk) disable iff (!armed) swap |-> shadow_full)
  else $error("tbs_postcorr: code started before its shadow window was filled");

  // The lanes read the handover copy a few cycles after the swap, so codes must not start closer
  handover_held_a :
  assert property (@(posedge clk) disable iff (!armed) swap |=> !swap [* ACC_READ_LATENCY + 2])
  else $error("tbs_postcorr: handover window replaced before the lanes took it");

  fill_needs_free_a :
  assert property (@(posedge clk) disable iff (!armed) filling |-> !shadow_full || swap)
  else $error("tbs_postcorr: shadow window refilled before it was handed over");

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    feed_pop_bounded_a :
    assert property (@(posedge clk) disable iff (!armed)
        FEED_COUNT_W'(feed_pop[engine]) <= feed_count[engine])
    else $error("tbs_postcorr: chip queue %0d popped past its count", engine);

    feed_push_bounded_a :
    assert property (@(posedge clk) disable iff (!armed)
        (feed_count[engine] + FEED_COUNT_W'(feed_push[engine])) <= FEED_COUNT_W'(FEED_DEPTH))
    else $error("tbs_postcorr: chip queue %0d pushed past its depth", engine);
  end

  // Speculative fill of a job's first code
  flush_needs_spec_a :
  assert property (@(posedge clk) disable iff (!armed) flush |-> spec)
  else $error("tbs_postcorr: flush with no speculative fill standing");

  // Every load the loader accepts is swapped in once or flushed, and two engines hold at most
  // two of them
  logic [1:0] loads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loads_q <= '0;
    end else begin
      loads_q <= loads_q + 2'(load_accept) - 2'(swap) - 2'(flush);
    end
  end

  loads_bounded_a :
  assert property (@(posedge clk) disable iff (!armed)
      (!(swap || flush) || (loads_q != '0)) && (!load_accept || (loads_q != 2'd2))
      && !(swap && flush))
  else $error("tbs_postcorr: %0d code loads outstanding", loads_q);

  flush_keeps_swap_a :
  assert property (@(posedge clk) disable iff (!armed) flush |-> !swap)
  else $error("tbs_postcorr: speculative fill flushed in a code start");

  load_pointer_a :
  assert property (@(posedge clk) disable iff (!armed)
      job_pop |-> (load_slot != '0) || load_advance)
  else $error("tbs_postcorr: a job finished before all its codes were loaded");

  // Holding bank and output queue
  hold_drained_a :
  assert property (@(posedge clk) disable iff (!armed)
      hold_capture |-> (hold_remaining == '0) || ((hold_remaining == TRANSFER_W'(1)) && hold_pop))
  else $error("tbs_postcorr: holding bank overwritten with %0d pairs left", hold_remaining);

  queue_room_a :
  assert property (@(posedge clk) disable iff (!armed) queue_push_valid |-> queue_push_ready)
  else $error("tbs_postcorr: holding bank popped into a full output queue");

  owed_bounded_a :
  assert property (@(posedge clk) disable iff (!armed) owed <= OWED_W'(OUT_DEPTH + LANES / 2))
  else $error("tbs_postcorr: %0d tap pairs owed", owed);

  // Corners worth seeing
  capture_while_popping_c :
  cover property (@(posedge clk) disable iff (!armed) hold_capture && hold_pop);

  drain_stall_c :
  cover property (@(posedge clk) disable iff (!armed)
      postcorr_compressor_valid && !compressor_postcorr_ready && (owed > OWED_W'(OUT_DEPTH)));

  spec_flush_c :
  cover property (@(posedge clk) disable iff (!armed) flush);

  back_to_back_jobs_c :
  cover property (@(posedge clk) disable iff (!armed)
      postcorr_accumulator_release_valid && postcorr_accumulator_read_valid);

endmodule
