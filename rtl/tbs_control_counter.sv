// Wide event counter in segments
//
// Only the lowest segment adds the step, and each upper segment steps to an increment kept ready
// in flops when a carry leaves the lowest segment and every segment between is all ones. So no
// carry chain is longer than one segment, and the count itself is exact in every cycle. The
// increment and all-ones flops of a segment are a cycle old just after it steps, which is safe
// because it can only step again after the lowest segment has wrapped once more.
module tbs_control_counter #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned STEP_W = 1,
    parameter int unsigned SEGMENT_W = 16
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [STEP_W-1:0] count_step,
    output logic [ WIDTH-1:0] count_value
);

  localparam int unsigned SEGMENTS = (WIDTH + SEGMENT_W - 1) / SEGMENT_W;
  localparam int unsigned TOP_LOW = SEGMENT_W * (SEGMENTS - 1);
  localparam logic [SEGMENT_W-1:STEP_W] LOW_TOP_ONES = '1;

  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:SEGMENT_W] increment_q;
  logic [SEGMENTS-1:1] full_q;
  logic [SEGMENT_W-1:0] low_sum;
  logic [STEP_W:0] low_part_sum;
  logic [SEGMENT_W-1:STEP_W] low_top;
  logic low_top_full_q;
  logic low_top_full_next;
  logic low_carry;
  logic [SEGMENTS-1:1] segment_step;

  // Carry out of the lowest segment
  // The segment carries when its bits above the step width are all ones and the step overflows
  // the bits below. We keep the first condition in a flop, worked out from the stored segment
  // and not from the sum, so the step only passes a small adder and one gate to the carry.
  assign low_sum = count_q[SEGMENT_W-1:0] + SEGMENT_W'(count_step);
  assign low_part_sum = (STEP_W + 1)'(count_q[STEP_W-1:0]) + (STEP_W + 1)'(count_step);
  assign low_top = count_q[SEGMENT_W-1:STEP_W];
  assign low_carry = low_top_full_q && low_part_sum[STEP_W];
  assign low_top_full_next = low_part_sum[STEP_W] ? (low_top == LOW_TOP_ONES - 1'b1) :
      (low_top == LOW_TOP_ONES);

  // Steps of the upper segments
  always_comb begin
    logic carry;
    carry = low_carry;
    for (int s = 1; s < SEGMENTS; s++) begin
      segment_step[s] = carry;
      carry = carry && full_q[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      for (int s = 1; s < SEGMENTS - 1; s++) begin
        increment_q[s*SEGMENT_W+:SEGMENT_W] <= SEGMENT_W'(1);
      end
      increment_q[WIDTH-1:TOP_LOW] <= (WIDTH - TOP_LOW)'(1);
      full_q <= '0;
      low_top_full_q <= 1'b0;
    end else begin
      low_top_full_q <= low_top_full_next;
      if (count_step != '0) begin
        count_q[SEGMENT_W-1:0] <= low_sum;
      end
      for (int s = 1; s < SEGMENTS - 1; s++) begin
        if (segment_step[s]) begin
          count_q[s*SEGMENT_W+:SEGMENT_W] <= increment_q[s*SEGMENT_W+:SEGMENT_W];
        end
        increment_q[s*SEGMENT_W+:SEGMENT_W] <= count_q[s*SEGMENT_W+:SEGMENT_W] + 1'b1;
        full_q[s] <= &count_q[s*SEGMENT_W+:SEGMENT_W];
      end
      if (segment_step[SEGMENTS-1]) begin
        count_q[WIDTH-1:TOP_LOW] <= increment_q[WIDTH-1:TOP_LOW];
      end
      increment_q[WIDTH-1:TOP_LOW] <= count_q[WIDTH-1:TOP_LOW] + 1'b1;
      full_q[SEGMENTS-1] <= &count_q[WIDTH-1:TOP_LOW];
    end
  end

  assign count_value = count_q;

endmodule
