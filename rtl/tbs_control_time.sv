// Timestamp counter and trigger input
//
// The 64-bit time counts 128 a cycle, so we keep a 57-bit cycle count in the segmented counter,
// whose value is exact in every cycle. The trigger pin passes the two-flop synchronizer and an
// edge detector, and its timestamp is taken back by those two cycles, so it names the cycle in
// which the edge reached the pin.
module tbs_control_time
  import tbs_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              trigger_in,
    output logic [TIME_W-1:0] control_time,
    output logic              time_trigger_edge,
    output logic [TIME_W-1:0] time_trigger_time
);

  localparam int unsigned COUNT_SHIFT = $clog2(TIME_COUNTS_PER_CYCLE);
  localparam int unsigned CYCLE_W = TIME_W - COUNT_SHIFT;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = CYCLE_W - LOW_W;
  localparam logic [LOW_W-1:0] LOW_LAST = '1;
  localparam int unsigned SYNC_DELAY = 2;

  logic [CYCLE_W-1:0] cycle_count;
  logic [LOW_W-1:0] cycle_low;
  logic [HIGH_W-1:0] cycle_high;

  logic trigger_sync;
  logic trigger_prev_q;
  logic [LOW_W-1:0] pin_low;
  logic [HIGH_W-1:0] pin_high;
  logic pin_borrow_q;
  logic [HIGH_W-1:0] high_before_q;
  logic [CYCLE_W-1:0] trigger_cycle_q;

  // Cycle counter
  tbs_control_counter #(
      .WIDTH(CYCLE_W)
  ) u_cycles (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_step (1'b1),
      .count_value(cycle_count)
  );

  assign cycle_low = cycle_count[LOW_W-1:0];
  assign cycle_high = cycle_count[CYCLE_W-1:LOW_W];
  assign control_time = {cycle_count, COUNT_SHIFT'(0)};

  // Trigger synchronizer and edge detect
  // The synchronizer and the edge flop reset high, so a pin already high at reset is not an edge.
  tbs_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_trigger_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .async_data(trigger_in),
      .sync_data (trigger_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_prev_q <= 1'b1;
    end else begin
      trigger_prev_q <= trigger_sync;
    end
  end

  assign time_trigger_edge = trigger_sync && !trigger_prev_q;

  // Edge time at the pin
  // Taking the delay off the low 16 bits borrows from the bits above only while the low bits are
  // 0 or 1, just after a carry. We keep that flag and the upper bits from before the carry in
  // flops, so no 41-bit decrement follows the low bits' compare. Both reset to the time of two
  // cycles before reset ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_borrow_q  <= 1'b1;
      high_before_q <= '1;
    end else begin
      pin_borrow_q <= (cycle_low == LOW_LAST) || (cycle_low < LOW_W'(SYNC_DELAY - 1));
      if (cycle_low == LOW_LAST) begin
        high_before_q <= cycle_high;
      end
    end
  end

  assign pin_low  = cycle_low - LOW_W'(SYNC_DELAY);
  assign pin_high = pin_borrow_q ? high_before_q : cycle_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_cycle_q <= '0;
    end else if (time_trigger_edge) begin
      trigger_cycle_q <= {pin_high, pin_low};
    end
  end

  assign time_trigger_time = {trigger_cycle_q, COUNT_SHIFT'(0)};

endmodule
