// One lane of the first-path multiplier array: the products of a 38-bit operand and a 19-bit
// coefficient
//
// The operand is a signed high part times 2^20 plus an unsigned 20-bit low part. The lane
// multiplies each part by the coefficient in one stage and registers both products, which the
// array then weights and adds by the kind of its micro-op.
module tbs_firstpath_array_lane
  import tbs_firstpath_pkg::*;
(
    input  logic                    clk,
    input  logic                    operand_valid,
    input  logic [   OPERAND_W-1:0] array_lane_operand,
    input  logic [      COEF_W-1:0] array_lane_coef,
    output logic [PRODUCT_HI_W-1:0] lane_array_high,
    output logic [PRODUCT_LO_W-1:0] lane_array_low
);

  logic [PRODUCT_HI_W-1:0] high_product_q;
  logic [PRODUCT_LO_W-1:0] low_product_q;

  always_ff @(posedge clk) begin
    if (operand_valid) begin
      logic signed [OPERAND_HI_W-1:0] high;
      logic signed [OPERAND_LO_W:0] low;
      logic signed [COEF_W-1:0] coef;
      high = $signed(array_lane_operand[OPERAND_W-1:OPERAND_LO_W]);
      low  = $signed({1'b0, array_lane_operand[OPERAND_LO_W-1:0]});
      coef = $signed(array_lane_coef);
      high_product_q <= PRODUCT_HI_W'(high * coef);
      low_product_q  <= PRODUCT_LO_W'(low * coef);
    end
  end

  assign lane_array_high = high_product_q;
  assign lane_array_low  = low_product_q;

endmodule
