// Cubic Horner evaluation in mu of one Farrow output rail
//
// The three multiply-and-add steps each take a multiply stage and an add stage. The multiply
// stage adds the next branch value to the product and leaves the result in carry-save form,
// and the add stage resolves it. The last step also rounds by 2^14 there, and its add stage
// clamps to the chip range and flags a clamp that changed the value.
module tbs_resampler_horner
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  farrow_horner_valid,
    input  logic        [    MU_W-1:0]            farrow_horner_mu,
    input  logic signed [BRANCHES-1:0][FIR_W-1:0] farrow_horner_branch,
    output logic signed [  CHIP_W-1:0]            horner_farrow_value,
    output logic                                  horner_farrow_clamp
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned A2_W = FIR_W + 1;
  localparam int unsigned A1_W = FIR_W + 1;
  localparam int unsigned A0_W = FIR_W + 2;
  localparam int unsigned ROUND_SHIFT = 14;
  localparam logic [A0_W-1:0] ROUND_HALF = A0_W'(1) << (ROUND_SHIFT - 1);
  localparam logic signed [A0_W-1:0] VALUE_MAX = A0_W'(CHIP_MAX);
  localparam logic signed [A0_W-1:0] VALUE_MIN = A0_W'(CHIP_MIN);

  logic [STAGES-1:1] valid_q;
  logic [MU_W-1:0] mu_q[1:4];
  logic signed [FIR_W-1:0] branch1_q[1:2];
  logic signed [FIR_W-1:0] branch0_q[1:4];

  logic [A2_W-1:0] product3_sum_h1;
  logic [A2_W-1:0] product3_carry_h1;
  logic product3_low_carry_h1;
  logic signed [A2_W-1:0] a2_h2_q;
  logic [A1_W-1:0] product2_sum_h3;
  logic [A1_W-1:0] product2_carry_h3;
  logic product2_low_carry_h3;
  logic signed [A1_W-1:0] a1_h4_q;
  logic [A0_W-1:0] product1_sum_h5;
  logic [A0_W-1:0] product1_carry_h5;
  logic product1_low_carry_h5;
  logic signed [A0_W-1:0] rounded;
  logic signed [A0_W-1:0] scaled;
  logic signed [CHIP_W-1:0] value_h6_q;
  logic clamp_h6_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:1], farrow_horner_valid};
    end
  end

  // Operand delay lines
  always_ff @(posedge clk) begin
    if (farrow_horner_valid) begin
      mu_q[1] <= farrow_horner_mu;
      branch1_q[1] <= farrow_horner_branch[1];
      branch0_q[1] <= farrow_horner_branch[0];
    end
  end

  for (genvar stage = 2; stage <= 4; stage++) begin : g_mu
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        mu_q[stage] <= mu_q[stage-1];
      end
    end
  end

  for (genvar stage = 2; stage <= 2; stage++) begin : g_branch1
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        branch1_q[stage] <= branch1_q[stage-1];
      end
    end
  end

  for (genvar stage = 2; stage <= 4; stage++) begin : g_branch0
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        branch0_q[stage] <= branch0_q[stage-1];
      end
    end
  end

  // Step 1: a2 = ((v3 * mu) >>> 16) + v2
  tbs_resampler_product #(
      .OPERAND_W(FIR_W),
      .RESULT_W (A2_W),
      .ADDEND_W (FIR_W)
  ) u_product3 (
      .clk                     (clk),
      .horner_product_valid    (farrow_horner_valid),
      .horner_product_operand  (farrow_horner_branch[3]),
      .horner_product_mu       (farrow_horner_mu),
      .horner_product_addend   (farrow_horner_branch[2]),
      .product_horner_sum      (product3_sum_h1),
      .product_horner_carry    (product3_carry_h1),
      .product_horner_low_carry(product3_low_carry_h1)
  );

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      a2_h2_q <= product3_sum_h1 + product3_carry_h1 + A2_W'(product3_low_carry_h1);
    end
  end

  // Step 2: a1 = ((a2 * mu) >>> 16) + v1
  tbs_resampler_product #(
      .OPERAND_W(A2_W),
      .RESULT_W (A1_W),
      .ADDEND_W (FIR_W)
  ) u_product2 (
      .clk                     (clk),
      .horner_product_valid    (valid_q[2]),
      .horner_product_operand  (a2_h2_q),
      .horner_product_mu       (mu_q[2]),
      .horner_product_addend   (branch1_q[2]),
      .product_horner_sum      (product2_sum_h3),
      .product_horner_carry    (product2_carry_h3),
      .product_horner_low_carry(product2_low_carry_h3)
  );

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      a1_h4_q <= product2_sum_h3 + product2_carry_h3 + A1_W'(product2_low_carry_h3);
    end
  end

  // Step 3: a0 = ((a1 * mu) >>> 16) + v0, rounded and clamped
  tbs_resampler_product #(
      .OPERAND_W(A1_W),
      .RESULT_W (A0_W),
      .ADDEND_W (FIR_W),
      .CONSTANT (ROUND_HALF)
  ) u_product1 (
      .clk                     (clk),
      .horner_product_valid    (valid_q[4]),
      .horner_product_operand  (a1_h4_q),
      .horner_product_mu       (mu_q[4]),
      .horner_product_addend   (branch0_q[4]),
      .product_horner_sum      (product1_sum_h5),
      .product_horner_carry    (product1_carry_h5),
      .product_horner_low_carry(product1_low_carry_h5)
  );

  assign rounded = product1_sum_h5 + product1_carry_h5 + A0_W'(product1_low_carry_h5);
  assign scaled  = rounded >>> ROUND_SHIFT;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      if (scaled > VALUE_MAX) begin
        value_h6_q <= CHIP_W'(VALUE_MAX);
        clamp_h6_q <= 1'b1;
      end else if (scaled < VALUE_MIN) begin
        value_h6_q <= CHIP_W'(VALUE_MIN);
        clamp_h6_q <= 1'b1;
      end else begin
        value_h6_q <= CHIP_W'(scaled);
        clamp_h6_q <= 1'b0;
      end
    end
  end

  assign horner_farrow_value = value_h6_q;
  assign horner_farrow_clamp = clamp_h6_q;

endmodule
