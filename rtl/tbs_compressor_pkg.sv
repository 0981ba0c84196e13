// Types shared by the compressor's submodules
package tbs_compressor_pkg;

  import tbs_pkg::*;

  // Exponent search: a value needs e > s when its mantissa does not fit at step s
  localparam int unsigned EXP_STEPS = 24;

  // A transfer carries up to four taps in tap order, two in chip spacing
  localparam int unsigned TAP_LANES = 4;
  localparam int unsigned PAIR_DATA_W = TAP_LANES * 2 * TAP_W;
  localparam int unsigned BLOCK_PAIRS = BLOCK_TAPS / 2;
  localparam int unsigned BLOCK_PAIRS_HALF = BLOCK_TAPS / TAP_LANES;
  localparam int unsigned BLOCK_PAIR_W = 4 * MANT_W;
  localparam int unsigned BLOCK_W = BLOCK_TAPS * 2 * MANT_W;
  localparam int unsigned FLOAT_W = 32;
  localparam int unsigned POWER_W = 2 * TAP_W;
  localparam int unsigned MATCH_FACTOR_W = 16;
  localparam int unsigned MATCH_SHIFT = 8;

  // The on-time half of a tap pair
  typedef struct packed {
    tap_t [1:0] tap;
    logic [BIN_IDX_W-1:0] index;
    logic upper_valid;
    logic [SLOT_IDX_W-1:0] code;
    logic code_last;
    logic capture_last;
    logic floor_applied;
    logic scrambled;
    logic [TAG_W-1:0] tag;
  } ontime_pair_t;

  // A transfer in tap order: R[t], R[t+1] in chip spacing, R[t], M[t], R[t+1], M[t+1] in
  // half-chip spacing, absent taps zero
  typedef struct packed {
    tap_t [TAP_LANES-1:0] tap;
    tap_spacing_e spacing;
    logic [BIN_IDX_W-1:0] index;
    logic [SLOT_IDX_W-1:0] code;
    logic code_last;
    logic capture_last;
    logic floor_applied;
    logic [TAG_W-1:0] tag;
  } lane_pair_t;

  // One transfer leaving the delay line, with the exponent of each tap
  typedef struct packed {
    tap_t [TAP_LANES-1:0] tap;
    logic [TAP_LANES-1:0][EXP_W-1:0] tap_exp;
    logic block_last;
    format_e format;
    tap_spacing_e spacing;
    logic [BIN_IDX_W-1:0] index;
    logic [SLOT_IDX_W-1:0] code;
    logic code_last;
    logic capture_last;
    logic floor_applied;
    logic [TAG_W-1:0] tag;
  } compressor_pair_t;

  // Pair position and marks that travel beside the data through the back pipeline
  typedef struct packed {
    format_e format;
    tap_spacing_e spacing;
    logic [TAP_LANES-1:0][EXP_W-1:0] exp;
    logic block_last;
    logic [BIN_IDX_W-1:0] index;
    logic [SLOT_IDX_W-1:0] code;
    logic code_last;
    logic capture_last;
    logic floor_applied;
    logic [TAG_W-1:0] tag;
  } compressor_mark_t;

  // Noise window of one context
  typedef struct packed {
    logic [BIN_IDX_W-1:0] start;
    logic [3:0] log2;
  } noise_window_t;

  // Statistics settings of one context: the periodic noise window, and the noise window and match
  // factor of a scrambled capture
  typedef struct packed {
    noise_window_t periodic;
    noise_window_t scrambled;
    logic [MATCH_FACTOR_W-1:0] match_factor;
  } stats_cfg_t;

  // Statistics of one code as the header carries them
  typedef struct packed {
    logic [FLOAT_W-1:0] noise_mean;
    logic [FLOAT_W-1:0] peak_power;
    logic match;
  } code_stats_t;

  // A formatted pair as the packer takes it; stats are read on the code's last pair only
  typedef struct packed {
    compressor_mark_t mark;
    logic [PAIR_DATA_W-1:0] data;
    code_stats_t stats;
  } packer_pair_t;

endpackage
