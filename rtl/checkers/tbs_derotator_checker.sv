// Assertions for tbs_derotator: fixed latency, pass-through fields, chip range, clip counts
module tbs_derotator_checker
  import tbs_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            in_valid,
    input logic                            in_run_start,
    input logic         [      TIME_W-1:0] in_time_stamp,
    input logic         [CLIP_COUNT_W-1:0] in_clip_count,
    input logic         [            31:0] carrier_phase,
    input sample_beat_t                    derotator_resampler_beat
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

  localparam int unsigned LATENCY = 6;
  localparam int unsigned RAILS = 2 * SAMPLES_PER_CYCLE;

  logic [3:0] up_cycles_q;
  logic       settled;

  // Cycles since reset ended, so that a delayed comparison never reaches into reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_cycles_q <= '0;
    end else if (!settled) begin
      up_cycles_q <= up_cycles_q + 1'b1;
    end
  end

  assign settled = up_cycles_q >= 4'(LATENCY);

  // Known outputs, latency, chip range and reset
  tbs_beat_checker #(
      .LATENCY(LATENCY),
      .UNIT   ("tbs_derotator")
  ) u_beat_checker (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .beat    (derotator_resampler_beat)
  );

  // Fields that pass through
  pass_through_a :
  assert property (@(posedge clk) disable iff (!armed)
      settled && derotator_resampler_beat.valid
      |-> derotator_resampler_beat.time_stamp == $past(
      in_time_stamp, LATENCY
  ) && derotator_resampler_beat.run_start == $past(
      in_run_start, LATENCY
  ))
  else $error("tbs_derotator: time stamp or run start changed on the way through");

  // The derotator takes the run's start phase from a register
  start_phase_settled_a :
  assert property (@(posedge clk) disable iff (!armed) in_valid && in_run_start |-> $stable(
      carrier_phase
  ))
  else $error("tbs_derotator: carrier phase changed in the cycle before a run-start beat");

  clip_count_a :
  assert property (@(posedge clk) disable iff (!armed)
      settled && derotator_resampler_beat.valid
      |-> derotator_resampler_beat.clip_count >= $past(
      in_clip_count, LATENCY
  ) && derotator_resampler_beat.clip_count <= $past(
      in_clip_count, LATENCY
  ) + CLIP_COUNT_W'(RAILS))
  else $error("tbs_derotator: clip count did not grow by 0..%0d", RAILS);

endmodule
