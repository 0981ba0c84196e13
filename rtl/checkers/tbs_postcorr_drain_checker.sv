// Assertions for the post-correlator's drain of the live correlator's result bank
module tbs_postcorr_drain_checker
  import tbs_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            livecorr_postcorr_job_pending,
    input logic                            livecorr_postcorr_job_valid,
    input logic                            postcorr_livecorr_job_ready,
    input logic      [          TAG_W-1:0] livecorr_postcorr_job_tag,
    input logic                            postcorr_livecorr_read_valid,
    input logic      [LIVE_PAIR_IDX_W-1:0] postcorr_livecorr_read_pair,
    input logic                            livecorr_postcorr_read_valid,
    input logic                            postcorr_livecorr_release,
    input logic                            accumulator_postcorr_job_valid,
    input logic                            postcorr_accumulator_job_ready,
    input logic                            sequencer_drain_job_ready,
    input logic                            holding_drain_valid,
    input logic                            holding_drain_scrambled,
    input logic                            postcorr_compressor_valid,
    input logic                            compressor_postcorr_ready,
    // Only the marks of a pair are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input tap_pair_t                       postcorr_compressor_taps,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            queue_push_valid,
    input logic                            queue_push_ready,
    input logic                            queue_valid,
    input logic      [                2:0] jobs_ahead
);

  localparam int unsigned READ_COUNT_W = LIVE_PAIR_IDX_W + 1;
  localparam int unsigned TAP_COUNT_W = LIVE_PAIR_IDX_W + 1;

  // Checks begin at the first reset
  logic reset_seen;
  logic armed;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  // Job and read bookkeeping
  logic                    job_take;
  logic                    open_q;
  logic [READ_COUNT_W-1:0] reads_q;

  assign job_take = livecorr_postcorr_job_valid && postcorr_livecorr_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      reads_q <= '0;
    end else begin
      if (job_take) begin
        open_q  <= 1'b1;
        reads_q <= '0;
      end else begin
        if (postcorr_livecorr_read_valid) begin
          reads_q <= reads_q + 1'b1;
        end
        if (postcorr_livecorr_release) begin
          open_q <= 1'b0;
        end
      end
    end
  end

  // Job handshake
  live_job_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      livecorr_postcorr_job_valid && !postcorr_livecorr_job_ready
      |=> livecorr_postcorr_job_valid && $stable(
      livecorr_postcorr_job_tag
  ))
  else $error("tbs_postcorr: drain job offer withdrawn or changed before it was taken");

  live_job_one_bank_a :
  assert property (@(posedge clk) disable iff (!armed) job_take |-> !open_q)
  else $error("tbs_postcorr: drain job taken while the bank was still held");

  // Job order against the accumulator
  // From the rise of pending, the accumulator jobs on offer belong to earlier captures, and so
  // does the second buffer's job when it follows one of them without a gap. Once a cycle passes
  // with no accumulator offer, every later offer belongs to a capture that ended after the
  // scrambled one, and none may be taken before the drain job.
  logic live_waiting;
  logic after_gap_q;

  assign live_waiting = livecorr_postcorr_job_pending || livecorr_postcorr_job_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_gap_q <= 1'b0;
    end else if (!live_waiting || job_take || open_q) begin
      after_gap_q <= 1'b0;
    end else if (!accumulator_postcorr_job_valid) begin
      after_gap_q <= 1'b1;
    end
  end

  later_periodic_waits_a :
  assert property (@(posedge clk) disable iff (!armed)
      after_gap_q && live_waiting |-> !(accumulator_postcorr_job_valid
      && postcorr_accumulator_job_ready))
  else $error("tbs_postcorr: accumulator job offered after a pending drain job was taken first");

  periodic_first_a :
  assert property (@(posedge clk) disable iff (!armed)
      job_take |-> !accumulator_postcorr_job_valid || after_gap_q)
  else $error("tbs_postcorr: drain job taken ahead of an accumulator job of an earlier capture");

  // The next capture's accumulator job comes at least eight cycles after pending rises, so the
  // gap must come within seven
  gap_in_time_a :
  assert property (@(posedge clk) disable iff (!armed) $rose(
      live_waiting
  ) && !open_q |-> ##[0:7] (!accumulator_postcorr_job_valid || job_take))
  else $error("tbs_postcorr: accumulator jobs kept a pending drain job out for eight cycles");

  // A pending job that never comes holds nothing back
  no_claim_without_job_a :
  assert property (@(posedge clk) disable iff (!armed)
      !live_waiting && !open_q |-> postcorr_accumulator_job_ready == sequencer_drain_job_ready)
  else $error("tbs_postcorr: accumulator job held back with no drain job pending or open");

  no_periodic_in_drain_a :
  assert property (@(posedge clk) disable iff (!armed) open_q |-> !postcorr_accumulator_job_ready)
  else $error("tbs_postcorr: accumulator job could be taken while a drain job was open");

  // Reads of the bank
  read_in_job_a :
  assert property (@(posedge clk) disable iff (!armed) postcorr_livecorr_read_valid |-> open_q)
  else $error("tbs_postcorr: result bank read with no drain job open");

  read_order_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_livecorr_read_valid |-> (READ_COUNT_W'(postcorr_livecorr_read_pair) == reads_q))
  else
    $error(
        "tbs_postcorr: bank pair %0d read as read %0d of the job",
        postcorr_livecorr_read_pair,
        reads_q
    );

  read_after_jobs_ahead_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_livecorr_read_valid |-> (jobs_ahead == '0) && !holding_drain_valid)
  else $error("tbs_postcorr: bank read while correlation taps ahead of it were still owed");

  read_known_a :
  assert property (@(posedge clk) disable iff (!armed) postcorr_livecorr_read_valid |-> !$isunknown(
      postcorr_livecorr_read_pair
  ))
  else $error("tbs_postcorr: unknown bank read pair");

  live_read_latency_a :
  assert property (@(posedge clk) disable iff (!armed) $past(
      rst_n
  ) |-> livecorr_postcorr_read_valid == $past(
      postcorr_livecorr_read_valid
  ))
  else $error("tbs_postcorr: bank data not returned one cycle after its read");

  release_after_last_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_livecorr_release |-> open_q && (reads_q == READ_COUNT_W'(LIVE_PAIRS))
      && $past(
      postcorr_livecorr_read_valid
               && (postcorr_livecorr_read_pair == LIVE_PAIR_IDX_W'(LIVE_PAIRS - 1))
  ))
  else $error("tbs_postcorr: bank released before its 32 pairs were read");

  release_pulse_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_livecorr_release |=> !postcorr_livecorr_release)
  else $error("tbs_postcorr: bank release held for more than one cycle");

  quiet_in_reset_a :
  assert property (@(posedge clk)
      reset_seen && !rst_n |-> !postcorr_livecorr_job_ready && !postcorr_livecorr_read_valid
      && !postcorr_livecorr_release)
  else $error("tbs_postcorr: a drain port is active during reset");

  // Drain queue and the shared tap stream
  queue_room_a :
  assert property (@(posedge clk) disable iff (!armed) queue_push_valid |-> queue_push_ready)
  else $error("tbs_postcorr: bank pair pushed into a full drain queue");

  source_kept_a :
  assert property (@(posedge clk) disable iff (!armed)
      !queue_valid && holding_drain_valid && !compressor_postcorr_ready |=> !queue_valid)
  else $error("tbs_postcorr: drain queue took the tap stream from an offered holding pair");

  periodic_flag_a :
  assert property (@(posedge clk) disable iff (!armed)
      holding_drain_valid |-> !holding_drain_scrambled)
  else $error("tbs_postcorr: a correlation pass left with the scrambled flag");

  // Shape of a capture on the tap stream
  logic                   tap_fire;
  logic                   inside_q;
  logic                   scrambled_q;
  logic [TAP_COUNT_W-1:0] taps_q;

  assign tap_fire = postcorr_compressor_valid && compressor_postcorr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 1'b0;
      scrambled_q <= 1'b0;
      taps_q <= '0;
    end else if (tap_fire) begin
      inside_q <= !postcorr_compressor_taps.capture_last;
      scrambled_q <= postcorr_compressor_taps.scrambled;
      taps_q <= postcorr_compressor_taps.capture_last ? '0 : taps_q + 1'b1;
    end
  end

  scrambled_constant_a :
  assert property (@(posedge clk) disable iff (!armed)
      tap_fire && inside_q |-> (postcorr_compressor_taps.scrambled == scrambled_q))
  else $error("tbs_postcorr: scrambled flag changed inside a capture");

  scrambled_shape_a :
  assert property (@(posedge clk) disable iff (!armed)
      tap_fire && postcorr_compressor_taps.scrambled |->
      (postcorr_compressor_taps.index == BIN_IDX_W'({taps_q, 1'b0}))
      && postcorr_compressor_taps.upper_valid && (postcorr_compressor_taps.code == '0)
      && !postcorr_compressor_taps.floor_applied
      && (postcorr_compressor_taps.capture_last == (taps_q == TAP_COUNT_W'(LIVE_PAIRS - 1)))
      && (postcorr_compressor_taps.code_last == postcorr_compressor_taps.capture_last))
  else
    $error(
        "tbs_postcorr: scrambled pair %0d of its capture left with index %0d",
        taps_q,
        postcorr_compressor_taps.index
    );

  // Corners worth seeing
  claim_over_periodic_c :
  cover property (@(posedge clk) disable iff (!armed)
      after_gap_q && livecorr_postcorr_job_pending && accumulator_postcorr_job_valid);

  both_offered_c :
  cover property (@(posedge clk) disable iff (!armed)
      livecorr_postcorr_job_valid && accumulator_postcorr_job_valid && !open_q);

  drain_waits_c :
  cover property (@(posedge clk) disable iff (!armed) open_q && (jobs_ahead != '0));

  drain_stalled_c :
  cover property (@(posedge clk) disable iff (!armed)
      queue_valid && !compressor_postcorr_ready && postcorr_livecorr_read_valid);

  periodic_behind_drain_c :
  cover property (@(posedge clk) disable iff (!armed) queue_valid && holding_drain_valid);

endmodule
