// Carry-save multiply-and-add of one Horner step
//
// We form one row per mu bit, add the next branch value and a constant as two more rows, and
// reduce the rows with full adders to a sum and a carry word, leaving the carry-propagate add
// to the Horner step's add stage. Only the bits at and above 2^MU_W are kept, together with
// the carry that the bits below pass up.
module tbs_resampler_product
  import tbs_resampler_pkg::*;
#(
    parameter int unsigned OPERAND_W = 30,
    parameter int unsigned RESULT_W = 30,
    parameter int unsigned ADDEND_W = 29,
    // Added at the result's scale, for rounding
    parameter logic [RESULT_W-1:0] CONSTANT = '0
) (
    input  logic                        clk,
    input  logic                        horner_product_valid,
    input  logic signed [OPERAND_W-1:0] horner_product_operand,
    input  logic        [     MU_W-1:0] horner_product_mu,
    input  logic signed [ ADDEND_W-1:0] horner_product_addend,
    output logic        [ RESULT_W-1:0] product_horner_sum,
    output logic        [ RESULT_W-1:0] product_horner_carry,
    output logic                        product_horner_low_carry
);

  localparam int unsigned TREE_W = RESULT_W + MU_W;
  localparam int unsigned ROWS = MU_W + 2;

  function automatic int unsigned reduction_levels(input int unsigned rows);
    int unsigned levels = 0;
    while (rows > 2) begin
      rows = 2 * (rows / 3) + rows % 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = reduction_levels(ROWS);

  typedef logic [TREE_W-1:0] word_t;
  typedef word_t [ROWS-1:0] rows_t;
  typedef word_t [1:0] pair_t;

  // Each row holds the operand with its sign bit inverted, which adds 2^(OPERAND_W-1) to a
  // selected row and leaves exactly that in a row whose mu bit is clear. The constant row
  // takes away what the inverted sign bits added.
  localparam word_t SIGN_OFFSET = TREE_W'(((TREE_W'(1) << MU_W) - TREE_W'(1)) << (OPERAND_W - 1));
  localparam word_t CONSTANT_ROW = (TREE_W'(CONSTANT) << MU_W) - SIGN_OFFSET;

  // Full-adder reduction, three rows into two on every level
  function automatic pair_t reduce(input rows_t rows);
    rows_t current;
    rows_t next;
    int unsigned count;
    int unsigned groups;
    current = rows;
    count   = ROWS;
    for (int level = 0; level < LEVELS; level++) begin
      groups = count / 3;
      next   = '0;
      for (int group = 0; group < ROWS / 3; group++) begin
        if (group < groups) begin
          next[2*group] = current[3*group] ^ current[3*group+1] ^ current[3*group+2];
          next[2*group+1] = (current[3*group] & current[3*group+1] |
                             current[3*group] & current[3*group+2] |
                             current[3*group+1] & current[3*group+2]) << 1;
        end
      end
      for (int rest = 0; rest < 2; rest++) begin
        if (rest < count % 3) begin
          next[2*groups+rest] = current[3*groups+rest];
        end
      end
      count   = 2 * groups + count % 3;
      current = next;
    end
    return current[1:0];
  endfunction

  rows_t rows;
  pair_t reduced;
  logic [MU_W:0] low_total;

  always_comb begin
    for (int bit_index = 0; bit_index < MU_W; bit_index++) begin
      word_t row;
      row = '0;
      for (int operand_bit = 0; operand_bit < OPERAND_W - 1; operand_bit++) begin
        row[operand_bit] = horner_product_operand[operand_bit] & horner_product_mu[bit_index];
      end
      row[OPERAND_W-1] = ~(horner_product_operand[OPERAND_W-1] & horner_product_mu[bit_index]);
      rows[bit_index]  = row << bit_index;
    end
    rows[MU_W]   = TREE_W'(horner_product_addend) << MU_W;
    rows[MU_W+1] = CONSTANT_ROW;
  end

  assign reduced   = reduce(rows);
  assign low_total = (MU_W + 1)'(reduced[0][MU_W-1:0]) + (MU_W + 1)'(reduced[1][MU_W-1:0]);

  always_ff @(posedge clk) begin
    if (horner_product_valid) begin
      product_horner_sum       <= reduced[0][TREE_W-1:MU_W];
      product_horner_carry     <= reduced[1][TREE_W-1:MU_W];
      product_horner_low_carry <= low_total[MU_W];
    end
  end

endmodule
