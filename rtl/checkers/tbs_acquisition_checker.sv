// Assertions for tbs_acquisition: code stream, replica buffer, decision timing, lock and align
module tbs_acquisition_checker
  import tbs_pkg::*;
#(
    localparam int unsigned TAKE_W  = $clog2(CHIP_LANES + 1),
    localparam int unsigned COUNT_W = 7,
    localparam int unsigned SKIP_W  = 6
) (
    // Events and status come whole, and the checker reads only a few of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    control_acquisition_enable,
    input prompt_power_t                           tracking_acquisition_prompt,
    input logic                                    acquisition_codegen_restart,
    input logic             [          TAKE_W-1:0] acquisition_codegen_take,
    input logic                                    codegen_acquisition_valid,
    input acq_align_t                              acquisition_resampler_align,
    input logic                                    acquisition_control_lock,
    input acq_status_t                             acquisition_control_status,
    input logic             [                 1:0] replica_read,
    input logic             [         COUNT_W-1:0] replica_count,
    input logic                                    replica_skip,
    input logic             [          SKIP_W-1:0] replica_skip_chips,
    input logic                                    decision_pending,
    input logic                                    decide,
    input logic                                    first_dwell,
    input logic                                    detect_ready,
    input logic                                    thresholds_ready,
    input logic                                    noise_changed,
    input logic                                    bit_issue,
    input logic                                    product_valid,
    input logic             [                 1:0] product_tag,
    input logic                                    product_busy,
    input logic             [                 7:0] lock_count,
    input logic             [       ACQ_PHASE_W:0] period_half_chips,
    input period_decision_t                        acquisition_control_period,
    input logic                                    acquisition_tracking_verdict_valid,
    input logic                                    acquisition_tracking_verdict_miss,
    input logic             [RUN_PERIOD_LOW_W-1:0] acquisition_tracking_verdict_period,
    input logic                                    flush,
    input logic                                    lock_clear,
    input logic                                    lock,
    input logic                                    compare,
    input logic                                    miss,
    input logic                                    loss,
    input logic             [                 7:0] loss_count,
    input logic             [                 7:0] count,
    input logic                                    pattern,
    input logic             [          PERIOD_W:0] run_limit,
    input logic             [          PERIOD_W:0] miss_run_next,
    input logic                                    line_last_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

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

  // Tag of B * Z in the threshold multiplier
  localparam logic [1:0] PRODUCT_BIT = 2'd1;

  logic [ACQ_PHASE_W:0] locked_phase;

  assign locked_phase = (ACQ_PHASE_W + 1)'(acquisition_control_status.phase);

  // Code stream handshake
  assert property (@(posedge clk) disable iff (!armed)
      (acquisition_codegen_take != '0) |-> codegen_acquisition_valid)
  else $error("tbs_acquisition: chips taken while the code stream is not valid");

  assert property (@(posedge clk) disable iff (!armed)
      acquisition_codegen_restart |-> (acquisition_codegen_take == '0))
  else $error("tbs_acquisition: chips taken in a restart cycle");

  // Replica buffer
  assert property (@(posedge clk) disable iff (!armed) COUNT_W'(replica_read) <= replica_count)
  else $error("tbs_acquisition: replica buffer ran dry");

  assert property (@(posedge clk) disable iff (!armed)
      replica_skip |-> (COUNT_W'(replica_skip_chips) + COUNT_W'(replica_read) <= replica_count))
  else $error("tbs_acquisition: replica buffer holds too few chips for the gap");

  // A dwell's chips must not be read before the previous dwell's gap advance is known
  assert property (@(posedge clk) disable iff (!armed) decision_pending |-> (replica_read == '0))
  else $error("tbs_acquisition: next dwell started before the decision");

  assert property (@(posedge clk) disable iff (!armed) (decide && !first_dwell) |-> detect_ready)
  else $error("tbs_acquisition: decision with a stale detect threshold");

  // Threshold multiplier
  // Z moves at most once a dwell, so its three products never meet in the multiplier
  assert property (@(posedge clk) disable iff (!armed) noise_changed |-> !product_busy)
  else $error("tbs_acquisition: Z moved while its threshold products were in flight");

  assert property (@(posedge clk) disable iff (!armed)
      bit_issue |-> !(product_valid && (product_tag == PRODUCT_BIT)))
  else $error("tbs_acquisition: two threshold products issued in one cycle");

  // Lock, alignment and state
  assert property (@(posedge clk) disable iff (!armed) acquisition_control_lock |-> $past(
      control_acquisition_enable
  ))
  else $error("tbs_acquisition: lock while disabled");

  assert property (@(posedge clk) disable iff (!armed)
      acquisition_resampler_align.valid |-> (acquisition_control_lock
          && !$past(
      acquisition_control_lock
  )))
  else $error("tbs_acquisition: alignment away from the rise of lock");

  assert property (@(posedge clk) disable iff (!armed) $rose(
      acquisition_control_lock
  ) |-> acquisition_resampler_align.valid)
  else $error("tbs_acquisition: lock rose without an alignment");

  assert property (@(posedge clk) disable iff (!armed)
      acquisition_resampler_align.valid |=> !acquisition_resampler_align.valid)
  else $error("tbs_acquisition: alignment longer than one cycle");

  assert property (@(posedge clk) disable iff (!armed)
      acquisition_control_lock |-> (acquisition_control_status.state == ACQ_LOCKED))
  else $error("tbs_acquisition: lock outside the locked state");

  // Software reads lock, its phase and the locked state as one event
  assert property (@(posedge clk) disable iff (!armed)
      (acquisition_control_status.state == ACQ_LOCKED) |-> acquisition_control_lock)
  else $error("tbs_acquisition: locked state shown before lock and its phase");

  assert property (@(posedge clk) disable iff (!armed) !$stable(
      acquisition_control_status.phase
  ) |-> $rose(
      acquisition_control_lock
  ) || (acquisition_control_status.phase == '0))
  else $error("tbs_acquisition: phase moved outside the rise of lock");

  assert property (@(posedge clk) disable iff (!armed)
      (acquisition_control_status.state != ACQ_IDLE) |-> $past(
      control_acquisition_enable
  ))
  else $error("tbs_acquisition: searching while disabled");

  assert property (@(posedge clk) disable iff (!armed)
      (acquisition_control_status.state == ACQ_VERIFY)
          |-> (acquisition_control_status.run_count < lock_count))
  else $error("tbs_acquisition: verification past the lock count");

  assert property (@(posedge clk) disable iff (!armed)
      acquisition_control_lock |-> (locked_phase < period_half_chips))
  else $error("tbs_acquisition: acquired phase beyond one code period");

  // Prompts
  // Lock waits for the bit threshold and Z stands still in lock, so a prompt never waits
  assert property (@(posedge clk) disable iff (!armed) acquisition_control_lock |-> thresholds_ready)
  else $error("tbs_acquisition: lock without a bit threshold");

  assert property (@(posedge clk) disable iff (!armed)
      acquisition_control_lock |-> !(noise_changed || product_busy))
  else $error("tbs_acquisition: Z moved in lock");

  // Status
  assert property (@(posedge clk) disable iff (!armed)
      (acquisition_control_status.state inside {ACQ_IDLE, ACQ_SEARCH})
          |-> (acquisition_control_status.run_count == '0))
  else $error("tbs_acquisition: run count outside verification and lock");

  // Period decisions
  // Every prompt of a period in a capture, taken in lock, leaves as a decision with its tag a
  // fixed 11 cycles later unless the lock falls or the unit is flushed in between. Control's
  // proof that a decision beats the record copy counts on this latency.
  localparam int unsigned DECISION_LATENCY = 11;

  logic [DECISION_LATENCY-1:0] prompt_taken_q;
  logic [DECISION_LATENCY-1:0] prompt_seen_q;
  logic [DECISION_LATENCY-1:0] prompt_in_capture_q;
  logic [TAG_W-1:0] prompt_tag_q[DECISION_LATENCY];
  logic [RUN_PERIOD_LOW_W-1:0] prompt_period_q[DECISION_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_taken_q <= '0;
      prompt_seen_q  <= '0;
      prompt_in_capture_q <= '0;
      for (int stage = 0; stage < DECISION_LATENCY; stage++) begin
        prompt_tag_q[stage]    <= '0;
        prompt_period_q[stage] <= '0;
      end
    end else begin
      prompt_seen_q <= {prompt_seen_q[DECISION_LATENCY-2:0], tracking_acquisition_prompt.valid};
      prompt_period_q[0] <= tracking_acquisition_prompt.run_period_low;
      prompt_taken_q <= {
        prompt_taken_q[DECISION_LATENCY-2:0],
        tracking_acquisition_prompt.valid && acquisition_control_lock
      };
      prompt_in_capture_q <= {
        prompt_in_capture_q[DECISION_LATENCY-2:0], tracking_acquisition_prompt.capture.valid
      };
      prompt_tag_q[0] <= tracking_acquisition_prompt.capture.tag;
      for (int stage = 1; stage < DECISION_LATENCY; stage++) begin
        prompt_tag_q[stage]    <= prompt_tag_q[stage-1];
        prompt_period_q[stage] <= prompt_period_q[stage-1];
      end
    end
  end

  decision_from_prompt_a :
  assert property (@(posedge clk) disable iff (!armed)
      acquisition_control_period.valid |-> prompt_taken_q[DECISION_LATENCY-1] &&
      prompt_in_capture_q[DECISION_LATENCY-1] == acquisition_control_period.in_capture &&
      (!acquisition_control_period.in_capture ||
       prompt_tag_q[DECISION_LATENCY-1] == acquisition_control_period.tag) &&
      prompt_period_q[DECISION_LATENCY-1] == acquisition_control_period.run_period_low)
  else
    $error("tbs_acquisition: period decision with no prompt %0d cycles before", DECISION_LATENCY);

  decision_follows_prompt_a :
  assert property (@(posedge clk) disable iff (!armed)
      tracking_acquisition_prompt.valid && acquisition_control_lock ##1 (acquisition_control_lock && control_acquisition_enable)
          [* DECISION_LATENCY - 1] |=> acquisition_control_period.valid)
  else $error("tbs_acquisition: prompt in lock with no period decision");

  // Verdicts for the loops
  // Every prompt gets its verdict at the decision's latency, decided or not, and a verdict
  // miss is always a decided miss.
  verdict_from_prompt_a :
  assert property (@(posedge clk) disable iff (!armed)
      acquisition_tracking_verdict_valid |-> prompt_seen_q[DECISION_LATENCY-1] &&
      prompt_period_q[DECISION_LATENCY-1] == acquisition_tracking_verdict_period)
  else $error("tbs_acquisition: verdict with no prompt %0d cycles before", DECISION_LATENCY);

  verdict_follows_prompt_a :
  assert property (@(posedge clk) disable iff (!armed)
      tracking_acquisition_prompt.valid ##1 (control_acquisition_enable && !flush)
          [* DECISION_LATENCY - 1] |=> acquisition_tracking_verdict_valid)
  else $error("tbs_acquisition: prompt with no verdict");

  verdict_line_aligned_a :
  assert property (@(posedge clk) disable iff (!armed) compare |-> line_last_valid)
  else $error("tbs_acquisition: a decision without its place in the verdict line");

  // Miss runs under a pattern
  // A run of at most P_S + 1 misses neither moves the loss count nor loses lock, and a longer
  // one loses lock once it reaches the loss count.
  logic short_run_miss;
  logic long_run_miss;

  assign short_run_miss = pattern && lock && compare && !lock_clear && miss
      && miss_run_next <= run_limit;
  assign long_run_miss = pattern && lock && compare && !lock_clear && miss
      && miss_run_next > run_limit;

  short_run_no_loss_a :
  assert property (@(posedge clk) disable iff (!armed) short_run_miss |-> !loss)
  else $error("tbs_acquisition: lock lost within a run of P_S + 1 misses");

  short_run_count_a :
  assert property (@(posedge clk) disable iff (!armed) short_run_miss |=> flush || count == $past(
      count
  ))
  else $error("tbs_acquisition: the loss count moved within a run of P_S + 1 misses");

  long_run_loss_a :
  assert property (@(posedge clk) disable iff (!armed)
      long_run_miss && miss_run_next >= {{(PERIOD_W - 7) {1'b0}}, loss_count} |-> loss)
  else $error("tbs_acquisition: a run past P_S + 1 reached the loss count and kept lock");

endmodule
