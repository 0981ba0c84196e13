// Assertions for tbs_control_counter
module tbs_control_counter_checker #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned STEP_W = 1,
    parameter int unsigned SEGMENT_W = 16,
    parameter int unsigned SEGMENTS = (WIDTH + SEGMENT_W - 1) / SEGMENT_W
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [       STEP_W-1:0] count_step,
    input logic [        WIDTH-1:0] count_value,
    input logic [WIDTH-1:SEGMENT_W] increment,
    input logic                     low_top_full,
    input logic [     SEGMENTS-1:1] full,
    input logic [     SEGMENTS-1:1] segment_step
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

  // Cleared by reset
  count_reset_a :
  assert property (@(posedge clk) reset_seen && !rst_n |-> count_value == '0)
  else $error("tbs_control_counter: count not cleared by reset");

  // The split count against a plain count
  // Every cycle out of reset adds exactly the step of the cycle before, modulo 2^WIDTH, so the
  // count never lags its events and a read or a latch of it in any cycle is the true count.
  count_exact_a :
  assert property (@(posedge clk) disable iff (!armed) $past(
      rst_n
  ) |-> count_value == $past(
      count_value
  ) + WIDTH'($past(
      count_step
  )))
  else $error("tbs_control_counter: count differs from the sum of its steps");

  // The lowest segment's flag is exact in every cycle
  low_top_full_a :
  assert property (@(posedge clk) disable iff (!armed)
      low_top_full == &count_value[SEGMENT_W-1:STEP_W])
  else $error("tbs_control_counter: all-ones flag of the lowest segment is wrong");

  // The flops a segment steps from are up to date whenever it steps
  // They follow their segment a cycle late. This holds because a segment that has just stepped
  // can only step again after the lowest segment has wrapped once more.
  for (genvar s = 1; s < SEGMENTS; s++) begin : g_segment
    localparam int unsigned LOW = SEGMENT_W * s;
    localparam int unsigned PART_W = (s == SEGMENTS - 1) ? WIDTH - LOW : SEGMENT_W;

    increment_ready_a :
    assert property (@(posedge clk) disable iff (!armed)
        segment_step[s] |-> increment[LOW+:PART_W] == PART_W'(count_value[LOW+:PART_W] + 1'b1))
    else $error("tbs_control_counter: segment %0d stepped from a stale increment", s);

    full_ready_a :
    assert property (@(posedge clk) disable iff (!armed)
        segment_step[s] |-> full[s] == &count_value[LOW+:PART_W])
    else $error("tbs_control_counter: segment %0d carried on a stale all-ones flag", s);
  end

endmodule
