// First-path multiplier array, shared by the engine contexts
//
// One micro-op a cycle enters 35 lanes (tbs_firstpath_array_lane), each a 38 x 19-bit product
// built from two multipliers. The lanes are then summed or rounded by the kind of the micro-op:
// pairs of lanes for the phase-referenced taps (Y), two 17-lane sums for the delay search
// (EVAL), one 35-lane sum divided by the pulse energy for an amplitude (AMP), and per-lane
// rounding, aligned onto the other path's window, for a path removal (REM). Results go back
// tagged with their context. The issue stage (tbs_firstpath_array_issue), path removal
// (tbs_firstpath_array_removal) and amplitude scaling (tbs_firstpath_array_scale) are modules of
// their own.
module tbs_firstpath_array
  import tbs_pkg::*;
  import tbs_firstpath_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // Requests
    input  logic     [FP_CONTEXTS-1:0]                              context_array_valid,
    input  op_info_t [FP_CONTEXTS-1:0]                              context_array_info,
    input  logic     [FP_CONTEXTS-1:0][AMP_TAPS-1:0][OPERAND_W-1:0] context_array_operand,
    input  logic     [FP_CONTEXTS-1:0][         1:0][   COEF_W-1:0] context_array_reference,
    input  logic                                                    engine_array_older,
    output logic     [FP_CONTEXTS-1:0]                              array_context_grant,
    // Phase-referenced taps and delay-search sums
    output logic                                                    array_sum_valid,
    output op_tag_t                                                 array_sum_tag,
    output logic     [  EVAL_TAPS-1:0][     Y_W-1:0]                array_sum_y,
    output logic     [            1:0][  EVAL_W-1:0]                array_sum_eval,
    // Path removal, aligned onto the target window
    output logic                                                    array_rem_valid,
    output op_tag_t                                                 array_rem_tag,
    output logic     [   WIN_TAPS-1:0][   REM_W-1:0]                array_rem_value,
    // Amplitudes
    output logic                                                    array_amp_valid,
    output op_tag_t                                                 array_amp_tag,
    output logic     [      AMP_W-1:0]                              array_amp_value,
    output logic                                                    array_amp_overflow
);

  localparam int unsigned GROUPS = 5;
  localparam int unsigned GROUP_HI_W = PRODUCT_HI_W + 4;
  localparam int unsigned GROUP_LO_W = PRODUCT_LO_W + 4;

  // Lane groups of the sums: an evaluation covers two, an amplitude all five
  function automatic int unsigned group_of(input int unsigned lane);
    if (lane < 9) begin
      group_of = 0;
    end else if (lane < EVAL_TAPS) begin
      group_of = 1;
    end else if (lane < EVAL_TAPS + 9) begin
      group_of = 2;
    end else if (lane < 2 * EVAL_TAPS) begin
      group_of = 3;
    end else begin
      group_of = 4;
    end
  endfunction

  // Issue
  logic x_valid_q;
  op_tag_t x_tag_q;
  logic [AMP_TAPS-1:0][OPERAND_W-1:0] x_operand_q;
  logic [AMP_TAPS-1:0][COEF_W-1:0] x_coef_q;

  tbs_firstpath_array_issue u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .context_array_valid    (context_array_valid),
      .context_array_info     (context_array_info),
      .context_array_operand  (context_array_operand),
      .context_array_reference(context_array_reference),
      .engine_array_older     (engine_array_older),
      .array_context_grant    (array_context_grant),
      .issue_valid            (x_valid_q),
      .issue_tag              (x_tag_q),
      .issue_operand          (x_operand_q),
      .issue_coef             (x_coef_q)
  );

  // Lane products, operand = high * 2^20 + low
  logic m_valid_q;
  op_tag_t m_tag_q;
  logic [AMP_TAPS-1:0][PRODUCT_HI_W-1:0] m_high;
  logic [AMP_TAPS-1:0][PRODUCT_LO_W-1:0] m_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= x_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (x_valid_q) begin
      m_tag_q <= x_tag_q;
    end
  end

  for (genvar lane = 0; lane < AMP_TAPS; lane++) begin : g_lane
    tbs_firstpath_array_lane u_lane (
        .clk               (clk),
        .operand_valid     (x_valid_q),
        .array_lane_operand(x_operand_q[lane]),
        .array_lane_coef   (x_coef_q[lane]),
        .lane_array_high   (m_high[lane]),
        .lane_array_low    (m_low[lane])
    );
  end

  // Lane products and group sums
  logic t_valid_q;
  op_tag_t t_tag_q;
  logic [AMP_TAPS-1:0][LANE_PRODUCT_W-1:0] t_lane_q;
  logic [GROUPS-1:0][GROUP_HI_W-1:0] t_high_q;
  logic [GROUPS-1:0][GROUP_LO_W-1:0] t_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid_q <= 1'b0;
    end else begin
      t_valid_q <= m_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_valid_q) begin
      logic signed [GROUPS-1:0][GROUP_HI_W-1:0] high_sum;
      logic signed [GROUPS-1:0][GROUP_LO_W-1:0] low_sum;
      t_tag_q <= m_tag_q;
      high_sum = '0;
      low_sum  = '0;
      for (int lane = 0; lane < int'(AMP_TAPS); lane++) begin
        logic signed [LANE_PRODUCT_W-1:0] lane_value;
        lane_value = ($signed(LANE_PRODUCT_W'($signed(m_high[lane]))) <<< OPERAND_LO_W) +
            LANE_PRODUCT_W'($signed(m_low[lane]));
        t_lane_q[lane] <= lane_value;
        high_sum[group_of(lane)] = $signed(high_sum[group_of(lane)]) +
            GROUP_HI_W'($signed(m_high[lane]));
        low_sum[group_of(lane)] = $signed(low_sum[group_of(lane)]) +
            GROUP_LO_W'($signed(m_low[lane]));
      end
      t_high_q <= high_sum;
      t_low_q  <= low_sum;
    end
  end

  // Sums of a group range: high parts weighted by 2^20
  function automatic logic signed [EVAL_W-1:0] group_total(
      input logic [GROUPS-1:0][GROUP_HI_W-1:0] high, input logic [GROUPS-1:0][GROUP_LO_W-1:0] low,
      input int unsigned first, input int unsigned last);
    logic signed [EVAL_W-1:0] high_total;
    logic signed [EVAL_W-1:0] low_total;
    high_total = '0;
    low_total  = '0;
    for (int g = int'(first); g <= int'(last); g++) begin
      high_total = high_total + EVAL_W'($signed(high[g]));
      low_total  = low_total + EVAL_W'($signed(low[g]));
    end
    group_total = (high_total <<< OPERAND_LO_W) + low_total;
  endfunction

  assign array_sum_valid = t_valid_q && (t_tag_q.info.kind == OP_Y || t_tag_q.info.kind == OP_EVAL);
  assign array_sum_tag = t_tag_q;
  assign array_sum_eval[0] = group_total(t_high_q, t_low_q, 0, 1);
  assign array_sum_eval[1] = group_total(t_high_q, t_low_q, 2, 3);

  always_comb begin
    for (int k = 0; k < int'(EVAL_TAPS); k++) begin
      array_sum_y[k] = t_lane_q[k][Y_W-1:0] + t_lane_q[k+int'(EVAL_TAPS)][Y_W-1:0];
    end
  end

  // Path removal and amplitude scaling
  tbs_firstpath_array_removal u_removal (
      .clk          (clk),
      .rst_n        (rst_n),
      .lanes_valid  (t_valid_q && t_tag_q.info.kind == OP_REM),
      .lanes_tag    (t_tag_q),
      .lanes        (t_lane_q),
      .removal_valid(array_rem_valid),
      .removal_tag  (array_rem_tag),
      .removal_value(array_rem_value)
  );

  tbs_firstpath_array_scale u_scale (
      .clk           (clk),
      .rst_n         (rst_n),
      .total_valid   (t_valid_q && t_tag_q.info.kind == OP_AMP),
      .total_tag     (t_tag_q),
      .total         (TOTAL_W'(group_total(t_high_q, t_low_q, 0, GROUPS - 1))),
      .scale_valid   (array_amp_valid),
      .scale_tag     (array_amp_tag),
      .scale_value   (array_amp_value),
      .scale_overflow(array_amp_overflow)
  );

endmodule
