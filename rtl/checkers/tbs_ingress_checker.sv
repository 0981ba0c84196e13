// Assertions for tbs_ingress: beat timing, chip range, statistics bounds
module tbs_ingress_checker
  import tbs_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        adc_valid,
    input sample_beat_t                ingress_derotator_beat,
    input ingress_stats_t              ingress_control_stats,
    input logic           [TIME_W-1:0] control_time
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

  localparam int unsigned LATENCY = 2;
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
      .UNIT   ("tbs_ingress")
  ) u_beat_checker (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(adc_valid),
      .beat    (ingress_derotator_beat)
  );

  stats_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(ingress_control_stats))
  else $error("tbs_ingress: unknown statistics");

  // Timestamps
  time_stamp_a :
  assert property (@(posedge clk) disable iff (!armed)
      settled && ingress_derotator_beat.valid
      |-> ingress_derotator_beat.time_stamp == $past(
      control_time, LATENCY
  ))
  else
    $error("tbs_ingress: beat time stamp is not control's time when its samples were at the port");

  // Clip count
  clip_count_a :
  assert property (@(posedge clk) disable iff (!armed)
      ingress_derotator_beat.valid |-> ingress_derotator_beat.clip_count <= CLIP_COUNT_W'(RAILS))
  else $error("tbs_ingress: clip count %0d above %0d", ingress_derotator_beat.clip_count, RAILS);

  // Statistics
  peak_bound_a :
  assert property (@(posedge clk) disable iff (!armed)
      ingress_control_stats.peak <= ADC_W'(1 << (ADC_W - 1)))
  else $error("tbs_ingress: peak %0d above 128", ingress_control_stats.peak);

  clip_total_monotonic_a :
  assert property (@(posedge clk) disable iff (!armed)
      up_cycles_q != 0 |-> ingress_control_stats.clip_total >= $past(
      ingress_control_stats.clip_total
  ))
  else $error("tbs_ingress: clip total went down");

endmodule
