// Noise-floor statistics of the on-time taps, per code
//
// Tap powers I^2 + Q^2 are exact. Each square is split into three 18-bit products so that no
// stage holds more than one multiply. The noise sum and the peak restart on tap 0 of a code, and
// the results reach the last stage together with the code's last pair, as float32 truncated
// toward zero. The pipeline moves only on advance, in step with the compressor's data stages.
module tbs_compressor_stats
  import tbs_pkg::*;
  import tbs_compressor_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 advance,
    input  logic                 pair_valid,
    input  tap_t [          1:0] tap,
    input  logic                 upper_valid,
    input  logic [BIN_IDX_W-1:0] index,
    input  logic [BIN_IDX_W-1:0] noise_start,
    input  logic [          3:0] noise_log2,
    output logic [  FLOAT_W-1:0] noise_mean,
    output logic [  FLOAT_W-1:0] peak_power
);

  localparam int unsigned HALF_W = TAP_W / 2;
  localparam int unsigned VALUES = 4;
  localparam int unsigned SUM_W = POWER_W + BIN_IDX_W;
  localparam int unsigned SUM_STAGE = 4;
  localparam int unsigned MEAN_STAGE = 5;

  // The leading one and the bits below the 23 kept ones are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FLOAT_W-1:0] to_float32(input logic [POWER_W-1:0] value);
    int unsigned lead;
    logic [POWER_W-1:0] normal;
    lead = 0;
    for (int bit_index = 0; bit_index < int'(POWER_W); bit_index++) begin
      if (value[bit_index]) begin
        lead = bit_index;
      end
    end
    normal = value << (POWER_W - 1 - lead);
    if (value == '0) begin
      to_float32 = '0;
    end else begin
      to_float32 = {1'b0, 8'(127 + lead), normal[POWER_W-2-:23]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Valid and window marks per stage
  logic [SUM_STAGE:1] valid_q;
  logic [SUM_STAGE:1] first_q;
  logic [3:1][1:0] counted_q;
  logic [MEAN_STAGE:1][3:0] log2_q;
  logic [1:0] in_window;
  logic [1:0] tap_present;

  assign tap_present = {upper_valid, 1'b1};

  for (genvar lane = 0; lane < 2; lane++) begin : g_window
    logic [BIN_IDX_W:0] offset;
    assign offset = {1'b0, index + BIN_IDX_W'(lane)} - {1'b0, noise_start};
    assign in_window[lane] = tap_present[lane] && !offset[BIN_IDX_W]
        && ((offset[BIN_IDX_W-1:0] >> noise_log2) == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[SUM_STAGE-1:1], pair_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      first_q <= {first_q[SUM_STAGE-1:1], index == '0};
      counted_q <= {counted_q[2:1], in_window};
      log2_q <= {log2_q[MEAN_STAGE-1:1], noise_log2};
    end
  end

  // Partial products
  logic signed [VALUES-1:0][TAP_W-1:0] value;
  logic signed [VALUES-1:0][TAP_W-1:0] high_high_q;
  logic signed [VALUES-1:0][TAP_W:0] high_low_q;
  logic [VALUES-1:0][TAP_W-1:0] low_low_q;

  assign value[0] = tap[0].i;
  assign value[1] = tap[0].q;
  assign value[2] = upper_valid ? tap[1].i : '0;
  assign value[3] = upper_valid ? tap[1].q : '0;

  for (genvar lane = 0; lane < int'(VALUES); lane++) begin : g_products
    logic signed [HALF_W-1:0] high;
    logic [HALF_W-1:0] low;
    assign high = value[lane][TAP_W-1:HALF_W];
    assign low  = value[lane][HALF_W-1:0];

    always_ff @(posedge clk) begin
      if (advance) begin
        high_high_q[lane] <= high * high;
        high_low_q[lane]  <= high * $signed({1'b0, low});
        low_low_q[lane]   <= low * low;
      end
    end
  end

  // Squares
  logic [VALUES-1:0][POWER_W-1:0] square_q;

  for (genvar lane = 0; lane < int'(VALUES); lane++) begin : g_squares
    logic [POWER_W-1:0] cross_term;
    assign cross_term = POWER_W'({{(POWER_W - TAP_W - 1) {high_low_q[lane][TAP_W]}}, high_low_q[lane]})
        << (HALF_W + 1);

    always_ff @(posedge clk) begin
      if (advance) begin
        square_q[lane] <= {high_high_q[lane], low_low_q[lane]} + cross_term;
      end
    end
  end

  // Tap powers
  logic [1:0][POWER_W-1:0] power_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      power_q[0] <= square_q[0] + square_q[1];
      power_q[1] <= square_q[2] + square_q[3];
    end
  end

  // Pair sum and pair peak
  logic [POWER_W:0] pair_sum_q;
  logic [POWER_W-1:0] pair_peak_q;
  logic [1:0][POWER_W-1:0] counted_power;

  assign counted_power[0] = counted_q[3][0] ? power_q[0] : '0;
  assign counted_power[1] = counted_q[3][1] ? power_q[1] : '0;

  always_ff @(posedge clk) begin
    if (advance) begin
      pair_sum_q  <= {1'b0, counted_power[0]} + {1'b0, counted_power[1]};
      pair_peak_q <= (power_q[1] > power_q[0]) ? power_q[1] : power_q[0];
    end
  end

  // Per-code accumulation
  logic [SUM_W-1:0] noise_sum_q;
  logic [POWER_W-1:0] peak_q;
  logic accumulate;

  assign accumulate = advance && valid_q[SUM_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_sum_q <= '0;
      peak_q <= '0;
    end else if (accumulate) begin
      noise_sum_q <= (first_q[SUM_STAGE] ? '0 : noise_sum_q) + SUM_W'(pair_sum_q);
      peak_q <= (first_q[SUM_STAGE] || (pair_peak_q > peak_q)) ? pair_peak_q : peak_q;
    end
  end

  // Mean
  // The window holds at most 2^noise_log2 taps of at most 2^71 each, so the mean fits the
  // power width.
  logic [POWER_W-1:0] mean_q;
  logic [POWER_W-1:0] peak_hold_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  SUM_W-1:0] mean_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mean_wide = noise_sum_q >> log2_q[MEAN_STAGE];

  always_ff @(posedge clk) begin
    if (advance) begin
      mean_q <= mean_wide[POWER_W-1:0];
      peak_hold_q <= peak_q;
    end
  end

  // Float32, truncated toward zero
  always_ff @(posedge clk) begin
    if (advance) begin
      noise_mean <= to_float32(mean_q);
      peak_power <= to_float32(peak_hold_q);
    end
  end

endmodule
