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
    input logic                          clk,
    input logic                          rst_n,
    input logic                          control_acquisition_enable,
    input prompt_power_t                 tracking_acquisition_prompt,
    input logic                          acquisition_codegen_restart,
    input logic          [   TAKE_W-1:0] acquisition_codegen_take,
    input logic                          codegen_acquisition_valid,
    input acq_align_t                    acquisition_resampler_align,
    input logic                          acquisition_control_lock,
    input acq_status_t                   acquisition_control_status,
    input logic          [          1:0] replica_read,
    input logic          [  COUNT_W-1:0] replica_count,
    input logic                          replica_skip,
    input logic          [   SKIP_W-1:0] replica_skip_chips,
    input logic                          decision_pending,
    input logic                          decide,
    input logic                          first_dwell,
    input logic                          thresholds_ready,
    input logic          [          1:0] prompt_count,
    input logic          [          7:0] lock_count,
    input logic          [ACQ_PHASE_W:0] period_half_chips
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [ACQ_PHASE_W:0] locked_phase;

  assign locked_phase = (ACQ_PHASE_W + 1)'(acquisition_control_status.phase);

  // Code stream handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      (acquisition_codegen_take != '0) |-> codegen_acquisition_valid)
  else $error("tbs_acquisition: chips taken while the code stream is not valid");

  assert property (@(posedge clk) disable iff (!rst_n)
      acquisition_codegen_restart |-> (acquisition_codegen_take == '0))
  else $error("tbs_acquisition: chips taken in a restart cycle");

  // Replica buffer
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(replica_read) <= replica_count)
  else $error("tbs_acquisition: replica buffer ran dry");

  assert property (@(posedge clk) disable iff (!rst_n)
      replica_skip |-> (COUNT_W'(replica_skip_chips) + COUNT_W'(replica_read) <= replica_count))
  else $error("tbs_acquisition: replica buffer holds too few chips for the gap");

  // A dwell's chips must not be read before the previous dwell's gap advance is known
  assert property (@(posedge clk) disable iff (!rst_n) decision_pending |-> (replica_read == '0))
  else $error("tbs_acquisition: next dwell started before the decision");

  assert property (@(posedge clk) disable iff (!rst_n)
      (decide && !first_dwell) |-> thresholds_ready)
  else $error("tbs_acquisition: decision with a stale detect threshold");

  // Lock, alignment and state
  assert property (@(posedge clk) disable iff (!rst_n) acquisition_control_lock |-> $past(
      control_acquisition_enable
  ))
  else $error("tbs_acquisition: lock while disabled");

  assert property (@(posedge clk) disable iff (!rst_n)
      acquisition_resampler_align.valid |-> (acquisition_control_lock
          && !$past(
      acquisition_control_lock
  )))
  else $error("tbs_acquisition: alignment away from the rise of lock");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      acquisition_control_lock
  ) |-> acquisition_resampler_align.valid)
  else $error("tbs_acquisition: lock rose without an alignment");

  assert property (@(posedge clk) disable iff (!rst_n)
      acquisition_resampler_align.valid |=> !acquisition_resampler_align.valid)
  else $error("tbs_acquisition: alignment longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      acquisition_control_lock |-> (acquisition_control_status.state == ACQ_LOCKED))
  else $error("tbs_acquisition: lock outside the locked state");

  assert property (@(posedge clk) disable iff (!rst_n)
      (acquisition_control_status.state != ACQ_IDLE) |-> $past(
      control_acquisition_enable
  ))
  else $error("tbs_acquisition: searching while disabled");

  assert property (@(posedge clk) disable iff (!rst_n)
      (acquisition_control_status.state == ACQ_VERIFY)
          |-> (acquisition_control_status.run_count < lock_count))
  else $error("tbs_acquisition: verification past the lock count");

  assert property (@(posedge clk) disable iff (!rst_n)
      acquisition_control_lock |-> (locked_phase < period_half_chips))
  else $error("tbs_acquisition: acquired phase beyond one code period");

  // Prompt queue
  assert property (@(posedge clk) disable iff (!rst_n)
      (tracking_acquisition_prompt.valid && acquisition_control_lock) |-> (prompt_count < 2'd2))
  else $error("tbs_acquisition: prompt queue overflow");

endmodule
