// Compressor: record payload beats from the post-correlator's on-time taps
//
// Two taps a cycle enter, and the front finds each tap's exponent and, for block floats, the
// exponent of every 16-tap block while the block waits in a delay line. The back pipeline then
// rounds every mantissa exactly once, gathers the per-code noise statistics and packs the pairs
// into 128-bit beats. Every back stage moves on one enable, so a code's statistics reach the
// packer together with its last pair. Raw output needs more than a beat a cycle and holds the
// taps back through ready.
module tbs_compressor
  import tbs_pkg::*;
  import tbs_compressor_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Only the format and the noise window are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  capture_cfg_t  [CONTEXTS-1:0] control_ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         postcorr_compressor_valid,
    output logic                         compressor_postcorr_ready,
    input  tap_pair_t                    postcorr_compressor_taps,
    output logic                         compressor_readout_valid,
    input  logic                         readout_compressor_ready,
    output payload_beat_t                compressor_readout_beat
);

  localparam int unsigned LAST_STAGE = 7;
  localparam int unsigned ROUND_STAGE = 2;
  localparam int unsigned FORMAT_STAGE = 3;

  // Front
  format_e [CONTEXTS-1:0] context_format;
  logic pair_valid;
  logic pair_pop;
  compressor_pair_t head;
  logic exp_valid;
  logic exp_pop;
  logic [EXP_W-1:0] block_exp;

  for (genvar context_index = 0; context_index < int'(CONTEXTS); context_index++) begin : g_format
    assign context_format[context_index] = control_ctx_cfg[context_index].format;
  end

  tbs_compressor_front u_front (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .context_format           (context_format),
      .postcorr_compressor_valid(postcorr_compressor_valid),
      .compressor_postcorr_ready(compressor_postcorr_ready),
      .postcorr_compressor_taps (postcorr_compressor_taps),
      .front_back_pair_valid    (pair_valid),
      .back_front_pair_pop      (pair_pop),
      .front_back_pair          (head),
      .front_back_exp_valid     (exp_valid),
      .back_front_exp_pop       (exp_pop),
      .front_back_exp           (block_exp)
  );

  // Release from the delay line
  // A block-float pair leaves only once its block exponent is queued.
  logic head_block;
  logic releasable;
  logic advance;
  logic packer_take;
  logic [LAST_STAGE:0] stage_valid_q;
  compressor_mark_t head_mark;
  compressor_mark_t [LAST_STAGE:0] mark_q;

  assign head_block = (head.format == FORMAT_BLOCK_FLOAT);
  assign releasable = pair_valid && (!head_block || exp_valid);
  assign advance = !stage_valid_q[LAST_STAGE] || packer_take;
  assign pair_pop = advance && releasable;
  assign exp_pop = pair_pop && head_block && head.block_last;

  always_comb begin
    head_mark.format = head.format;
    head_mark.exp = head_block ? {block_exp, block_exp} : head.tap_exp;
    head_mark.index = head.index;
    head_mark.upper_valid = head.upper_valid;
    head_mark.code = head.code;
    head_mark.code_last = head.code_last;
    head_mark.capture_last = head.capture_last;
    head_mark.floor_applied = head.floor_applied;
    head_mark.tag = head.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (advance) begin
      stage_valid_q <= {stage_valid_q[LAST_STAGE-1:0], pair_pop};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      mark_q <= {mark_q[LAST_STAGE-1:0], head_mark};
    end
  end

  // Stage 0 values
  tap_t [1:0] tap_q;
  logic [BIN_IDX_W-1:0] noise_start_q;
  logic [3:0] noise_log2_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      tap_q <= head.tap;
      noise_start_q <= control_ctx_cfg[head.tag].noise_start;
      noise_log2_q <= control_ctx_cfg[head.tag].noise_log2;
    end
  end

  // Rounding
  logic signed [1:0][1:0][MANT_W-1:0] mantissa;
  tap_t [ROUND_STAGE:1][1:0] raw_q;

  for (genvar lane = 0; lane < 2; lane++) begin : g_round
    tbs_compressor_round u_round_i (
        .clk     (clk),
        .advance (advance),
        .value   (tap_q[lane].i),
        .exponent(mark_q[0].exp[lane]),
        .mantissa(mantissa[lane][0])
    );

    tbs_compressor_round u_round_q (
        .clk     (clk),
        .advance (advance),
        .value   (tap_q[lane].q),
        .exponent(mark_q[0].exp[lane]),
        .mantissa(mantissa[lane][1])
    );
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      raw_q <= {raw_q[ROUND_STAGE-1:1], tap_q};
    end
  end

  // Formatting
  // tap_t already holds I in its low half and Q above, which is the raw layout.
  logic [PAIR_DATA_W-1:0] formatted;
  logic [1:0][FLOAT_W-1:0] float_word;
  logic [1:0][BLOCK_PAIR_W/2-1:0] block_tap;

  for (genvar lane = 0; lane < 2; lane++) begin : g_words
    logic present;
    assign present = (lane == 0) || mark_q[ROUND_STAGE].upper_valid;
    assign float_word[lane] = present
        ? {1'b0, mark_q[ROUND_STAGE].exp[lane], mantissa[lane][1], mantissa[lane][0]} : '0;
    assign block_tap[lane] = present ? {mantissa[lane][1], mantissa[lane][0]} : '0;
  end

  always_comb begin
    unique case (mark_q[ROUND_STAGE].format)
      FORMAT_RAW: begin
        formatted = {
          mark_q[ROUND_STAGE].upper_valid ? raw_q[ROUND_STAGE][1] : tap_t'('0),
          raw_q[ROUND_STAGE][0]
        };
      end
      FORMAT_TAP_FLOAT: formatted = PAIR_DATA_W'(float_word);
      default: formatted = PAIR_DATA_W'(block_tap);
    endcase
  end

  logic [LAST_STAGE:FORMAT_STAGE][PAIR_DATA_W-1:0] data_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      data_q[FORMAT_STAGE] <= formatted;
      for (int stage = FORMAT_STAGE + 1; stage <= int'(LAST_STAGE); stage++) begin
        data_q[stage] <= data_q[stage-1];
      end
    end
  end

  // Statistics
  packer_pair_t packer_pair;

  tbs_compressor_stats u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .pair_valid (stage_valid_q[0]),
      .tap        (tap_q),
      .upper_valid(mark_q[0].upper_valid),
      .index      (mark_q[0].index),
      .noise_start(noise_start_q),
      .noise_log2 (noise_log2_q),
      .noise_mean (packer_pair.noise_mean),
      .peak_power (packer_pair.peak_power)
  );

  // Packing
  assign packer_pair.mark = mark_q[LAST_STAGE];
  assign packer_pair.data = data_q[LAST_STAGE];

  tbs_compressor_packer u_packer (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pair_valid              (stage_valid_q[LAST_STAGE]),
      .pair_take               (packer_take),
      .pair                    (packer_pair),
      .compressor_readout_valid(compressor_readout_valid),
      .readout_compressor_ready(readout_compressor_ready),
      .compressor_readout_beat (compressor_readout_beat)
  );

endmodule
