// Compressor: record payload beats from the post-correlator's taps
//
// A transfer brings two on-time taps in chip spacing, or four taps in tap order in half-chip
// spacing, and the front finds each tap's exponent and, for block floats, the exponent of every
// 16-tap block while the block waits in a delay line. The back pipeline rounds every mantissa
// exactly once and packs the transfers into 128-bit beats. The statistics watch the on-time taps
// at the input handshake without stalling, so the first-path estimator gets each code's noise
// mean at a fixed latency. Raw output needs more than a beat a cycle and holds the taps back
// through ready.
module tbs_compressor
  import tbs_pkg::*;
  import tbs_compressor_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Only the format, the spacing, the noise windows and the match factor are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  capture_cfg_t  [CONTEXTS-1:0] control_ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         postcorr_compressor_valid,
    output logic                         compressor_postcorr_ready,
    input  tap_pair_t                    postcorr_compressor_taps,
    output logic                         compressor_readout_valid,
    input  logic                         readout_compressor_ready,
    output payload_beat_t                compressor_readout_beat,
    output logic                         compressor_firstpath_noise_valid,
    output noise_result_t                compressor_firstpath_noise
);

  // The statistics queue hands over its result with the data of stage 6 at the earliest, so
  // the pipeline is one stage longer than rounding and formatting alone would need.
  localparam int unsigned LAST_STAGE = 6;
  localparam int unsigned ROUND_STAGE = 2;
  localparam int unsigned FORMAT_STAGE = 3;

  // Context fields
  format_e [CONTEXTS-1:0] context_format;
  tap_spacing_e [CONTEXTS-1:0] context_spacing;
  stats_cfg_t [CONTEXTS-1:0] context_stats;

  for (genvar context_index = 0; context_index < int'(CONTEXTS); context_index++) begin : g_context
    assign context_format[context_index] = control_ctx_cfg[context_index].format;
    assign context_spacing[context_index] = control_ctx_cfg[context_index].tap_spacing;
    assign context_stats[context_index].periodic.start = control_ctx_cfg[context_index].noise_start;
    assign context_stats[context_index].periodic.log2 = control_ctx_cfg[context_index].noise_log2;
    assign context_stats[context_index].scrambled.start =
        BIN_IDX_W'(control_ctx_cfg[context_index].scramble.noise_start);
    assign context_stats[context_index].scrambled.log2 =
        4'(control_ctx_cfg[context_index].scramble.noise_log2);
    assign context_stats[context_index].match_factor =
        control_ctx_cfg[context_index].scramble.match_factor;
  end

  // Front
  logic pair_valid;
  logic pair_pop;
  compressor_pair_t head;
  logic exp_valid;
  logic exp_pop;
  logic [EXP_W-1:0] block_exp;
  logic stats_full;

  tbs_compressor_front u_front (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .control_front_format     (context_format),
      .control_front_spacing    (context_spacing),
      .stats_front_full         (stats_full),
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

  // Statistics
  logic input_fire;
  ontime_pair_t input_pair;
  logic stats_valid;
  logic stats_pop;
  code_stats_t stats;

  assign input_fire = postcorr_compressor_valid && compressor_postcorr_ready;

  always_comb begin
    input_pair.tap = postcorr_compressor_taps.ontime;
    input_pair.index = postcorr_compressor_taps.index;
    input_pair.upper_valid = postcorr_compressor_taps.upper_valid;
    input_pair.code = postcorr_compressor_taps.code;
    input_pair.code_last = postcorr_compressor_taps.code_last;
    input_pair.capture_last = postcorr_compressor_taps.capture_last;
    input_pair.floor_applied = postcorr_compressor_taps.floor_applied;
    input_pair.scrambled = postcorr_compressor_taps.scrambled;
    input_pair.tag = postcorr_compressor_taps.tag;
  end

  tbs_compressor_stats u_stats (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .control_stats_cfg          (context_stats),
      .postcorr_stats_valid       (input_fire),
      .postcorr_stats_pair        (input_pair),
      .stats_front_full           (stats_full),
      .stats_firstpath_noise_valid(compressor_firstpath_noise_valid),
      .stats_firstpath_noise      (compressor_firstpath_noise),
      .stats_back_valid           (stats_valid),
      .back_stats_pop             (stats_pop),
      .stats_back_stats           (stats)
  );

  // Release from the delay line
  // A block-float pair leaves only once its block exponent is queued.
  logic head_block;
  logic releasable;
  logic advance;
  logic packer_valid;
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
    head_mark.spacing = head.spacing;
    head_mark.exp = head_block ? {TAP_LANES{block_exp}} : head.tap_exp;
    head_mark.block_last = head.block_last;
    head_mark.index = head.index;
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
  tap_t [TAP_LANES-1:0] tap_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      tap_q <= head.tap;
    end
  end

  // Rounding
  logic signed [TAP_LANES-1:0][1:0][MANT_W-1:0] mantissa;
  tap_t [ROUND_STAGE:1][TAP_LANES-1:0] raw_q;

  for (genvar lane = 0; lane < int'(TAP_LANES); lane++) begin : g_round
    tbs_compressor_round u_round_i (
        .clk                (clk),
        .back_round_advance (advance),
        .back_round_value   (tap_q[lane].i),
        .back_round_exponent(mark_q[0].exp[lane]),
        .round_back_mantissa(mantissa[lane][0])
    );

    tbs_compressor_round u_round_q (
        .clk                (clk),
        .back_round_advance (advance),
        .back_round_value   (tap_q[lane].q),
        .back_round_exponent(mark_q[0].exp[lane]),
        .round_back_mantissa(mantissa[lane][1])
    );
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      raw_q <= {raw_q[ROUND_STAGE-1:1], tap_q};
    end
  end

  // Formatting
  // tap_t already holds I in its low half and Q above, which is the raw layout. Absent taps
  // arrive as zero with exponent zero, so their words are zero as well.
  logic [PAIR_DATA_W-1:0] formatted;
  logic [TAP_LANES-1:0][FLOAT_W-1:0] float_word;
  logic [TAP_LANES-1:0][2*MANT_W-1:0] block_tap;

  for (genvar lane = 0; lane < int'(TAP_LANES); lane++) begin : g_words
    assign float_word[lane] = {
      1'b0, mark_q[ROUND_STAGE].exp[lane], mantissa[lane][1], mantissa[lane][0]
    };
    assign block_tap[lane] = {mantissa[lane][1], mantissa[lane][0]};
  end

  always_comb begin
    unique case (mark_q[ROUND_STAGE].format)
      FORMAT_RAW: formatted = raw_q[ROUND_STAGE];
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

  // Packing
  // A code's last pair waits for its statistics, which in steady traffic are already queued.
  packer_pair_t packer_pair;

  assign packer_pair.mark = mark_q[LAST_STAGE];
  assign packer_pair.data = data_q[LAST_STAGE];
  assign packer_pair.stats = stats;
  assign packer_valid = stage_valid_q[LAST_STAGE] && (!mark_q[LAST_STAGE].code_last || stats_valid);
  assign stats_pop = packer_take && mark_q[LAST_STAGE].code_last;

  tbs_compressor_packer u_packer (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .back_packer_pair_valid  (packer_valid),
      .packer_back_pair_take   (packer_take),
      .back_packer_pair        (packer_pair),
      .compressor_readout_valid(compressor_readout_valid),
      .readout_compressor_ready(readout_compressor_ready),
      .compressor_readout_beat (compressor_readout_beat)
  );

endmodule
