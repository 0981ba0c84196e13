// Shared widths, formats and interface types of the Tabernas-UWB baseband
package tbs_pkg;

  // Clocking and sample rates
  localparam int unsigned SAMPLES_PER_CYCLE = 4;
  localparam int unsigned CHIP_LANES = 3;
  localparam int unsigned TIME_COUNTS_PER_CYCLE = 128;
  localparam int unsigned TIME_COUNTS_PER_SAMPLE = 32;

  // Converter and chip samples
  localparam int unsigned ADC_W = 8;
  localparam int unsigned CHIP_W = 10;
  localparam int signed CHIP_MAX = 511;
  localparam int signed CHIP_MIN = -511;
  localparam int unsigned CLIP_COUNT_W = 5;

  // Accumulation and correlation
  localparam int unsigned BIN_W = 26;
  localparam int unsigned TAP_W = 36;
  localparam int unsigned CODE_LEN_MIN = 15;
  localparam int unsigned CODE_LEN_MAX = 1024;
  localparam int unsigned BIN_IDX_W = 10;
  localparam int unsigned CODE_LEN_W = 11;
  localparam int unsigned PAIR_IDX_W = 9;
  localparam int unsigned PERIOD_W = 17;
  localparam int unsigned PERIODS_MAX = 65536;
  localparam int unsigned MISSED_COUNT_W = 15;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_IDX_W = 2;
  localparam int unsigned CODE_COUNT_W = 3;
  localparam int unsigned LANES = 128;
  localparam int unsigned BUFFERS = 2;

  // Compression
  localparam int unsigned MANT_W = 13;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned BLOCK_TAPS = 16;

  // Secure ranging: scrambled captures, the keystream and the live correlator
  localparam int unsigned LIVE_LANES = 64;
  localparam int unsigned LIVE_PAIRS = LIVE_LANES / 2;
  localparam int unsigned LIVE_PAIR_IDX_W = 5;
  localparam int unsigned KS_POS_W = 64;
  localparam int unsigned KS_BLOCK_W = 128;
  localparam int unsigned KS_BIT_W = 7;
  localparam int unsigned KS_CHIPS_PER_CYCLE = 4;
  localparam int unsigned RUN_PERIOD_W = 48;
  localparam int unsigned RUN_PERIOD_LOW_W = 8;
  localparam int unsigned PATTERN_COUNT_W = 8;
  localparam int unsigned GUARD_W = 7;
  localparam int unsigned PATTERN_PERIOD_W = 26;
  localparam int unsigned BURST_CHIPS_W = 27;
  localparam int unsigned SCRAMBLE_HOLD_CYCLES = 128;
  // A scrambler commit reaches the keystream no sooner than this many cycles after a hold's end
  localparam int unsigned SCRAMBLE_SETTLE_CYCLES = 8;

  // Time, capture contexts and the bus
  localparam int unsigned TIME_W = 64;
  localparam int unsigned CONTEXTS = 8;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIL_ADDR_W = 16;

  // LFSR and code memory
  localparam int unsigned LFSR_W = 10;
  localparam int unsigned LFSR_DEGREE_MIN = 4;
  localparam int unsigned CODE_MEM_CHIPS = 1024;
  localparam int unsigned CODE_MEM_WORDS = 64;
  localparam int unsigned CODE_MEM_ADDR_W = 6;

  // Two-bit code chip, the same encoding in the code memory and on every code stream
  typedef enum logic [1:0] {
    CHIP_ZERO = 2'b00,
    CHIP_PLUS = 2'b01,
    CHIP_RESERVED = 2'b10,
    CHIP_MINUS = 2'b11
  } code_chip_e;

  typedef enum logic [1:0] {
    SLOT_MSEQ   = 2'd0,
    SLOT_GOLD   = 2'd1,
    SLOT_MEMORY = 2'd2,
    SLOT_UNUSED = 2'd3
  } slot_kind_e;

  typedef enum logic [1:0] {
    FORMAT_RAW = 2'd0,
    FORMAT_TAP_FLOAT = 2'd1,
    FORMAT_BLOCK_FLOAT = 2'd2,
    FORMAT_RESERVED = 2'd3
  } format_e;

  typedef enum logic {
    MODE_SHARED_REF = 1'b0,
    MODE_TRACKING   = 1'b1
  } mode_e;

  // Tap spacing of a record: chip-spaced on-time taps, or on-time and mid-chip taps interleaved
  typedef enum logic {
    SPACING_CHIP = 1'b0,
    SPACING_HALF = 1'b1
  } tap_spacing_e;

  // Kind of a capture: an average of a periodic code, or a live correlation of a scrambled burst
  typedef enum logic {
    KIND_PERIODIC  = 1'b0,
    KIND_SCRAMBLED = 1'b1
  } capture_kind_e;

  typedef enum logic [1:0] {
    RUN_SINGLE = 2'd0,
    RUN_COUNTED = 2'd1,
    RUN_CONTINUOUS = 2'd2,
    RUN_RESERVED = 2'd3
  } run_kind_e;

  // Samples
  typedef struct packed {
    logic signed [ADC_W-1:0] q;
    logic signed [ADC_W-1:0] i;
  } adc_sample_t;

  typedef struct packed {
    logic signed [CHIP_W-1:0] q;
    logic signed [CHIP_W-1:0] i;
  } chip_sample_t;

  // One cycle of the sample chain. run_start marks the beat whose sample 0 is chip 0 of a new run,
  // and time is the timestamp of sample 0 at the converter port
  typedef struct packed {
    logic valid;
    logic run_start;
    logic [TIME_W-1:0] time_stamp;
    logic [CLIP_COUNT_W-1:0] clip_count;
    chip_sample_t [SAMPLES_PER_CYCLE-1:0] sample;
  } sample_beat_t;

  // One numbered chip, as the elastic buffer hands it to the accumulator
  typedef struct packed {
    chip_sample_t ontime;
    chip_sample_t midchip;
    logic [BIN_IDX_W-1:0] bin;
    logic period_start;
    logic capture_start;
    logic capture_end;
    logic scrambled;
    logic no_context;
    logic [TAG_W-1:0] tag;
  } chip_t;

  typedef struct packed {
    logic signed [BIN_W-1:0] q;
    logic signed [BIN_W-1:0] i;
  } bin_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] q;
    logic signed [TAP_W-1:0] i;
  } tap_t;

  // LFSR of degree 4..10. Bit j of taps and seed belongs to stage j, stage degree-1 is the output
  typedef struct packed {
    logic [3:0] degree;
    logic [LFSR_W-1:0] taps;
    logic [LFSR_W-1:0] seed;
  } lfsr_cfg_t;

  typedef struct packed {
    slot_kind_e kind;
    lfsr_cfg_t lfsr_a;
    lfsr_cfg_t lfsr_b;
    logic [BIN_IDX_W-1:0] mem_base;
  } slot_cfg_t;

  // Pattern and window of scrambled captures (capture level, committed with the scrambler hold).
  // guard_periods, pattern_periods and burst_chips are derived by the commit, never written, and
  // epoch toggles at every commit that changes a scrambler field, so that a keystream names its set
  typedef struct packed {
    logic epoch;
    logic enable;
    logic [PATTERN_COUNT_W-1:0] periodic_count;
    logic [PERIOD_W-1:0] burst_periods;
    logic [GUARD_W-1:0] guard_periods;
    logic [PATTERN_PERIOD_W-1:0] pattern_periods;
    logic [BURST_CHIPS_W-1:0] burst_chips;
    logic [RUN_PERIOD_W-1:0] anchor;
    logic [BIN_IDX_W-1:0] window_start;
    logic [5:0] noise_start;
    logic [2:0] noise_log2;
    logic [15:0] match_factor;
    logic [KS_BLOCK_W-1:0] counter;
  } scramble_cfg_t;

  // Configuration of one capture, committed by software and loaded into a context at capture start
  typedef struct packed {
    mode_e mode;
    logic [CODE_LEN_W-1:0] code_length;
    logic [CODE_COUNT_W-1:0] code_count;
    logic [PERIOD_W-1:0] periods;
    format_e format;
    logic [SLOTS-1:0] floor_removal;
    logic [BIN_IDX_W-1:0] bin_offset;
    logic [BIN_IDX_W-1:0] noise_start;
    logic [3:0] noise_log2;
    logic [15:0] fp_threshold;
    logic [6:0] fp_window;
    tap_spacing_e tap_spacing;
    scramble_cfg_t scramble;
  } capture_cfg_t;

  // Run configuration: a committed change of any of these ends the run and restarts it
  typedef struct packed {
    mode_e mode;
    logic [CODE_LEN_W-1:0] code_length;
    logic [31:0] carrier_freq;
    logic [31:0] carrier_phase;
    logic [34:0] timing_step;
    logic [31:0] timing_phase;
    logic [3:0] dc_shift;
    logic signed [11:0] dc_offset_i;
    logic signed [11:0] dc_offset_q;
    logic [4:0] stat_log2_window;
    slot_cfg_t [SLOTS-1:0] slot;
  } run_cfg_t;

  // Per-capture status gathered while a capture runs
  typedef struct packed {
    logic [31:0] sequence_number;
    logic [TIME_W-1:0] timestamp;
    logic [PERIOD_W-1:0] periods_done;
    logic [15:0] slip_count;
    logic [31:0] clip_count;
    logic [15:0] dropped_before;
    logic [MISSED_COUNT_W-1:0] missed_periods;
    logic miss_run;
    logic lock_lost;
    logic sample_gap;
    logic ended;
    capture_kind_e kind;
    logic [KS_BLOCK_W-1:0] ks_block;
    logic [KS_BIT_W-1:0] ks_bit;
  } capture_status_t;

  // Post-correlator tap stream: two on-time and two mid-chip taps a cycle, in tap order
  typedef struct packed {
    tap_t [1:0] ontime;
    tap_t [1:0] midchip;
    logic [BIN_IDX_W-1:0] index;
    logic upper_valid;
    logic [SLOT_IDX_W-1:0] code;
    logic code_last;
    logic capture_last;
    logic floor_applied;
    logic scrambled;
    logic [TAG_W-1:0] tag;
  } tap_pair_t;

  // Compressor payload stream, one 128-bit record beat; stats are valid on the code's last beat
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [SLOT_IDX_W-1:0] code;
    logic code_last;
    logic capture_last;
    logic floor_applied;
    logic [TAG_W-1:0] tag;
    logic [31:0] noise_mean;
    logic [31:0] peak_power;
    logic match;
  } payload_beat_t;

  // Noise mean of one code's on-time tap power, from the compressor's statistics
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_IDX_W-1:0] code;
    logic [2*TAP_W-1:0] mean;
  } noise_result_t;

  // First-path result of one code. Every code of a capture gets one, computed low when the
  // estimator found no path or could not keep up
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_IDX_W-1:0] code;
    logic computed;
    logic [TIME_W-1:0] toa;
  } toa_result_t;

  // Capture events, each tagged with the capture it belongs to
  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
  } capture_mark_t;

  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [TIME_W-1:0] timestamp;
    capture_kind_e kind;
    logic epoch;
    logic [KS_POS_W-1:0] position;
  } capture_start_t;

  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [PERIOD_W-1:0] periods_done;
  } capture_end_t;

  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [PERIOD_W-1:0] period;
    logic [BIN_IDX_W-1:0] bin;
  } capture_slip_t;

  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [CLIP_COUNT_W-1:0] count;
  } capture_clip_t;

  // A scrambled capture's start as the numberer decides it, sent ahead of its first chip to the
  // live correlator. no_context is set when the capture took no context (dropped): its chips still
  // come, so that the code line keeps its place, and its result is discarded
  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic no_context;
    logic epoch;
    logic [CODE_LEN_W-1:0] code_length;
    logic [BIN_IDX_W-1:0] window_start;
    logic [BURST_CHIPS_W-1:0] burst_chips;
    logic [KS_POS_W-1:0] position;
  } scrambled_start_t;

  // Position of the next slot's capture under the scrambler set that the next scrambled capture
  // will use: the keystream prepares its first blocks from it
  typedef struct packed {
    logic valid;
    logic [KS_POS_W-1:0] position;
  } keystream_next_t;

  // Free-running converter statistics
  typedef struct packed {
    logic [39:0] power;
    logic [ADC_W-1:0] peak;
    logic [31:0] clip_total;
    logic signed [11:0] dc_i;
    logic signed [11:0] dc_q;
  } ingress_stats_t;

  // Acquisition and tracking
  localparam int unsigned ACQ_LANES = 32;
  localparam int unsigned ACQ_SEGMENT_CHIPS = 31;
  localparam int unsigned ACQ_FIRST_SLOT = 32;
  localparam int unsigned ACQ_GAP_SLOTS = 32;
  localparam int unsigned ACQ_SLIP_CHIPS = 16;
  localparam int unsigned ACQ_ENERGY_W = 33;
  localparam int unsigned ACQ_NOISE_W = 42;
  localparam int unsigned ACQ_PHASE_W = 11;
  localparam int unsigned PROMPT_POWER_W = 42;
  localparam int unsigned TRACK_LOG2_PERIODS_MAX = 7;
  localparam int unsigned FINGER_W = 28;
  localparam int unsigned CORDIC_W = 16;
  localparam int unsigned CORDIC_ITERATIONS = 16;
  localparam int unsigned TRACK_LOCK_UPDATES = 4;

  typedef enum logic [1:0] {
    ACQ_IDLE   = 2'd0,
    ACQ_SEARCH = 2'd1,
    ACQ_VERIFY = 2'd2,
    ACQ_LOCKED = 2'd3
  } acq_state_e;

  typedef enum logic [1:0] {
    TRACK_OFF = 2'd0,
    TRACK_FLL = 2'd1,
    TRACK_PULL = 2'd2,
    TRACK_LOCKED = 2'd3
  } track_stage_e;

  // Acquisition settings (ACQ_CONTROL, ACQ_DETECT, ACQ_BIT, ACQ_COUNTS), run level
  typedef struct packed {
    logic [3:0]  segments;
    logic [15:0] detect_factor;
    logic [15:0] bit_factor;
    logic [7:0]  lock_count;
    logic [7:0]  loss_count;
    logic [3:0]  noise_shift;
  } acq_cfg_t;

  // Loop settings (TRACK_CONTROL, PLL_GAINS, DLL_GAINS, FLL_GAIN, LOCK_THRESHOLD), run level
  typedef struct packed {
    logic [3:0] log2_periods;
    logic fll_enable;
    logic [4:0] pll_proportional;
    logic [4:0] pll_integral;
    logic [4:0] dll_proportional;
    logic [4:0] dll_integral;
    logic [4:0] fll_shift;
    logic [15:0] carrier_threshold;
    logic [15:0] code_threshold;
  } track_cfg_t;

  typedef struct packed {
    acq_cfg_t   acq;
    track_cfg_t track;
  } loop_cfg_t;

  // Acquired alignment, one cycle. half_sample moves every later chip instant one sample later,
  // and bin_delta is added modulo N to the bin of every later chip
  typedef struct packed {
    logic valid;
    logic half_sample;
    logic [BIN_IDX_W-1:0] bin_delta;
  } acq_align_t;

  // One chip of the resampler's stream as tracking sees it, ahead of the elastic buffer.
  // code_phase is (bin - D) mod N, the chip's index in the code, and aligned is set on chips
  // numbered after the run's acquired alignment took effect. capture names the capture that
  // holds the chip, valid only inside a capture that took a context
  typedef struct packed {
    logic valid;
    logic aligned;
    chip_sample_t ontime;
    chip_sample_t midchip;
    logic [BIN_IDX_W-1:0] code_phase;
    logic scrambled;
    logic [RUN_PERIOD_LOW_W-1:0] run_period_low;
    capture_mark_t capture;
  } track_chip_t;

  // Prompt power of one code period, for the loss count, with the capture of its last chip
  typedef struct packed {
    logic valid;
    logic [PROMPT_POWER_W-1:0] power;
    logic [RUN_PERIOD_LOW_W-1:0] run_period_low;
    capture_mark_t capture;
  } prompt_power_t;

  // Bit-threshold decision of one period in lock. in_capture is set when its last chip lies in a
  // capture that took a context, and tag names that capture
  typedef struct packed {
    logic valid;
    logic in_capture;
    logic [TAG_W-1:0] tag;
    logic miss;
    logic [RUN_PERIOD_LOW_W-1:0] run_period_low;
  } period_decision_t;

  typedef struct packed {
    acq_state_e state;
    logic [7:0] run_count;
    logic [ACQ_PHASE_W-1:0] phase;
    logic [31:0] noise;
    logic [31:0] dwells;
    logic [15:0] detections;
    logic [15:0] misses;
  } acq_status_t;

  typedef struct packed {
    track_stage_e stage;
    logic carrier_lock;
    logic code_lock;
    logic signed [31:0] freq;
    logic signed [31:0] rate;
    logic signed [15:0] phase_error;
    logic signed [15:0] code_error;
  } track_status_t;

  // Accumulator read port latency seen by the post-correlator
  localparam int unsigned ACC_READ_LATENCY = 3;

  // Ring configuration seen by the readout
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [23:0] stride;
    logic [15:0] count;
    logic [15:0] consumer;
  } ring_cfg_t;

  // Header beats of a record: two fixed beats and one per code
  localparam int unsigned HEADER_FIXED_BEATS = 2;
  localparam int unsigned SCRAMBLED_HEADER_FIXED_BEATS = 3;
  localparam int unsigned RAW_GROUP_TAPS = 16;
  localparam int unsigned RAW_GROUP_BEATS = 9;
  localparam int unsigned TAP_FLOAT_PER_BEAT = 4;
  localparam int unsigned BLOCK_GROUP_BEATS = 4;

  // Header flags, bit positions in header word 3
  localparam int unsigned FLAG_LOCK_LOST = 0;
  localparam int unsigned FLAG_SAMPLE_GAP = 1;
  localparam int unsigned FLAG_SLIPS = 2;
  localparam int unsigned FLAG_CAPTURES_DROPPED = 3;
  localparam int unsigned FLAG_RECORDS_DISCARDED = 4;
  localparam int unsigned FLAG_BUS_ERROR = 5;
  localparam int unsigned FLAG_TOA_NOT_COMPUTED = 6;
  localparam int unsigned FLAG_FLOOR_NOT_APPLIED = 7;
  localparam int unsigned FLAG_MISS_RUN = 8;

  // Header beat 0 fields of a scrambled record
  localparam int unsigned HEADER_KIND_BIT = 58;
  localparam int unsigned HEADER_MATCH_BIT = 59;
  localparam int unsigned HEADER_KS_BIT_LSB = 105;

endpackage
