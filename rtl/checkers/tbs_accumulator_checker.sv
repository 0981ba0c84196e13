// Assertions for tbs_accumulator: chip stream, job and read handshakes, ownership, per-bin order
//
// The ownership and order properties are the ones the formal proof of the accumulator checks,
// here as concurrent assertions over the full-size unit.
module tbs_accumulator_checker
  import tbs_pkg::*;
#(
    parameter  int unsigned PAIRS  = 512,
    localparam int unsigned WORD_W = (PAIRS > 1) ? $clog2(PAIRS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input capture_cfg_t [CONTEXTS-1:0] control_ctx_cfg,
    input logic             resampler_accumulator_valid_0,
    input logic             resampler_accumulator_valid_1,
    input logic             chip_1_capture_start,
    input logic             accumulator_control_ready,
    input logic             accumulator_control_clean,
    input logic             accumulator_control_correlating,
    input logic             accumulator_control_dropped_valid,
    input logic             accumulator_postcorr_job_valid,
    input logic             postcorr_accumulator_job_ready,
    input logic             accumulator_postcorr_job_buffer,
    input logic [TAG_W-1:0] accumulator_postcorr_job_tag,
    input logic             accumulator_postcorr_job_clear_only,
    input logic             postcorr_accumulator_read_valid,
    input logic             postcorr_accumulator_read_buffer,
    input logic             accumulator_postcorr_read_valid,
    input bin_t [      1:0] accumulator_postcorr_read_ontime,
    input bin_t [      1:0] accumulator_postcorr_read_midchip,
    input logic             postcorr_accumulator_release_valid,
    input logic             postcorr_accumulator_release_buffer,

    // Chips in s0
    input chip_t [1:0] chip_s0,
    input logic  [1:0] chip_wrap_s0,
    input logic  [1:0] chip_accept_s0,
    input logic  [1:0] chip_buffer_s0,

    // Ownership state
    input logic [BUFFERS-1:0] buffer_correlate,
    input logic [BUFFERS-1:0] buffer_job_pending,
    input logic [BUFFERS-1:0] buffer_clean,
    input logic               job_head,
    input logic [BUFFERS-1:0][TAG_W-1:0] job_tag,
    input logic [BUFFERS-1:0] job_clear_only,
    input logic [BUFFERS-1:0][WORD_W-1:0] wrap_pair,
    input logic               abort_handover_valid,
    input logic               abort_handover_buffer,
    input logic               accepted,
    input logic               accepted_buffer,
    input logic [BUFFERS-1:0] released,
    input logic               clear_done_q,
    input logic [        1:0] drop_event,
    input logic               drop_held,

    // Accumulation pipeline, s1 to s3 of each RAM lane and s1 to s2 of the wrap lane
    input logic [1:0]             rmw_bank_read_valid,
    input logic [1:0]             rmw_bank_read_buffer,
    input logic [1:0][WORD_W-1:0] rmw_bank_read_word,
    input logic [1:0]             rmw_valid_s2,
    input logic [1:0]             rmw_buffer_s2,
    input logic [1:0][WORD_W-1:0] rmw_word_s2,
    input logic [1:0]             rmw_bank_write_valid,
    input logic [1:0]             rmw_bank_write_buffer,
    input logic [1:0][WORD_W-1:0] rmw_bank_write_word,
    input logic                   rmw_wrap_valid_s1,
    input logic                   rmw_wrap_buffer_s1,
    input logic                   rmw_wrap_valid,
    input logic                   rmw_wrap_buffer,

    // Read port
    input logic              read_valid_s1,
    input logic              read_buffer_s1,
    input logic [WORD_W-1:0] read_pair_s1,
    input logic              read_clear_s1,
    input logic              read_wrap_hit_s1,

    // Read request copies of the banks, by buffer, lane and half (on-time 0, mid-chip 1)
    input logic [BUFFERS-1:0][1:0][1:0]             bank_read_enable_s1,
    input logic [BUFFERS-1:0][1:0][1:0][WORD_W-1:0] bank_read_addr_s1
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

  // Buffers the post-correlator holds, for how many cycles (up to three), and the cycle after a
  // release
  logic [BUFFERS-1:0]      held_q;
  logic [BUFFERS-1:0][1:0] held_age_q;
  logic [BUFFERS-1:0]      released_q;
  logic [BUFFERS-1:0]      accepting;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_held
    assign accepting[b] = accumulator_postcorr_job_valid && postcorr_accumulator_job_ready
        && (accumulator_postcorr_job_buffer == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[b]     <= 1'b0;
        held_age_q[b] <= '0;
        released_q[b] <= 1'b0;
      end else begin
        released_q[b] <= postcorr_accumulator_release_valid
            && (postcorr_accumulator_release_buffer == 1'(b));
        if (accepting[b]) begin
          held_q[b]     <= 1'b1;
          held_age_q[b] <= 2'd1;
        end else if (postcorr_accumulator_release_valid
                     && (postcorr_accumulator_release_buffer == 1'(b))) begin
          held_q[b]     <= 1'b0;
          held_age_q[b] <= '0;
        end else if (held_q[b] && (held_age_q[b] != 2'd3)) begin
          held_age_q[b] <= held_age_q[b] + 2'd1;
        end
      end
    end
  end

  // Accumulation in flight, per buffer and per word
  logic [BUFFERS-1:0] wrap_busy;
  logic [BUFFERS-1:0] buffer_busy;
  logic [        1:0] read_word_busy;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_busy
    logic [1:0] lane_busy;
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign lane_busy[lane] = (rmw_bank_read_valid[lane] && (rmw_bank_read_buffer[lane] == 1'(b)))
          || (rmw_valid_s2[lane] && (rmw_buffer_s2[lane] == 1'(b)))
          || (rmw_bank_write_valid[lane] && (rmw_bank_write_buffer[lane] == 1'(b)));
    end
    assign wrap_busy[b] = (rmw_wrap_valid_s1 && (rmw_wrap_buffer_s1 == 1'(b)))
        || (rmw_wrap_valid && (rmw_wrap_buffer == 1'(b)));
    assign buffer_busy[b] = (|lane_busy) || wrap_busy[b];
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_word_busy
    assign read_word_busy[lane] = (rmw_bank_read_valid[lane]
        && (rmw_bank_read_buffer[lane] == read_buffer_s1)
        && (rmw_bank_read_word[lane] == read_pair_s1))
        || (rmw_valid_s2[lane] && (rmw_buffer_s2[lane] == read_buffer_s1)
            && (rmw_word_s2[lane] == read_pair_s1))
        || (rmw_bank_write_valid[lane] && (rmw_bank_write_buffer[lane] == read_buffer_s1)
            && (rmw_bank_write_word[lane] == read_pair_s1));
  end

  // Words the accumulator reached since the post-correlator last took the buffer
  logic [  PAIRS-1:0] touched_q      [BUFFERS];
  logic [BUFFERS-1:0] wrap_touched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q      <= '{default: '0};
      wrap_touched_q <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (accepting[b]) begin
          touched_q[b]      <= '0;
          wrap_touched_q[b] <= 1'b0;
        end else begin
          for (int lane = 0; lane < 2; lane++) begin
            if (rmw_bank_read_valid[lane] && (rmw_bank_read_buffer[lane] == 1'(b))) begin
              touched_q[b][rmw_bank_read_word[lane]] <= 1'b1;
            end
          end
          if (rmw_wrap_valid_s1 && (rmw_wrap_buffer_s1 == 1'(b))) begin
            wrap_touched_q[b] <= 1'b1;
          end
        end
      end
    end
  end

  // Chip stream
  // Chip 1 comes alone only as the first chip of a capture whose chip 0 neighbour belongs to a
  // scrambled capture, which the live correlator takes
  chip_pair_ordered_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_accumulator_valid_1 && !resampler_accumulator_valid_0 |-> chip_1_capture_start)
  else $error("tbs_accumulator: chip 1 valid without chip 0 and not starting a capture");

  accepted_chips_apart_a :
  assert property (@(posedge clk) disable iff (!armed)
      (&chip_accept_s0) && (chip_s0[0].ontime != '0 || chip_s0[0].midchip != '0)
      && (chip_s0[1].ontime != '0 || chip_s0[1].midchip != '0)
      |-> (chip_wrap_s0[0] != chip_wrap_s0[1])
          || (!chip_wrap_s0[0] && (chip_s0[0].bin[0] != chip_s0[1].bin[0])))
  else
    $error(
        "tbs_accumulator: two chips of one cycle on one bank (bins %0d and %0d)",
        chip_s0[0].bin,
        chip_s0[1].bin
    );

  // Post-correlator side of the protocol
  // The first read of a job comes at least two cycles after the job was taken, and no read of a
  // buffer comes in the cycle of its release.
  read_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_accumulator_read_valid
      |-> held_q[postcorr_accumulator_read_buffer]
          && (held_age_q[postcorr_accumulator_read_buffer] >= 2'd2))
  else
    $error(
        "tbs_accumulator: read of buffer %0d, which the post-correlator has not held for two cycles",
        postcorr_accumulator_read_buffer
    );

  no_read_at_release_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_accumulator_release_valid && postcorr_accumulator_read_valid
      |-> (postcorr_accumulator_read_buffer != postcorr_accumulator_release_buffer))
  else
    $error(
        "tbs_accumulator: read of buffer %0d in the cycle of its release",
        postcorr_accumulator_read_buffer
    );

  release_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_accumulator_release_valid |-> held_q[postcorr_accumulator_release_buffer])
  else
    $error(
        "tbs_accumulator: release of buffer %0d, which the post-correlator does not hold",
        postcorr_accumulator_release_buffer
    );

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer

    // Exactly one owner: CORRELATE means queued for or held by the post-correlator
    one_owner_a :
    assert property (@(posedge clk) disable iff (!armed)
        buffer_correlate[b] == (buffer_job_pending[b] || held_q[b])
        && !(buffer_job_pending[b] && held_q[b]))
    else $error("tbs_accumulator: buffer %0d state disagrees with the job handshakes", b);

    // Clean means idle and owned by the accumulator, or being released in this cycle
    clean_idle_a :
    assert property (@(posedge clk) disable iff (!armed)
        buffer_clean[b]
        |-> (!buffer_correlate[b] || released[b]) && !(accepted && (accepted_buffer == 1'(b))))
    else $error("tbs_accumulator: buffer %0d reported clean while busy", b);

    released_means_release_a :
    assert property (@(posedge clk) disable iff (!armed)
        released[b] |-> postcorr_accumulator_release_valid && held_q[b]
                        && (postcorr_accumulator_release_buffer == 1'(b)))
    else $error("tbs_accumulator: buffer %0d released without a release", b);

    // Only the last operations of a capture are still in flight when the post-correlator takes
    // its buffer, and they have all landed two cycles later
    accumulator_stays_out_a :
    assert property (@(posedge clk) disable iff (!armed)
        buffer_busy[b] |-> !held_q[b] || (held_age_q[b] < 2'd3))
    else
      $error("tbs_accumulator: accumulation on buffer %0d while the post-correlator holds it", b);

    // Bank ports never shared
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      bank_read_single_a :
      assert property (@(posedge clk) disable iff (!armed)
          rmw_bank_read_valid[lane] && (rmw_bank_read_buffer[lane] == 1'(b))
          |-> !(read_valid_s1 && (read_buffer_s1 == 1'(b))))
      else
        $error("tbs_accumulator: accumulation read meets a post-correlator read on buffer %0d", b);

      bank_write_single_a :
      assert property (@(posedge clk) disable iff (!armed)
          rmw_bank_write_valid[lane] && (rmw_bank_write_buffer[lane] == 1'(b))
          |-> clear_done_q && !(read_valid_s1 && read_clear_s1 && (read_buffer_s1 == 1'(b))))
      else $error("tbs_accumulator: accumulation write meets a clear on buffer %0d", b);
    end

    wrap_single_a :
    assert property (@(posedge clk) disable iff (!armed)
        rmw_wrap_valid && (rmw_wrap_buffer == 1'(b))
        |-> !(read_valid_s1 && read_clear_s1 && (read_buffer_s1 == 1'(b)) && read_wrap_hit_s1))
    else $error("tbs_accumulator: wrap register of buffer %0d accumulated while cleared", b);

    // Words reached since the last take belong to the next capture
    touched_after_release_a :
    assert property (@(posedge clk) disable iff (!armed)
        (!((|touched_q[b]) || wrap_touched_q[b]) || !held_q[b])
        && (!released_q[b] || (!(|touched_q[b]) && !wrap_touched_q[b])))
    else $error("tbs_accumulator: buffer %0d reached by accumulation while held", b);
  end

  // The capture being accumulated owns its buffer, which may be released in the cycle its
  // first chip arrives
  accumulating_owns_a :
  assert property (@(posedge clk) disable iff (!armed)
      (!accepted || !buffer_correlate[accepted_buffer])
      && (!chip_accept_s0[0] || !buffer_correlate[chip_buffer_s0[0]] || released[chip_buffer_s0[0]])
      && (!chip_accept_s0[1] || !buffer_correlate[chip_buffer_s0[1]] || released[chip_buffer_s0[1]]))
  else $error("tbs_accumulator: chip accumulated into a buffer in CORRELATE");

  // Jobs: offered from the cycle after the hand-over, held until taken, in hand-over order
  job_offered_when_queued_a :
  assert property (@(posedge clk) disable iff (!armed)
      accumulator_postcorr_job_valid == buffer_job_pending[job_head])
  else $error("tbs_accumulator: job offer disagrees with the job queue");

  job_held_until_taken_a :
  assert property (@(posedge clk) disable iff (!armed)
      accumulator_postcorr_job_valid && !postcorr_accumulator_job_ready
      |=> accumulator_postcorr_job_valid
          && $stable(
      {accumulator_postcorr_job_buffer, accumulator_postcorr_job_tag,
                      accumulator_postcorr_job_clear_only}
  ))
  else $error("tbs_accumulator: job withdrawn or changed before it was taken");

  job_order_a :
  assert property (@(posedge clk) disable iff (!armed)
      (|buffer_job_pending) |-> buffer_job_pending[job_head])
  else $error("tbs_accumulator: job queue head on a buffer with no job");

  // Clear-only jobs
  // The post-correlator looks a clear-only job's N up in the context of its tag in the cycle after
  // the take, although the abort has already freed that context. We check that the context still
  // holds the aborted capture's N, as the buffer's last pair gives it, from the hand-over until
  // that lookup.
  logic [BUFFERS-1:0] clear_lookup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_lookup_q <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        clear_lookup_q[b] <= accepting[b] && accumulator_postcorr_job_clear_only;
      end
    end
  end

  abort_job_offered_a :
  assert property (@(posedge clk) disable iff (!armed)
      abort_handover_valid
      |=> buffer_job_pending[$past(abort_handover_buffer)]
          && job_clear_only[$past(abort_handover_buffer)]
          && ((job_head == $past(abort_handover_buffer))
              || buffer_job_pending[!$past(abort_handover_buffer)]))
  else $error("tbs_accumulator: aborted capture's clear-only job not on offer in the next cycle");

  for (genvar b = 0; b < BUFFERS; b++) begin : g_clear_only

    logic [CODE_LEN_W-1:0] context_length;

    assign context_length = control_ctx_cfg[job_tag[b]].code_length;

    clear_only_length_kept_a :
    assert property (@(posedge clk) disable iff (!armed)
        (buffer_job_pending[b] && job_clear_only[b]) || clear_lookup_q[b]
        |-> WORD_W'((context_length - CODE_LEN_W'(1)) >> 1) == wrap_pair[b])
    else
      $error(
          "tbs_accumulator: context %0d of buffer %0d's clear-only job changed N before the lookup",
          job_tag[b],
          b
      );

  end

  // Every bank's own read request, registered from s0, is the request of s1
  for (genvar b = 0; b < BUFFERS; b++) begin : g_copy_buffer
    for (genvar lane = 0; lane < 2; lane++) begin : g_copy_lane
      for (genvar half = 0; half < 2; half++) begin : g_copy_half

        logic rmw_read;
        logic read_here;

        assign rmw_read  = rmw_bank_read_valid[lane] && (rmw_bank_read_buffer[lane] == 1'(b));
        assign read_here = read_valid_s1 && (read_buffer_s1 == 1'(b));

        bank_read_copy_a :
        assert property (@(posedge clk) disable iff (!armed)
            (bank_read_enable_s1[b][lane][half] == (rmw_read || read_here))
            && (!rmw_read || (bank_read_addr_s1[b][lane][half] == rmw_bank_read_word[lane]))
            && (!read_here || (bank_read_addr_s1[b][lane][half] == read_pair_s1)))
        else
          $error(
              "tbs_accumulator: read request copy of buffer %0d lane %0d half %0d disagrees",
              b,
              lane,
              half
          );

      end
    end
  end

  // Per-bin order: the post-correlator reads after the last accumulation write has landed.
  // Every write of the buffer has landed by then, which is stronger than the per-bin order.
  read_after_last_write_a :
  assert property (@(posedge clk) disable iff (!armed)
      read_valid_s1
      |-> held_q[read_buffer_s1] && !(|read_word_busy) && !buffer_busy[read_buffer_s1]
          && !(read_wrap_hit_s1 && wrap_busy[read_buffer_s1]))
  else
    $error(
        "tbs_accumulator: buffer %0d pair %0d read before its last write landed",
        read_buffer_s1,
        read_pair_s1
    );

  // Per-bin order: the next capture reaches a bin only after its clear
  first_write_after_clear_a :
  assert property (@(posedge clk) disable iff (!armed)
      read_valid_s1 && read_clear_s1
      |-> !touched_q[read_buffer_s1][read_pair_s1]
          && !(rmw_bank_read_valid[0] && (rmw_bank_read_buffer[0] == read_buffer_s1)
               && (rmw_bank_read_word[0] == read_pair_s1))
          && !(rmw_bank_read_valid[1] && (rmw_bank_read_buffer[1] == read_buffer_s1)
               && (rmw_bank_read_word[1] == read_pair_s1))
          && !(read_wrap_hit_s1 && (wrap_touched_q[read_buffer_s1] || wrap_busy[read_buffer_s1])))
  else
    $error(
        "tbs_accumulator: buffer %0d pair %0d cleared after the next capture reached it",
        read_buffer_s1,
        read_pair_s1
    );

  // Read port latency
  logic [ACC_READ_LATENCY-1:0] request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      request_q <= {request_q[ACC_READ_LATENCY-2:0], postcorr_accumulator_read_valid};
    end
  end

  read_latency_a :
  assert property (@(posedge clk) disable iff (!armed)
      accumulator_postcorr_read_valid == request_q[ACC_READ_LATENCY-1])
  else
    $error("tbs_accumulator: read data not exactly %0d cycles after the request", ACC_READ_LATENCY);

  read_data_known_a :
  assert property (@(posedge clk) disable iff (!armed)
      accumulator_postcorr_read_valid && accumulator_control_ready
      |-> !$isunknown(
      {accumulator_postcorr_read_ontime, accumulator_postcorr_read_midchip}
  ))
  else $error("tbs_accumulator: unknown read data");

  // Every drop is reported, the second of a cycle one cycle late
  drop_report_kept_a :
  assert property (@(posedge clk) disable iff (!armed) drop_held |-> !(&drop_event))
  else $error("tbs_accumulator: drop report lost, three drops in two cycles");

  // Status outputs
  outputs_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {
        accumulator_control_ready,
        accumulator_control_clean,
        accumulator_control_correlating,
        accumulator_control_dropped_valid,
        accumulator_postcorr_job_valid,
        accumulator_postcorr_read_valid
      }
  ))
  else $error("tbs_accumulator: unknown status or handshake output");

  ready_holds_a :
  assert property (@(posedge clk) disable iff (!armed)
      accumulator_control_ready |=> accumulator_control_ready)
  else $error("tbs_accumulator: ready fell without a reset");

  clean_matches_a :
  assert property (@(posedge clk) disable iff (!armed) accumulator_control_clean == (|buffer_clean))
  else $error("tbs_accumulator: clean output disagrees with the buffers");

  clean_needs_ready_a :
  assert property (@(posedge clk) disable iff (!armed)
      accumulator_control_clean |-> accumulator_control_ready)
  else $error("tbs_accumulator: clean buffer reported during the reset clear");

  correlating_matches_a :
  assert property (@(posedge clk) disable iff (!armed)
      accumulator_control_correlating == (|buffer_correlate))
  else $error("tbs_accumulator: correlating output disagrees with the buffers");

  // Checked from the first reset the checker has seen. A reset that is already low when the
  // simulation starts has had no falling edge, so the flops only take it at a clock edge.
  idle_in_reset_a :
  assert property (@(posedge clk)
      reset_seen && !rst_n |-> !accumulator_control_ready && !accumulator_postcorr_job_valid
                 && !accumulator_postcorr_read_valid && !accumulator_control_dropped_valid
                 && !accumulator_control_correlating && !accumulator_control_clean)
  else $error("tbs_accumulator: outputs active during reset");

endmodule
