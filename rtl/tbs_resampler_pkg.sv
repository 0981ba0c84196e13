// Internal widths and types of the resampler
package tbs_resampler_pkg;
  import tbs_pkg::*;

  // Timing NCO, in samples with 32 fraction bits
  localparam int unsigned NCO_FRAC_W = 32;
  localparam int unsigned NCO_INT_W = 6;
  localparam int unsigned NCO_W = NCO_INT_W + NCO_FRAC_W;
  localparam int unsigned STEP_W = 35;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned MU_W = 16;

  // Farrow filter
  localparam int unsigned BRANCHES = 4;
  localparam int unsigned TAPS = 8;
  localparam int unsigned COEFF_W = 16;
  localparam int unsigned FIR_W = 29;
  localparam int unsigned FIR_WINDOW = SAMPLES_PER_CYCLE + TAPS - 1;
  localparam int unsigned BRANCH_WINDOW = 2 * SAMPLES_PER_CYCLE + 1;
  localparam int unsigned ONTIME_POS_W = 3;
  localparam int unsigned MIDCHIP_POS_W = 4;
  localparam int unsigned TIME_OFFSET_W = 8;
  localparam int unsigned CLAMP_COUNT_W = 4;
  localparam int unsigned RUN_START_COPIES = 4;
  typedef logic [RUN_START_COPIES-1:0] run_starts_t;

  // Elastic buffer and slip log
  localparam int unsigned ELASTIC_DEPTH = 32;
  localparam int unsigned SLIP_LOG_DEPTH = 8;

  // Where a bin is accumulated, so that two chips of one cycle never meet on one bank
  typedef enum logic [1:0] {
    STORE_EVEN = 2'd0,
    STORE_ODD  = 2'd1,
    STORE_WRAP = 2'd2,
    STORE_NONE = 2'd3
  } storage_e;

  // One chip instant of a beat. Positions index the branch window of the beat, which starts
  // at the last sample of the previous beat
  typedef struct packed {
    logic valid;
    logic [ONTIME_POS_W-1:0] ontime_pos;
    logic [MU_W-1:0] ontime_mu;
    logic [MIDCHIP_POS_W-1:0] midchip_pos;
    logic [MU_W-1:0] midchip_mu;
    logic signed [TIME_OFFSET_W-1:0] time_offset;
  } instant_t;

  // Everything the numberer needs about one valid beat besides the chip values. align marks
  // the beat that takes an acquired alignment, whose bin delta comes both as it is and less N.
  typedef struct packed {
    logic run_start;
    logic gap_before;
    logic [TIME_W-1:0] time_stamp;
    logic [CLIP_COUNT_W-1:0] clip_count;
    logic [CODE_LEN_W-1:0] code_length;
    logic [BIN_IDX_W-1:0] bin_start;
    logic align;
    logic [CODE_LEN_W-1:0] bin_delta;
    logic [CODE_LEN_W-1:0] bin_delta_wrap;
  } beat_info_t;

  typedef struct packed {
    beat_info_t info;
    instant_t [CHIP_LANES-1:0] instant;
  } beat_job_t;

  // A chip leaving the Farrow filter
  typedef struct packed {
    logic valid;
    chip_sample_t ontime;
    chip_sample_t midchip;
    logic signed [TIME_OFFSET_W-1:0] time_offset;
  } farrow_chip_t;

  // A numbered chip offered to the elastic buffer. keep is set for chips of an accepted
  // capture, and only those can enter the buffer
  typedef struct packed {
    logic valid;
    logic keep;
    logic unit_first;
    logic unit_pair;
    storage_e storage;
    logic [PERIOD_W-1:0] period;
    chip_t chip;
  } numbered_chip_t;

  typedef struct packed {
    chip_t chip;
    storage_e storage;
    logic mark_only;
  } elastic_entry_t;

  // A slot tracker: the next slot's run period and keystream position, the position's high half
  // plus one, and the slot before it
  localparam int unsigned POSITION_LOW_W = 32;
  localparam int unsigned POSITION_HIGH_W = KS_POS_W - POSITION_LOW_W;

  typedef struct packed {
    logic [RUN_PERIOD_W-1:0] slot;
    logic [KS_POS_W-1:0] position;
    logic [POSITION_HIGH_W-1:0] position_high_next;
    logic [RUN_PERIOD_W-1:0] previous;
    logic previous_valid;
  } slot_state_t;

endpackage
