// Path removal of the first-path multiplier array
//
// Each lane's product is rounded to nearest, ties to even, at 2^-14, and the rounded lanes are
// then moved onto the target window by the micro-op's alignment. Window tap k takes lane
// k - align, and taps with no lane read zero.
module tbs_firstpath_array_removal
  import tbs_firstpath_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       lanes_valid,
    input  op_tag_t                                    lanes_tag,
    input  logic    [AMP_TAPS-1:0][LANE_PRODUCT_W-1:0] lanes,
    output logic                                       removal_valid,
    output op_tag_t                                    removal_tag,
    output logic    [WIN_TAPS-1:0][         REM_W-1:0] removal_value
);

  localparam int unsigned ROUND_SHIFT = 14;
  localparam logic [ROUND_SHIFT-1:0] HALF_UNIT = {1'b1, (ROUND_SHIFT - 1)'(0)};
  localparam int unsigned ALIGN_LANES = WIN_TAPS + ALIGN_MAX - ALIGN_MIN;

  // Rounding
  logic r_valid_q;
  op_tag_t r_tag_q;
  logic [AMP_TAPS-1:0][REM_W-1:0] r_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= lanes_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lanes_valid) begin
      r_tag_q <= lanes_tag;
      for (int lane = 0; lane < int'(AMP_TAPS); lane++) begin
        logic signed [LANE_PRODUCT_W-1:0] value;
        logic signed [LANE_PRODUCT_W-1:0] whole;
        logic [ROUND_SHIFT-1:0] rest;
        logic up;
        value = $signed(lanes[lane]);
        whole = value >>> ROUND_SHIFT;
        rest = value[ROUND_SHIFT-1:0];
        up = (rest > HALF_UNIT) || (rest == HALF_UNIT && whole[0]);
        r_value_q[lane] <= REM_W'(whole + LANE_PRODUCT_W'(up));
      end
    end
  end

  // Alignment onto the window
  logic [ALIGN_LANES-1:0][REM_W-1:0] align_source;
  logic [ALIGN_LANES-1:0][REM_W-1:0] align_moved;
  logic [ALIGN_W-1:0] align_shift;

  always_comb begin
    align_source = '0;
    for (int lane = 0; lane < int'(AMP_TAPS); lane++) begin
      align_source[lane+ALIGN_MAX] = r_value_q[lane];
    end
    align_shift = ALIGN_W'(ALIGN_MAX) - ALIGN_W'(r_tag_q.info.align);
    align_moved = align_source >> (int'(align_shift) * int'(REM_W));
    for (int k = 0; k < int'(WIN_TAPS); k++) begin
      removal_value[k] = align_moved[k];
    end
  end

  assign removal_valid = r_valid_q;
  assign removal_tag   = r_tag_q;

endmodule
