// Four Farrow branch filters for one rail of one input sample
//
// Each branch is an eight-tap FIR with constant coefficients. Products are registered first,
// then summed in two carry-save stages of at most three terms each.
module tbs_resampler_fir
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
  import tbs_farrow_table_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   farrow_fir_valid,
    input  logic signed [    TAPS-1:0][CHIP_W-1:0] farrow_fir_window,
    output logic signed [BRANCHES-1:0][ FIR_W-1:0] fir_farrow_branch
);

  localparam int unsigned PRODUCT_W = CHIP_W + COEFF_W;
  localparam int unsigned GROUPS = 3;

  logic valid_f1_q;
  logic valid_f2_q;
  logic signed [PRODUCT_W-1:0] product_f1_q[BRANCHES][TAPS];
  logic signed [FIR_W-1:0] group_f2_q[BRANCHES][GROUPS];
  logic signed [FIR_W-1:0] branch_f3_q[BRANCHES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f1_q <= 1'b0;
      valid_f2_q <= 1'b0;
    end else begin
      valid_f1_q <= farrow_fir_valid;
      valid_f2_q <= valid_f1_q;
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (farrow_fir_valid) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          product_f1_q[branch][tap] <= PRODUCT_W
              '($signed(farrow_fir_window[tap]) * $signed(COEFF_W'(FARROW_COEFF[branch][tap])));
        end
      end
    end
  end

  // Taps 0..2, 3..5 and 6..7
  always_ff @(posedge clk) begin
    if (valid_f1_q) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        group_f2_q[branch][0] <= FIR_W'(product_f1_q[branch][0]) +
            FIR_W'(product_f1_q[branch][1]) + FIR_W'(product_f1_q[branch][2]);
        group_f2_q[branch][1] <= FIR_W'(product_f1_q[branch][3]) +
            FIR_W'(product_f1_q[branch][4]) + FIR_W'(product_f1_q[branch][5]);
        group_f2_q[branch][2] <= FIR_W'(product_f1_q[branch][6]) + FIR_W'(product_f1_q[branch][7]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_f2_q) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        branch_f3_q[branch] <= group_f2_q[branch][0] + group_f2_q[branch][1] +
            group_f2_q[branch][2];
      end
    end
  end

  always_comb begin
    for (int branch = 0; branch < BRANCHES; branch++) begin
      fir_farrow_branch[branch] = branch_f3_q[branch];
    end
  end

endmodule
