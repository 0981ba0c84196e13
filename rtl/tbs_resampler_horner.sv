// Cubic Horner evaluation in mu of one Farrow output rail
//
// The three multiply-and-add steps each take a multiply stage and an add stage. The last add
// also rounds by 2^14 and clamps to the chip range, and flags a clamp that changed the value.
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
  localparam int unsigned MU_SIGNED_W = MU_W + 1;
  localparam int unsigned A2_W = FIR_W + 1;
  localparam int unsigned A1_W = FIR_W + 1;
  localparam int unsigned A0_W = FIR_W + 2;
  localparam int unsigned P3_W = FIR_W + MU_SIGNED_W;
  localparam int unsigned P2_W = A2_W + MU_SIGNED_W;
  localparam int unsigned P1_W = A1_W + MU_SIGNED_W;
  localparam int unsigned ROUND_SHIFT = 14;
  localparam logic signed [A0_W-1:0] ROUND_HALF = A0_W'(1) <<< (ROUND_SHIFT - 1);
  localparam logic signed [A0_W-1:0] VALUE_MAX = A0_W'(CHIP_MAX);
  localparam logic signed [A0_W-1:0] VALUE_MIN = A0_W'(CHIP_MIN);

  logic [STAGES-1:1] valid_q;
  logic signed [MU_SIGNED_W-1:0] mu_q[1:4];
  logic signed [FIR_W-1:0] branch2_q[1:1];
  logic signed [FIR_W-1:0] branch1_q[1:3];
  logic signed [FIR_W-1:0] branch0_q[1:5];

  logic signed [P3_W-1:0] product3_h1_q;
  logic signed [A2_W-1:0] a2_h2_q;
  logic signed [P2_W-1:0] product2_h3_q;
  logic signed [A1_W-1:0] a1_h4_q;
  logic signed [P1_W-1:0] product1_h5_q;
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
      mu_q[1] <= $signed({1'b0, farrow_horner_mu});
      branch2_q[1] <= farrow_horner_branch[2];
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

  for (genvar stage = 2; stage <= 3; stage++) begin : g_branch1
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        branch1_q[stage] <= branch1_q[stage-1];
      end
    end
  end

  for (genvar stage = 2; stage <= 5; stage++) begin : g_branch0
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        branch0_q[stage] <= branch0_q[stage-1];
      end
    end
  end

  // Step 1: a2 = ((v3 * mu) >>> 16) + v2
  always_ff @(posedge clk) begin
    if (farrow_horner_valid) begin
      product3_h1_q <= $signed(farrow_horner_branch[3]) * $signed({1'b0, farrow_horner_mu});
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      a2_h2_q <= A2_W'(product3_h1_q >>> MU_W) + A2_W'(branch2_q[1]);
    end
  end

  // Step 2: a1 = ((a2 * mu) >>> 16) + v1
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      product2_h3_q <= a2_h2_q * mu_q[2];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      a1_h4_q <= A1_W'(product2_h3_q >>> MU_W) + A1_W'(branch1_q[3]);
    end
  end

  // Step 3: a0 = ((a1 * mu) >>> 16) + v0, rounded and clamped
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      product1_h5_q <= a1_h4_q * mu_q[4];
    end
  end

  assign rounded = A0_W'(product1_h5_q >>> MU_W) + A0_W'(branch0_q[5]) + ROUND_HALF;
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
