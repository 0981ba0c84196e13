// Assertions for tbs_livecorr: keystream supply, chip stream, start queue, result bank and job
module tbs_livecorr_checker
  import tbs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic  [       1:0] resampler_livecorr_valid,
    input logic  [       1:0] resampler_accumulator_valid,
    input chip_t [       1:0] resampler_accumulator_chip,
    input logic               start_valid,
    input logic  [       2:0] keystream_livecorr_count,
    input logic  [       2:0] livecorr_keystream_take,
    input logic               livecorr_keystream_start,
    input logic  [KS_POS_W:0] livecorr_keystream_name,
    input logic               livecorr_postcorr_job_pending,
    input logic               livecorr_postcorr_job_valid,
    input logic               postcorr_livecorr_job_ready,
    input logic  [ TAG_W-1:0] livecorr_postcorr_job_tag,
    input logic               postcorr_livecorr_read_valid,
    input logic               livecorr_postcorr_read_valid,
    input tap_t  [       1:0] livecorr_postcorr_read_ontime,
    input tap_t  [       1:0] livecorr_postcorr_read_midchip,
    input logic               postcorr_livecorr_release,
    input logic               dropped_valid,

    // Front, s0
    input logic  [      1:0]                 valid_s0,
    input logic  [      1:0]                 start_s0,
    input chip_t [      1:0]                 chip_s0,
    input logic  [      1:0][CODE_LEN_W-1:0] distance_s0,
    input logic                              head_valid,
    input logic  [TAG_W-1:0]                 head_tag,
    input logic  [      2:0]                 queue_count,

    // Result bank
    input logic capture_end_s3,
    input logic bank_full
);

  localparam int unsigned STEP_MAX = KS_CHIPS_PER_CYCLE;
  localparam int unsigned QUEUE_DEPTH = 4;

  logic [      1:0] end_s0;
  logic [TAG_W-1:0] start_tag_s0;

  assign end_s0[0] = valid_s0[0] && chip_s0[0].capture_end;
  assign end_s0[1] = valid_s0[1] && chip_s0[1].capture_end;
  assign start_tag_s0 = start_s0[0] ? chip_s0[0].tag : chip_s0[1].tag;

  // Checks begin at the first reset
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic armed;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  // Keystream supply
  // A take beyond the count reads chips that the keystream has not produced, so the code line
  // would lose its alignment. The keystream must keep ahead of the line, and a miss is a fault
  // upstream of this unit.
  keystream_starved_a :
  assert property (@(posedge clk) disable iff (!armed)
      livecorr_keystream_take <= keystream_livecorr_count)
  else
    $error(
        "tbs_livecorr: keystream starved, take %0d with %0d chips ready",
        livecorr_keystream_take,
        keystream_livecorr_count
    );

  take_range_a :
  assert property (@(posedge clk) disable iff (!armed) livecorr_keystream_take <= 3'(STEP_MAX))
  else $error("tbs_livecorr: take of %0d keystream chips", livecorr_keystream_take);

  keystream_start_needs_capture_a :
  assert property (@(posedge clk) disable iff (!armed) livecorr_keystream_start |-> $past(
      head_valid || start_valid
  ))
  else $error("tbs_livecorr: keystream start with no scrambled capture queued");

  keystream_start_named_a :
  assert property (@(posedge clk) disable iff (!armed) livecorr_keystream_start |-> !$isunknown(
      livecorr_keystream_name
  ))
  else $error("tbs_livecorr: keystream start with an unknown position or epoch");

  // Chip stream
  // Each chip follows the one before by one chip, or by up to four past a slipped unit, and the
  // code line moves by at most four chips of one capture in a cycle.
  for (genvar c = 0; c < 2; c++) begin : g_chip
    chip_distance_a :
    assert property (@(posedge clk) disable iff (!armed)
        valid_s0[c] |-> distance_s0[c] >= CODE_LEN_W'(1) && distance_s0[c] <= CODE_LEN_W'(STEP_MAX))
    else $error("tbs_livecorr: chip %0d is %0d chips from the one before", c, distance_s0[c]);
  end

  line_step_a :
  assert property (@(posedge clk) disable iff (!armed)
      valid_s0[0] && valid_s0[1] && !start_s0[1]
      |-> distance_s0[0] + distance_s0[1] <= CODE_LEN_W'(STEP_MAX))
  else $error("tbs_livecorr: the code line would move more than four chips in a cycle");

  lone_second_chip_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_livecorr_valid[1] && !resampler_livecorr_valid[0] |=> start_s0[1])
  else $error("tbs_livecorr: chip 1 without chip 0 that does not start a capture");

  // Two starts at the numberer are at least five cycles apart, so even a capture cut off early
  // keeps its first chip out of the cycle of the next capture's first chip
  one_start_a :
  assert property (@(posedge clk) disable iff (!armed) !(start_s0[0] && start_s0[1]))
  else $error("tbs_livecorr: two capture starts in one cycle");

  one_end_a :
  assert property (@(posedge clk) disable iff (!armed) !(end_s0[0] && end_s0[1]))
  else $error("tbs_livecorr: two capture ends in one cycle");

  // Open scrambled capture
  // A chip that starts a capture of either kind while a scrambled capture is open abandons the
  // open one, which was cut off by an abort or a run start.
  logic [1:0] periodic_start_s0;
  logic       in_capture_q;
  logic       in_capture_next;
  logic [1:0] in_capture_before;
  logic       abandon_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      periodic_start_s0 <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        periodic_start_s0[c] <= resampler_accumulator_valid[c]
            && resampler_accumulator_chip[c].capture_start;
      end
    end
  end

  always_comb begin
    in_capture_next = in_capture_q;
    abandon_s0 = 1'b0;
    for (int c = 0; c < 2; c++) begin
      in_capture_before[c] = in_capture_next;
      if (start_s0[c] || periodic_start_s0[c]) begin
        abandon_s0 |= in_capture_next;
        in_capture_next = start_s0[c];
      end
      if (end_s0[c]) begin
        in_capture_next = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_capture_q <= 1'b0;
    end else begin
      in_capture_q <= in_capture_next;
    end
  end

  one_kind_a :
  assert property (@(posedge clk) disable iff (!armed)
      !(|(resampler_livecorr_valid & resampler_accumulator_valid)))
  else $error("tbs_livecorr: a chip valid for both the live correlator and the accumulator");

  // An abandoned capture has no end, so it must not reach the bank in the cycle that abandons it
  abandon_no_end_a :
  assert property (@(posedge clk) disable iff (!armed) abandon_s0 |-> ##3 !capture_end_s3)
  else $error("tbs_livecorr: an abandoned capture ends in the result bank");

  chip_in_capture_a :
  assert property (@(posedge clk) disable iff (!armed)
      (valid_s0[0] && !start_s0[0] |-> in_capture_before[0])
      and (valid_s0[1] && !start_s0[1] |-> in_capture_before[1]))
  else $error("tbs_livecorr: chip outside a scrambled capture");

  // Start queue
  start_queued_a :
  assert property (@(posedge clk) disable iff (!armed) |start_s0 |-> head_valid && head_tag ==
      start_tag_s0)
  else $error("tbs_livecorr: capture start with no start queued, or with another tag");

  queue_room_a :
  assert property (@(posedge clk) disable iff (!armed)
      start_valid |-> queue_count < 3'(QUEUE_DEPTH))
  else $error("tbs_livecorr: start queue overflow");

  // Result bank and job
  logic job_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_taken_q <= 1'b0;
    end else if (livecorr_postcorr_job_valid && postcorr_livecorr_job_ready) begin
      job_taken_q <= 1'b1;
    end else if (postcorr_livecorr_release) begin
      job_taken_q <= 1'b0;
    end
  end

  job_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      livecorr_postcorr_job_valid && !postcorr_livecorr_job_ready
      |=> livecorr_postcorr_job_valid && $stable(
      livecorr_postcorr_job_tag
  ))
  else $error("tbs_livecorr: job offer withdrawn or changed before it was taken");

  one_job_a :
  assert property (@(posedge clk) disable iff (!armed)
      livecorr_postcorr_job_valid |-> !job_taken_q && bank_full)
  else $error("tbs_livecorr: a job offered while the bank is free or another job is open");

  read_in_job_a :
  assert property (@(posedge clk) disable iff (!armed) postcorr_livecorr_read_valid |-> job_taken_q)
  else $error("tbs_livecorr: bank read outside a taken job");

  release_in_job_a :
  assert property (@(posedge clk) disable iff (!armed) postcorr_livecorr_release |-> job_taken_q)
  else $error("tbs_livecorr: release without a taken job");

  read_latency_a :
  assert property (@(posedge clk) disable iff (!armed) livecorr_postcorr_read_valid == $past(
      postcorr_livecorr_read_valid
  ))
  else $error("tbs_livecorr: read data not one cycle after the request");

  read_known_a :
  assert property (@(posedge clk) disable iff (!armed) livecorr_postcorr_read_valid |-> !$isunknown(
      {livecorr_postcorr_read_ontime, livecorr_postcorr_read_midchip}
  ))
  else $error("tbs_livecorr: unknown taps read from the bank");

  // Job pending
  // Pending rises in the cycle after a last chip with a context is on the port, and it ends in the
  // cycle in which the job rises or the drop is reported, at most six cycles later.
  logic kept_end;

  always_comb begin
    kept_end = 1'b0;
    for (int c = 0; c < 2; c++) begin
      kept_end |= resampler_livecorr_valid[c] && resampler_accumulator_chip[c].capture_end
          && !resampler_accumulator_chip[c].no_context;
    end
  end

  pending_after_end_a :
  assert property (@(posedge clk) disable iff (!armed) kept_end |=> livecorr_postcorr_job_pending)
  else $error("tbs_livecorr: job pending not raised in the cycle after a capture's last chip");

  pending_cause_a :
  assert property (@(posedge clk) disable iff (!armed) $rose(
      livecorr_postcorr_job_pending
  ) |-> $past(
      kept_end
  ))
  else $error("tbs_livecorr: job pending raised with no last chip of a kept capture");

  pending_one_end_a :
  assert property (@(posedge clk) disable iff (!armed) kept_end |-> !livecorr_postcorr_job_pending)
  else $error("tbs_livecorr: a capture ended while the job of the one before was still pending");

  pending_before_job_a :
  assert property (@(posedge clk) disable iff (!armed) $rose(
      livecorr_postcorr_job_valid
  ) |-> $past(
      livecorr_postcorr_job_pending
  ) && !livecorr_postcorr_job_pending)
  else $error("tbs_livecorr: job offered without pending before it, or pending kept with it");

  pending_fall_a :
  assert property (@(posedge clk) disable iff (!armed) $fell(
      livecorr_postcorr_job_pending
  ) |-> $rose(
      livecorr_postcorr_job_valid
  ) || dropped_valid)
  else $error("tbs_livecorr: job pending withdrawn with neither a job nor a drop");

  pending_bound_a :
  assert property (@(posedge clk) disable iff (!armed) $rose(
      livecorr_postcorr_job_pending
  ) |-> ##[1:6] !livecorr_postcorr_job_pending)
  else $error("tbs_livecorr: job pending held for more than six cycles");

  // Only an end raises a job or a drop, so an abandoned capture raises neither
  job_from_end_a :
  assert property (@(posedge clk) disable iff (!armed) $rose(
      livecorr_postcorr_job_valid
  ) |-> $past(
      kept_end, 7
  ))
  else $error("tbs_livecorr: job offered that no capture end asked for seven cycles before");

  drop_from_end_a :
  assert property (@(posedge clk) disable iff (!armed) dropped_valid |-> $past(kept_end, 5))
  else $error("tbs_livecorr: drop reported that no capture end asked for five cycles before");

  drop_when_full_a :
  assert property (@(posedge clk) disable iff (!armed) dropped_valid |-> $past(
      capture_end_s3 && bank_full
  ))
  else $error("tbs_livecorr: capture dropped with the bank free");

  // Outputs
  quiet_in_reset_a :
  assert property (@(posedge clk)
      reset_seen && !rst_n |-> !livecorr_postcorr_job_pending && !livecorr_postcorr_job_valid
      && !livecorr_postcorr_read_valid
      && !livecorr_keystream_start && (livecorr_keystream_take == '0)
      && !dropped_valid)
  else $error("tbs_livecorr: a port is active during reset");

  control_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {
        livecorr_postcorr_job_pending,
        livecorr_postcorr_job_valid,
        livecorr_postcorr_read_valid,
        livecorr_keystream_start,
        livecorr_keystream_take,
        dropped_valid
      }
  ))
  else $error("tbs_livecorr: unknown control output");

endmodule
