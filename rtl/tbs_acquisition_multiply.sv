// Pipelined unsigned product for the acquisition thresholds, four cycles from issue to result
module tbs_acquisition_multiply #(
    parameter int unsigned X_W = 64,
    parameter int unsigned Y_W = 16,
    localparam int unsigned CHUNK_W = 16,
    localparam int unsigned CHUNKS = 4,
    localparam int unsigned PRODUCT_W = CHUNK_W * CHUNKS + Y_W
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 issue_valid,
    input  logic [      X_W-1:0] issue_x,
    input  logic [      Y_W-1:0] issue_y,
    output logic                 result_valid,
    output logic [PRODUCT_W-1:0] result_product
);

  localparam int unsigned PARTIAL_W = CHUNK_W + Y_W;
  localparam int unsigned PAIR_W = PARTIAL_W + CHUNK_W;

  logic [CHUNK_W*CHUNKS-1:0] x_wide;
  logic valid_s0_q;
  logic [CHUNK_W*CHUNKS-1:0] x_s0_q;
  logic [Y_W-1:0] y_s0_q;
  logic [PARTIAL_W-1:0] partial_s1_q[CHUNKS];
  logic valid_s1_q;
  logic [PAIR_W-1:0] pair_s2_q[2];
  logic valid_s2_q;

  assign x_wide = (CHUNK_W * CHUNKS)'(issue_x);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0_q   <= 1'b0;
      valid_s1_q   <= 1'b0;
      valid_s2_q   <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      valid_s0_q   <= issue_valid;
      valid_s1_q   <= valid_s0_q;
      valid_s2_q   <= valid_s1_q;
      result_valid <= valid_s2_q;
    end
  end

  // Operands
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      x_s0_q <= x_wide;
      y_s0_q <= issue_y;
    end
  end

  // Partial products
  always_ff @(posedge clk) begin
    if (valid_s0_q) begin
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        partial_s1_q[chunk] <= PARTIAL_W'(x_s0_q[chunk*CHUNK_W+:CHUNK_W]) * PARTIAL_W'(y_s0_q);
      end
    end
  end

  // Pair sums
  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      for (int pair = 0; pair < 2; pair++) begin
        pair_s2_q[pair] <= PAIR_W'(partial_s1_q[2*pair])
            + (PAIR_W'(partial_s1_q[2*pair+1]) << CHUNK_W);
      end
    end
  end

  // Final sum
  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      result_product <= PRODUCT_W'(pair_s2_q[0]) + (PRODUCT_W'(pair_s2_q[1]) << (2 * CHUNK_W));
    end
  end

endmodule
