// Issue stage of the first-path multiplier array
//
// One context's micro-op is granted a cycle, the older one first when both ask, and its operands
// and the coefficients of its kind are registered for the lanes.
module tbs_firstpath_array_issue
  import tbs_pkg::*;
  import tbs_firstpath_pkg::*;
  import tbs_firstpath_table_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic     [FP_CONTEXTS-1:0]                               context_array_valid,
    input  op_info_t [FP_CONTEXTS-1:0]                               context_array_info,
    input  logic     [FP_CONTEXTS-1:0][ AMP_TAPS-1:0][OPERAND_W-1:0] context_array_operand,
    input  logic     [FP_CONTEXTS-1:0][          1:0][   COEF_W-1:0] context_array_reference,
    input  logic                                                     engine_array_older,
    output logic     [FP_CONTEXTS-1:0]                               array_context_grant,
    output logic                                                     issue_valid,
    output op_tag_t                                                  issue_tag,
    output logic     [   AMP_TAPS-1:0][OPERAND_W-1:0]                issue_operand,
    output logic     [   AMP_TAPS-1:0][   COEF_W-1:0]                issue_coef
);

  // Issue: the older context first
  logic issue_ctx;
  logic request_valid;

  always_comb begin
    request_valid = |context_array_valid;
    if (&context_array_valid) begin
      issue_ctx = engine_array_older;
    end else begin
      issue_ctx = context_array_valid[1];
    end
    array_context_grant = '0;
    array_context_grant[issue_ctx] = request_valid;
  end

  op_info_t issue_info;
  logic [AMP_TAPS-1:0][COEF_W-1:0] request_coef;

  assign issue_info = context_array_info[issue_ctx];

  // Coefficients are looked up for both contexts and chosen by the grant afterwards, so that
  // the grant, which depends on the contexts' issue counts, stays off the table lookup.
  logic [FP_CONTEXTS-1:0][AMP_TAPS-1:0][COEF_W-1:0] context_coef;

  always_comb begin
    for (int c = 0; c < int'(FP_CONTEXTS); c++) begin
      for (int lane = 0; lane < int'(AMP_TAPS); lane++) begin
        logic half;
        logic [4:0] tap;
        half = (lane >= int'(EVAL_TAPS));
        tap = 5'((lane >= int'(EVAL_TAPS)) ? lane - int'(EVAL_TAPS) : lane);
        context_coef[c][lane] = '0;
        unique case (context_array_info[c].kind)
          OP_Y: begin
            if (lane < 2 * int'(EVAL_TAPS)) begin
              context_coef[c][lane] = context_array_reference[c][half];
            end
          end
          OP_EVAL: begin
            if (lane < 2 * int'(EVAL_TAPS)) begin
              if (context_array_info[c].eval_pulse[half]) begin
                context_coef[c][lane] =
                    COEF_W'(PULSE_EVAL[tap][context_array_info[c].eval_offset[half]]);
              end else begin
                context_coef[c][lane] =
                    COEF_W'(SLOPE_EVAL[tap][context_array_info[c].eval_offset[half]]);
              end
            end
          end
          default: begin
            context_coef[c][lane] = COEF_W'(PULSE_AMP[lane][context_array_info[c].amp_offset]);
          end
        endcase
      end
    end
  end

  assign request_coef = context_coef[issue_ctx];

  logic x_valid_q;
  op_tag_t x_tag_q;
  logic [AMP_TAPS-1:0][OPERAND_W-1:0] x_operand_q;
  logic [AMP_TAPS-1:0][COEF_W-1:0] x_coef_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q <= 1'b0;
    end else begin
      x_valid_q <= request_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid) begin
      x_tag_q <= '{ctx: issue_ctx, info: issue_info};
      x_operand_q <= context_array_operand[issue_ctx];
      x_coef_q <= request_coef;
    end
  end

  assign issue_valid   = x_valid_q;
  assign issue_tag     = x_tag_q;
  assign issue_operand = x_operand_q;
  assign issue_coef    = x_coef_q;

endmodule
