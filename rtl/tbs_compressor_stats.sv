// Noise-floor statistics of the on-time taps, per code
//
// The statistics never stall the input, so a code's integer noise mean reaches the first-path
// estimator a fixed six cycles after its last pair is taken. Each exact square is built from
// short products of 9-bit parts, so no stage holds more than one small multiply. The float32 mean
// and peak wait in a small queue until the code's last pair reaches the packer, together with a
// scrambled capture's match flag, which compares peak x 256 with the factor times the mean.
// A scrambled capture counts its own noise window, of taps within its 64-tap window.
module tbs_compressor_stats
  import tbs_pkg::*;
  import tbs_compressor_pkg::*;
#(
    parameter int unsigned QUEUE_CODES = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  stats_cfg_t    [CONTEXTS-1:0] control_stats_cfg,
    input  logic                         postcorr_stats_valid,
    // Capture and floor marks are the packer's
    /* verilator lint_off UNUSEDSIGNAL */
    input  ontime_pair_t                 postcorr_stats_pair,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         stats_front_full,
    output logic                         stats_firstpath_noise_valid,
    output noise_result_t                stats_firstpath_noise,
    output logic                         stats_back_valid,
    input  logic                         back_stats_pop,
    output code_stats_t                  stats_back_stats
);

  localparam int unsigned VALUES = 4;
  localparam int unsigned PART_W = 9;
  localparam int unsigned PARTS = 4;
  localparam int unsigned CROSSES = PARTS * (PARTS - 1) / 2;
  localparam int unsigned ONES_W = TAP_W - 1;
  localparam int unsigned PART_PROD_W = 2 * PART_W;
  localparam int unsigned SUM_W = POWER_W + BIN_IDX_W;
  localparam int unsigned LEAD_W = $clog2(POWER_W);
  localparam int unsigned OPEN_W = $clog2(QUEUE_CODES + 1);
  localparam int unsigned PRODUCT_STAGE = 2;
  localparam int unsigned PAIR_STAGE = 5;
  localparam int unsigned MATCH_PARTS = 4;
  localparam int unsigned MATCH_PART_W = POWER_W / MATCH_PARTS;
  localparam int unsigned MATCH_PRODUCT_W = MATCH_PART_W + MATCH_FACTOR_W;
  localparam int unsigned MATCH_W = POWER_W + MATCH_FACTOR_W;

  // Marks that travel with each pair
  typedef struct packed {
    logic first;
    logic code_last;
    logic [SLOT_IDX_W-1:0] code;
    logic [TAG_W-1:0] tag;
    logic [3:0] log2;
    logic scrambled;
    logic [MATCH_FACTOR_W-1:0] match_factor;
  } stats_mark_t;

  // Leading one of a non-zero value, and the float32 built from it, truncated toward zero
  function automatic logic [LEAD_W-1:0] leading_one(input logic [POWER_W-1:0] value);
    leading_one = '0;
    for (int bit_index = 0; bit_index < int'(POWER_W); bit_index++) begin
      if (value[bit_index]) begin
        leading_one = LEAD_W'(bit_index);
      end
    end
  endfunction

  // The leading one and the bits below the 23 kept ones drop out of the shifted value
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FLOAT_W-1:0] to_float32(
      input logic [POWER_W-1:0] value, input logic [LEAD_W-1:0] lead, input logic zero);
    logic [POWER_W-1:0] normal;
    normal = value << (LEAD_W'(POWER_W - 1) - lead);
    to_float32 = zero ? '0 : {1'b0, 8'(8'd127 + 8'(lead)), normal[POWER_W-2-:23]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Input register
  // Each value is kept as its sign and its ones' complement magnitude, formed ahead of the
  // register, so that the sign's fan-out stays off the products.
  logic in_valid_q;
  logic [VALUES-1:0] in_sign_q;
  logic [VALUES-1:0][ONES_W-1:0] in_ones_q;
  tap_t [1:0] in_tap;
  logic [BIN_IDX_W-1:0] in_index_q;
  logic in_upper_valid_q;
  logic in_code_last_q;
  logic [SLOT_IDX_W-1:0] in_code_q;
  logic [TAG_W-1:0] in_tag_q;
  logic in_scrambled_q;
  noise_window_t in_window_q;
  logic [MATCH_FACTOR_W-1:0] in_factor_q;

  assign in_tap[0] = postcorr_stats_pair.tap[0];
  assign in_tap[1] = postcorr_stats_pair.upper_valid ? postcorr_stats_pair.tap[1] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= postcorr_stats_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (postcorr_stats_valid) begin
      for (int index = 0; index < int'(VALUES); index++) begin
        logic [TAP_W-1:0] value_in;
        value_in = (index % 2 == 0) ? in_tap[index/2].i : in_tap[index/2].q;
        in_sign_q[index] <= value_in[TAP_W-1];
        in_ones_q[index] <= value_in[ONES_W-1:0] ^ {ONES_W{value_in[TAP_W-1]}};
      end
      in_index_q <= postcorr_stats_pair.index;
      in_upper_valid_q <= postcorr_stats_pair.upper_valid;
      in_code_last_q <= postcorr_stats_pair.code_last;
      in_code_q <= postcorr_stats_pair.code;
      in_tag_q <= postcorr_stats_pair.tag;
      in_scrambled_q <= postcorr_stats_pair.scrambled;
      in_window_q <= postcorr_stats_pair.scrambled ?
          control_stats_cfg[postcorr_stats_pair.tag].scrambled :
          control_stats_cfg[postcorr_stats_pair.tag].periodic;
      in_factor_q <= control_stats_cfg[postcorr_stats_pair.tag].match_factor;
    end
  end

  // Window membership
  logic [1:0] tap_present;
  logic [1:0] in_window;
  stats_mark_t in_mark;

  assign tap_present = {in_upper_valid_q, 1'b1};

  for (genvar lane = 0; lane < 2; lane++) begin : g_window
    logic [BIN_IDX_W:0] offset;
    assign offset = {1'b0, in_index_q + BIN_IDX_W'(lane)} - {1'b0, in_window_q.start};
    assign in_window[lane] = tap_present[lane] && !offset[BIN_IDX_W]
        && ((offset[BIN_IDX_W-1:0] >> in_window_q.log2) == '0);
  end

  assign in_mark.first = (in_index_q == '0);
  assign in_mark.code_last = in_code_last_q;
  assign in_mark.code = in_code_q;
  assign in_mark.tag = in_tag_q;
  assign in_mark.log2 = in_window_q.log2;
  assign in_mark.scrambled = in_scrambled_q;
  assign in_mark.match_factor = in_factor_q;

  // Stage valids and marks
  logic [PAIR_STAGE:PRODUCT_STAGE] valid_q;
  stats_mark_t [PAIR_STAGE:PRODUCT_STAGE] mark_q;
  logic [PAIR_STAGE-2:PRODUCT_STAGE][1:0] counted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[PAIR_STAGE-1:PRODUCT_STAGE], in_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      mark_q[PRODUCT_STAGE] <= in_mark;
      counted_q[PRODUCT_STAGE] <= in_window;
    end
    for (int stage = PRODUCT_STAGE + 1; stage <= int'(PAIR_STAGE); stage++) begin
      if (valid_q[stage-1]) begin
        mark_q[stage] <= mark_q[stage-1];
        if (stage < int'(PAIR_STAGE) - 1) begin
          counted_q[stage] <= counted_q[stage-1];
        end
      end
    end
  end

  // Partial products
  // A value x is squared as (c + s)^2 = c^2 + 2c + s, where s is its sign and c = x ^ s is its
  // ones' complement magnitude, which needs no carry. c is cut into four unsigned 9-bit parts,
  // so that every product is a short unsigned one.
  logic [VALUES-1:0][PARTS-1:0][PART_PROD_W-1:0] part_square_q;
  logic [VALUES-1:0][CROSSES-1:0][PART_PROD_W-1:0] part_cross_q;
  logic [VALUES-1:0][TAP_W-1:0] correction_q;

  for (genvar lane = 0; lane < int'(VALUES); lane++) begin : g_products
    logic sign;
    logic [ONES_W-1:0] ones;
    logic [PARTS-1:0][PART_W-1:0] part;

    assign sign = in_sign_q[lane];
    assign ones = in_ones_q[lane];
    assign part = (PARTS * PART_W)'(ones);

    always_ff @(posedge clk) begin
      if (in_valid_q) begin
        for (int a = 0; a < int'(PARTS); a++) begin
          part_square_q[lane][a] <= part[a] * part[a];
        end
        part_cross_q[lane][0] <= part[0] * part[1];
        part_cross_q[lane][1] <= part[0] * part[2];
        part_cross_q[lane][2] <= part[0] * part[3];
        part_cross_q[lane][3] <= part[1] * part[2];
        part_cross_q[lane][4] <= part[1] * part[3];
        part_cross_q[lane][5] <= part[2] * part[3];
        correction_q[lane] <= sign ? {ones, 1'b1} : '0;
      end
    end
  end

  // Squares
  // The cross products of one term lie side by side, part a times part b at 9(a+b)+1.
  logic [VALUES-1:0][POWER_W-1:0] square_q;

  for (genvar lane = 0; lane < int'(VALUES); lane++) begin : g_squares
    logic [POWER_W-1:0] term_outer;
    logic [POWER_W-1:0] term_inner;
    logic [POWER_W-1:0] term_middle;

    assign term_outer = POWER_W'({part_cross_q[lane][5], part_cross_q[lane][2], part_cross_q[lane][0]})
        << (PART_W + 1);
    assign term_inner = POWER_W'({part_cross_q[lane][4], part_cross_q[lane][1]}) << (2 * PART_W + 1);
    assign term_middle = POWER_W'(part_cross_q[lane][3]) << (3 * PART_W + 1);

    always_ff @(posedge clk) begin
      if (valid_q[PRODUCT_STAGE]) begin
        square_q[lane] <= POWER_W'(part_square_q[lane]) + term_outer + term_inner + term_middle
            + POWER_W'(correction_q[lane]);
      end
    end
  end

  // Tap powers, and the same powers where the tap is in the noise window
  // The window flags gate the powers as they are registered, which keeps their fan-out off the
  // pair sum.
  logic [1:0][POWER_W-1:0] power_q;
  logic [1:0][POWER_W-1:0] counted_power_q;

  always_ff @(posedge clk) begin
    if (valid_q[PRODUCT_STAGE+1]) begin
      for (int tap = 0; tap < 2; tap++) begin
        logic [POWER_W-1:0] power;
        power = square_q[2*tap] + square_q[2*tap+1];
        power_q[tap] <= power;
        counted_power_q[tap] <= counted_q[PRODUCT_STAGE+1][tap] ? power : '0;
      end
    end
  end

  // Pair sum and pair peak
  logic [  POWER_W:0] pair_sum_q;
  logic [POWER_W-1:0] pair_peak_q;

  always_ff @(posedge clk) begin
    if (valid_q[PAIR_STAGE-1]) begin
      pair_sum_q  <= {1'b0, counted_power_q[0]} + {1'b0, counted_power_q[1]};
      pair_peak_q <= (power_q[1] > power_q[0]) ? power_q[1] : power_q[0];
    end
  end

  // Per-code sums, restarted on tap 0
  logic [SUM_W-1:0] noise_sum_q;
  logic [POWER_W-1:0] peak_q;
  logic done_q;
  logic [SLOT_IDX_W-1:0] done_code_q;
  logic [TAG_W-1:0] done_tag_q;
  logic [3:0] done_log2_q;
  logic done_scrambled_q;
  logic [MATCH_FACTOR_W-1:0] done_factor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_sum_q <= '0;
      peak_q <= '0;
    end else if (valid_q[PAIR_STAGE]) begin
      noise_sum_q <= mark_q[PAIR_STAGE].first ? SUM_W'(pair_sum_q) : noise_sum_q + SUM_W'(pair_sum_q);
      peak_q <= (mark_q[PAIR_STAGE].first || (pair_peak_q > peak_q)) ? pair_peak_q : peak_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= valid_q[PAIR_STAGE] && mark_q[PAIR_STAGE].code_last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[PAIR_STAGE] && mark_q[PAIR_STAGE].code_last) begin
      done_code_q <= mark_q[PAIR_STAGE].code;
      done_tag_q <= mark_q[PAIR_STAGE].tag;
      done_log2_q <= mark_q[PAIR_STAGE].log2;
      done_scrambled_q <= mark_q[PAIR_STAGE].scrambled;
      done_factor_q <= mark_q[PAIR_STAGE].match_factor;
    end
  end

  // Integer mean for the first-path estimator
  // The window holds at most 2^log2 taps of at most 2^71 each, so the mean fits the power width.
  logic mean_valid_q;
  logic [POWER_W-1:0] mean_q;
  logic [POWER_W-1:0] peak_hold_q;
  logic [TAG_W-1:0] mean_tag_q;
  logic [SLOT_IDX_W-1:0] mean_code_q;
  logic mean_scrambled_q;
  logic [MATCH_FACTOR_W-1:0] mean_factor_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] mean_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mean_wide = noise_sum_q >> done_log2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_valid_q <= 1'b0;
    end else begin
      mean_valid_q <= done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (done_q) begin
      mean_q <= mean_wide[POWER_W-1:0];
      peak_hold_q <= peak_q;
      mean_tag_q <= done_tag_q;
      mean_code_q <= done_code_q;
      mean_scrambled_q <= done_scrambled_q;
      mean_factor_q <= done_factor_q;
    end
  end

  assign stats_firstpath_noise_valid = mean_valid_q;
  assign stats_firstpath_noise = '{tag: mean_tag_q, code: mean_code_q, mean: mean_q};

  // Float32 in two steps, the leading-one search and then the shift
  logic lead_valid_q;
  logic [1:0][POWER_W-1:0] lead_value_q;
  logic [1:0][LEAD_W-1:0] lead_q;
  logic [1:0] lead_zero_q;
  logic float_valid_q;
  code_stats_t float_q;

  // Match flag
  // The factor times the mean is built from four 18 x 16 products in the leading-one stage. The
  // even products and the odd ones do not overlap among themselves, so each set is a plain
  // concatenation, and the float stage takes both from peak x 256 in one three-input sum whose
  // sign is the flag. All of it is exact.
  logic [MATCH_PARTS-1:0][MATCH_PRODUCT_W-1:0] match_product_q;
  logic match_scrambled_q;
  logic [MATCH_W:0] match_even;
  logic [MATCH_W:0] match_odd;
  logic [MATCH_W:0] match_peak;
  logic [MATCH_W:0] match_margin;

  always_ff @(posedge clk) begin
    if (mean_valid_q) begin
      for (int part = 0; part < int'(MATCH_PARTS); part++) begin
        match_product_q[part] <= MATCH_PRODUCT_W'(mean_q[part*MATCH_PART_W+:MATCH_PART_W])
            * MATCH_PRODUCT_W'(mean_factor_q);
      end
      match_scrambled_q <= mean_scrambled_q;
    end
  end

  always_comb begin
    match_even = '0;
    match_odd  = '0;
    for (int part = 0; part < int'(MATCH_PARTS); part += 2) begin
      match_even = match_even | ((MATCH_W + 1)'(match_product_q[part]) << (part * MATCH_PART_W));
      match_odd = match_odd
          | ((MATCH_W + 1)'(match_product_q[part+1]) << ((part + 1) * MATCH_PART_W));
    end
  end

  assign match_peak   = (MATCH_W + 1)'(lead_value_q[1]) << MATCH_SHIFT;
  assign match_margin = match_peak - match_even - match_odd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid_q  <= 1'b0;
      float_valid_q <= 1'b0;
    end else begin
      lead_valid_q  <= mean_valid_q;
      float_valid_q <= lead_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mean_valid_q) begin
      lead_value_q <= {peak_hold_q, mean_q};
      lead_q <= {leading_one(peak_hold_q), leading_one(mean_q)};
      lead_zero_q <= {peak_hold_q == '0, mean_q == '0};
    end
  end

  always_ff @(posedge clk) begin
    if (lead_valid_q) begin
      float_q.noise_mean <= to_float32(lead_value_q[0], lead_q[0], lead_zero_q[0]);
      float_q.peak_power <= to_float32(lead_value_q[1], lead_q[1], lead_zero_q[1]);
      float_q.match <= match_scrambled_q && !match_margin[MATCH_W];
    end
  end

  // Results waiting for their code's last pair
  // The front holds the input while QUEUE_CODES codes have ended and not yet been packed, so the
  // queue never refuses a result.
  logic [OPEN_W-1:0] open_q;
  logic opened;
  // The queue has room for every result by construction; the checker watches push_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_push_ready;
  logic [$clog2(QUEUE_CODES+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign opened = postcorr_stats_valid && postcorr_stats_pair.code_last;
  assign stats_front_full = (open_q == OPEN_W'(QUEUE_CODES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (opened != back_stats_pop) begin
      open_q <= opened ? open_q + 1'b1 : open_q - 1'b1;
    end
  end

  tbs_fifo #(
      .WIDTH($bits(code_stats_t)),
      .DEPTH(QUEUE_CODES)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(float_valid_q),
      .push_ready(queue_push_ready),
      .push_data (float_q),
      .pop_valid (stats_back_valid),
      .pop_ready (back_stats_pop),
      .pop_data  (stats_back_stats),
      .count     (queue_count)
  );

endmodule
