// Assertions on a sample-beat stage: fixed latency, known outputs, chip range, reset
module tbs_beat_checker
  import tbs_pkg::*;
#(
    parameter int unsigned LATENCY = 1,
    parameter string UNIT = "tbs_beat"
) (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input sample_beat_t beat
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
      range_ok &= beat.sample[lane].i >= CHIP_W'(CHIP_MIN);
      range_ok &= beat.sample[lane].q >= CHIP_W'(CHIP_MIN);
    end
  end

  // Known outputs
  valid_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(beat.valid))
  else $error("%s: unknown beat valid", UNIT);

  payload_known_a :
  assert property (@(posedge clk) disable iff (!armed) beat.valid |-> !$isunknown(beat))
  else $error("%s: unknown payload on a valid beat", UNIT);

  // Run start is reset, so it is known on every beat, valid or not
  run_start_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(beat.run_start))
  else $error("%s: unknown run start", UNIT);

  // Fixed latency
  latency_a :
  assert property (@(posedge clk) disable iff (!armed) settled |-> beat.valid == $past(
      in_valid, LATENCY
  ))
  else $error("%s: beat valid does not follow its input by %0d cycles", UNIT, LATENCY);

  // Chip range
  chip_range_a :
  assert property (@(posedge clk) disable iff (!armed) beat.valid |-> range_ok)
  else $error("%s: chip sample at -512", UNIT);

  // Reset
  // Checked from the first reset the checker has seen. A reset that is already low when the
  // simulation starts has had no falling edge, so the flops only take it at a clock edge.
  idle_in_reset_a :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !beat.valid && !beat.run_start)
  else $error("%s: beat valid or run start during reset", UNIT);

endmodule
