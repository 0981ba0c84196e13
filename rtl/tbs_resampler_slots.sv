// Scrambled slots of one pattern set: the next slot's run period and keystream position
//
// A restart puts slot 0 at the anchor with position 0. From then on, whenever the slot lies
// behind the upcoming run period we step one slot a cycle, adding T to the slot and P_S x N to
// the position, so the same adder both catches up after a restart and moves past each slot as
// the run reaches it. The slot before the current one is kept for the span of its capture. A
// load takes the whole state of another tracker that follows the same set. The position's high
// half moves only on a carry of the low half, and then to a sum kept ready beside it, so each
// step needs a 32-bit add and not a 64-bit one.
module tbs_resampler_slots
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               pattern_enable,
    input  logic        [    RUN_PERIOD_W-1:0] pattern_anchor,
    input  logic        [PATTERN_PERIOD_W-1:0] pattern_periods,
    input  logic        [   BURST_CHIPS_W-1:0] pattern_burst_chips,
    input  logic                               slots_restart,
    input  logic                               slots_load,
    input  slot_state_t                        slots_load_state,
    input  logic        [    RUN_PERIOD_W-1:0] slots_upcoming,
    output slot_state_t                        slots_state,
    output logic                               slots_behind
);

  slot_state_t state_q;
  logic behind;
  logic advance;
  logic [POSITION_LOW_W:0] position_low_sum;

  assign behind = state_q.slot < slots_upcoming;
  assign advance = pattern_enable && behind;
  assign position_low_sum = {1'b0, state_q.position[POSITION_LOW_W-1:0]} +
      (POSITION_LOW_W + 1)'(pattern_burst_chips);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (slots_restart) begin
      state_q.slot <= pattern_anchor;
      state_q.position <= '0;
      state_q.position_high_next <= POSITION_HIGH_W'(1);
      state_q.previous <= '0;
      state_q.previous_valid <= 1'b0;
    end else if (slots_load) begin
      state_q <= slots_load_state;
    end else if (advance) begin
      state_q.slot <= state_q.slot + RUN_PERIOD_W'(pattern_periods);
      state_q.position[POSITION_LOW_W-1:0] <= position_low_sum[POSITION_LOW_W-1:0];
      if (position_low_sum[POSITION_LOW_W]) begin
        state_q.position[KS_POS_W-1:POSITION_LOW_W] <= state_q.position_high_next;
        state_q.position_high_next <= state_q.position_high_next + 1'b1;
      end
      state_q.previous <= state_q.slot;
      state_q.previous_valid <= 1'b1;
    end
  end

  assign slots_state  = state_q;
  assign slots_behind = behind;

endmodule
