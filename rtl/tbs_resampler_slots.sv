// Scrambled slots of one pattern set: the next slot's run period and keystream position
//
// A restart puts slot 0 at the anchor with position 0. From then on, whenever the slot lies
// behind the upcoming run period we step one slot a cycle, adding T to the slot and P_S x N to
// the position, so the same adder both catches up after a restart and moves past each slot as
// the run reaches it. The slot before the current one is kept for the span of its capture.
module tbs_resampler_slots
  import tbs_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        pattern_enable,
    input  logic [    RUN_PERIOD_W-1:0] pattern_anchor,
    input  logic [PATTERN_PERIOD_W-1:0] pattern_periods,
    input  logic [   BURST_CHIPS_W-1:0] pattern_burst_chips,
    input  logic                        slots_restart,
    input  logic [    RUN_PERIOD_W-1:0] slots_upcoming,
    output logic [    RUN_PERIOD_W-1:0] slots_slot,
    output logic [        KS_POS_W-1:0] slots_position,
    output logic [    RUN_PERIOD_W-1:0] slots_previous,
    output logic                        slots_previous_valid,
    output logic                        slots_behind
);

  logic [RUN_PERIOD_W-1:0] slot_q;
  logic [KS_POS_W-1:0] position_q;
  logic [RUN_PERIOD_W-1:0] previous_q;
  logic previous_valid_q;
  logic behind;
  logic advance;

  assign behind  = slot_q < slots_upcoming;
  assign advance = pattern_enable && behind;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      position_q <= '0;
      previous_q <= '0;
      previous_valid_q <= 1'b0;
    end else if (slots_restart) begin
      slot_q <= pattern_anchor;
      position_q <= '0;
      previous_q <= '0;
      previous_valid_q <= 1'b0;
    end else if (advance) begin
      slot_q <= slot_q + RUN_PERIOD_W'(pattern_periods);
      position_q <= position_q + KS_POS_W'(pattern_burst_chips);
      previous_q <= slot_q;
      previous_valid_q <= 1'b1;
    end
  end

  assign slots_slot = slot_q;
  assign slots_position = position_q;
  assign slots_previous = previous_q;
  assign slots_previous_valid = previous_valid_q;
  assign slots_behind = behind;

endmodule
