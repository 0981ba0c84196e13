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

  localparam int unsigned LATENCY = 2;
  localparam int unsigned RAILS = 2 * SAMPLES_PER_CYCLE;

  logic       range_ok;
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

  always_comb begin
    range_ok = 1'b1;
    for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
      range_ok &= ingress_derotator_beat.sample[lane].i >= CHIP_W'(CHIP_MIN);
      range_ok &= ingress_derotator_beat.sample[lane].q >= CHIP_W'(CHIP_MIN);
    end
  end

  // Known outputs
  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ingress_derotator_beat.valid))
  else $error("tbs_ingress: unknown beat valid");

  payload_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_derotator_beat.valid |-> !$isunknown(
      ingress_derotator_beat
  ))
  else $error("tbs_ingress: unknown payload on a valid beat");

  stats_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ingress_control_stats))
  else $error("tbs_ingress: unknown statistics");

  // Fixed latency and timestamps
  latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> ingress_derotator_beat.valid == $past(
      adc_valid, LATENCY
  ))
  else $error("tbs_ingress: beat valid does not follow adc_valid by %0d cycles", LATENCY);

  time_stamp_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && ingress_derotator_beat.valid
      |-> ingress_derotator_beat.time_stamp == $past(
      control_time, LATENCY
  ))
  else
    $error("tbs_ingress: beat time stamp is not control's time when its samples were at the port");

  // Chip range and clip count
  chip_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_derotator_beat.valid |-> range_ok)
  else $error("tbs_ingress: chip sample at -512");

  clip_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_derotator_beat.valid |-> ingress_derotator_beat.clip_count <= CLIP_COUNT_W'(RAILS))
  else $error("tbs_ingress: clip count %0d above %0d", ingress_derotator_beat.clip_count, RAILS);

  // Statistics
  peak_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_control_stats.peak <= ADC_W'(1 << (ADC_W - 1)))
  else $error("tbs_ingress: peak %0d above 128", ingress_control_stats.peak);

  clip_total_monotonic_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_cycles_q != 0 |-> ingress_control_stats.clip_total >= $past(
      ingress_control_stats.clip_total
  ))
  else $error("tbs_ingress: clip total went down");

  // Reset
  idle_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !ingress_derotator_beat.valid
      && !ingress_derotator_beat.run_start)
  else $error("tbs_ingress: beat valid or run start during reset");

  // Run start is reset, so it is known on every beat, valid or not
  run_start_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      ingress_derotator_beat.run_start
  ))
  else $error("tbs_ingress: unknown run start");

endmodule
