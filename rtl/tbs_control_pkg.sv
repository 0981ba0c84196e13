// Register map, configuration sets and sequencer states of the control unit
package tbs_control_pkg;

  import tbs_pkg::*;

  // Identification
  localparam logic [31:0] BLOCK_ID = 32'h5442_5355;
  localparam logic [15:0] VERSION_MAJOR = 16'd1;
  localparam logic [15:0] VERSION_MINOR = 16'd2;
  localparam logic [31:0] BLOCK_VERSION = {VERSION_MAJOR, VERSION_MINOR};

  // Register offsets
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0004;
  localparam logic [15:0] ADDR_CTRL = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] ADDR_RUN_CONTROL = 16'h0018;
  localparam logic [15:0] ADDR_CAPTURE_COUNT = 16'h001C;
  localparam logic [15:0] ADDR_TIME_LO = 16'h0020;
  localparam logic [15:0] ADDR_TIME_HI = 16'h0024;
  localparam logic [15:0] ADDR_TRIGGER_TIME_LO = 16'h0028;
  localparam logic [15:0] ADDR_TRIGGER_TIME_HI = 16'h002C;
  localparam logic [15:0] ADDR_CAPTURES_STARTED = 16'h0030;
  localparam logic [15:0] ADDR_CAPTURES_DROPPED = 16'h0034;
  localparam logic [15:0] ADDR_RECORDS_PUBLISHED = 16'h0038;
  localparam logic [15:0] ADDR_RECORDS_DISCARDED = 16'h003C;
  localparam logic [15:0] ADDR_SLIP_TOTAL = 16'h0040;
  localparam logic [15:0] ADDR_SLIP_LAST = 16'h0044;
  localparam logic [15:0] ADDR_DC_CONTROL = 16'h0048;
  localparam logic [15:0] ADDR_STAT_POWER_LO = 16'h0050;
  localparam logic [15:0] ADDR_STAT_POWER_HI = 16'h0054;
  localparam logic [15:0] ADDR_STAT_PEAK = 16'h0058;
  localparam logic [15:0] ADDR_CLIP_TOTAL = 16'h005C;
  localparam logic [15:0] ADDR_STAT_DC = 16'h0060;
  localparam logic [15:0] ADDR_STAT_WINDOW = 16'h0064;
  localparam logic [15:0] ADDR_MODE = 16'h0100;
  localparam logic [15:0] ADDR_CODE_LENGTH = 16'h0104;
  localparam logic [15:0] ADDR_CODE_COUNT = 16'h0108;
  localparam logic [15:0] ADDR_PERIODS = 16'h010C;
  localparam logic [15:0] ADDR_FORMAT = 16'h0110;
  localparam logic [15:0] ADDR_FLOOR_REMOVAL = 16'h0114;
  localparam logic [15:0] ADDR_BIN_OFFSET = 16'h0118;
  localparam logic [15:0] ADDR_NOISE_WINDOW = 16'h011C;
  localparam logic [15:0] ADDR_CARRIER_FREQ = 16'h0120;
  localparam logic [15:0] ADDR_CARRIER_PHASE = 16'h0124;
  localparam logic [15:0] ADDR_TIMING_STEP_LO = 16'h0128;
  localparam logic [15:0] ADDR_TIMING_STEP_HI = 16'h012C;
  localparam logic [15:0] ADDR_TIMING_PHASE = 16'h0130;
  localparam logic [15:0] ADDR_DC_SHIFT = 16'h0134;
  localparam logic [15:0] ADDR_DC_OFFSET = 16'h0138;
  localparam logic [15:0] ADDR_FP_CONTROL = 16'h0140;
  localparam logic [15:0] ADDR_TAP_SPACING = 16'h0144;
  localparam logic [15:0] ADDR_SCR_CONTROL = 16'h0148;
  localparam logic [15:0] ADDR_SCR_BURST = 16'h014C;
  localparam logic [15:0] ADDR_SCR_WINDOW = 16'h0150;
  localparam logic [15:0] ADDR_SCR_MATCH = 16'h0154;
  localparam logic [15:0] ADDR_SCR_ANCHOR_LO = 16'h0158;
  localparam logic [15:0] ADDR_SCR_ANCHOR_HI = 16'h015C;
  localparam logic [15:0] ADDR_ACQ_CONTROL = 16'h0160;
  localparam logic [15:0] ADDR_ACQ_DETECT = 16'h0164;
  localparam logic [15:0] ADDR_ACQ_BIT = 16'h0168;
  localparam logic [15:0] ADDR_ACQ_COUNTS = 16'h016C;
  localparam logic [15:0] ADDR_ACQ_STATUS = 16'h0170;
  localparam logic [15:0] ADDR_ACQ_PHASE = 16'h0174;
  localparam logic [15:0] ADDR_ACQ_NOISE = 16'h0178;
  localparam logic [15:0] ADDR_ACQ_DWELLS = 16'h017C;
  localparam logic [15:0] ADDR_TRACK_CONTROL = 16'h0180;
  localparam logic [15:0] ADDR_PLL_GAINS = 16'h0184;
  localparam logic [15:0] ADDR_DLL_GAINS = 16'h0188;
  localparam logic [15:0] ADDR_FLL_GAIN = 16'h018C;
  localparam logic [15:0] ADDR_LOCK_THRESHOLD = 16'h0190;
  localparam logic [15:0] ADDR_ACQ_EVENTS = 16'h0194;
  localparam logic [15:0] ADDR_TRACK_STATUS = 16'h0198;
  localparam logic [15:0] ADDR_TRACK_FREQ = 16'h019C;
  localparam logic [15:0] ADDR_TRACK_RATE = 16'h01A0;
  localparam logic [15:0] ADDR_TRACK_ERRORS = 16'h01A4;
  localparam logic [15:0] ADDR_SCR_KEY_BASE = 16'h01B0;
  localparam logic [15:0] ADDR_SCR_COUNTER_BASE = 16'h01C0;
  localparam logic [15:0] ADDR_RUN_PERIOD_LO = 16'h01D0;
  localparam logic [15:0] ADDR_RUN_PERIOD_HI = 16'h01D4;
  localparam logic [15:0] ADDR_MISS_RUN_START_LO = 16'h01D8;
  localparam logic [15:0] ADDR_MISS_RUN_START_HI = 16'h01DC;
  localparam logic [15:0] ADDR_MISS_RUN_LENGTH = 16'h01E0;
  localparam logic [15:0] ADDR_SLOT_BASE = 16'h0200;
  localparam logic [15:0] ADDR_RING_BASE_LO = 16'h0300;
  localparam logic [15:0] ADDR_RING_BASE_HI = 16'h0304;
  localparam logic [15:0] ADDR_RING_STRIDE = 16'h0308;
  localparam logic [15:0] ADDR_RING_COUNT = 16'h030C;
  localparam logic [15:0] ADDR_RING_PRODUCER = 16'h0310;
  localparam logic [15:0] ADDR_RING_CONSUMER = 16'h0314;
  localparam logic [15:0] ADDR_CODE_MEM = 16'h1000;

  // Slot registers, 16 bytes a slot
  localparam logic [1:0] SLOT_REG_KIND = 2'd0;
  localparam logic [1:0] SLOT_REG_LFSR_A = 2'd1;
  localparam logic [1:0] SLOT_REG_LFSR_B = 2'd2;
  localparam logic [1:0] SLOT_REG_MEM_BASE = 2'd3;

  // CTRL bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_STOP = 1;
  localparam int unsigned CTRL_ABORT = 2;
  localparam int unsigned CTRL_COMMIT = 3;
  localparam int unsigned CTRL_ARM = 4;
  localparam int unsigned CTRL_DISARM = 5;
  localparam int unsigned CTRL_RING_INIT = 6;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_BITS = 11;
  localparam int unsigned IRQ_RECORD = 0;
  localparam int unsigned IRQ_DISCARD = 1;
  localparam int unsigned IRQ_DROP = 2;
  localparam int unsigned IRQ_BUS_ERROR = 3;
  localparam int unsigned IRQ_FATAL = 4;
  localparam int unsigned IRQ_LOCK_LOST = 5;
  localparam int unsigned IRQ_SLIP = 6;
  localparam int unsigned IRQ_COMMIT_ERROR = 7;
  localparam int unsigned IRQ_TRIGGER = 8;
  localparam int unsigned IRQ_RUN_DONE = 9;
  localparam int unsigned IRQ_MISS_RUN = 10;

  // Record size in 16-byte beats, wide enough for any shadow set
  localparam int unsigned RECORD_SIZE_W = 14;

  // Scrambled record: three fixed header beats, one per-code beat and a 64-tap window
  localparam int unsigned SCRAMBLED_RAW_BEATS = SCRAMBLED_HEADER_FIXED_BEATS + 1 + 36;
  localparam int unsigned SCRAMBLED_RAW_HALF_BEATS = SCRAMBLED_HEADER_FIXED_BEATS + 1 + 72;
  localparam int unsigned SCRAMBLED_FLOAT_BEATS = SCRAMBLED_HEADER_FIXED_BEATS + 1 + 16;
  localparam int unsigned SCRAMBLED_FLOAT_HALF_BEATS = SCRAMBLED_HEADER_FIXED_BEATS + 1 + 32;

  // Scrambler register fields, shadowed and committed as one set
  localparam int unsigned WINDOW_TAP_W = 6;
  localparam int unsigned NOISE_LOG2_W = 3;
  localparam int unsigned MATCH_W = 16;
  localparam int unsigned KEY_W = 128;
  // A * P + P_S, the pattern length before its guard periods
  localparam int unsigned PATTERN_BASE_W = PATTERN_PERIOD_W - 1;

  // Miss-run report
  localparam int unsigned MISS_LENGTH_W = 16;
  localparam int unsigned MISS_COUNT_W = 16;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Sequencer states, encoded as in STATUS[14:12]
  typedef enum logic [2:0] {
    SEQ_CLEAR = 3'd0,
    SEQ_IDLE = 3'd1,
    SEQ_PENDING = 3'd2,
    SEQ_ACQUIRE = 3'd3,
    SEQ_PULL_IN = 3'd4,
    SEQ_RUN = 3'd5,
    SEQ_STOPPING = 3'd6,
    SEQ_RESTART = 3'd7
  } seq_state_e;

  // Run-level registers: a committed change restarts the run
  typedef struct packed {
    mode_e mode;
    logic [CODE_LEN_W-1:0] code_length;
    logic [BIN_IDX_W-1:0] bin_offset;
    logic [31:0] carrier_freq;
    logic [31:0] carrier_phase;
    logic [34:0] timing_step;
    logic [31:0] timing_phase;
    logic [3:0] dc_shift;
    logic [11:0] dc_offset_i;
    logic [11:0] dc_offset_q;
    logic [3:0] acq_segments;
    logic [15:0] acq_detect;
    logic [15:0] acq_bit;
    logic [7:0] acq_lock_count;
    logic [7:0] acq_loss_count;
    logic [3:0] acq_noise_shift;
    logic [3:0] track_log2_periods;
    logic track_fll_enable;
    logic [4:0] pll_proportional;
    logic [4:0] pll_integral;
    logic [4:0] dll_proportional;
    logic [4:0] dll_integral;
    logic [4:0] fll_shift;
    logic [15:0] lock_threshold;
    logic [15:0] code_threshold;
    slot_cfg_t [SLOTS-1:0] slot;
  } run_regs_t;

  // Capture-level registers: a committed change applies at the next capture start
  typedef struct packed {
    logic [CODE_COUNT_W-1:0] code_count;
    logic [PERIOD_W-1:0] periods;
    logic [1:0] format;
    logic [SLOTS-1:0] floor_removal;
    logic [BIN_IDX_W-1:0] noise_start;
    logic [3:0] noise_log2;
    logic [15:0] fp_threshold;
    logic [6:0] fp_window;
    tap_spacing_e tap_spacing;
  } capture_regs_t;

  typedef struct packed {
    logic enable;
    logic [PATTERN_COUNT_W-1:0] periodic_count;
    logic [PERIOD_W-1:0] burst_periods;
    logic [RUN_PERIOD_W-1:0] anchor;
    logic [BIN_IDX_W-1:0] window_start;
    logic [WINDOW_TAP_W-1:0] noise_start;
    logic [NOISE_LOG2_W-1:0] noise_log2;
    logic [MATCH_W-1:0] match_factor;
    logic [KS_BLOCK_W-1:0] counter;
  } scramble_regs_t;

  function automatic run_regs_t run_regs_reset();
    run_regs_t value;
    value = '0;
    value.code_length = CODE_LEN_W'(255);
    value.timing_step = {3'd2, 32'd0};
    value.dc_shift = 4'd8;
    value.acq_segments = 4'd4;
    value.acq_detect = 16'h0400;
    value.acq_bit = 16'h0200;
    value.acq_lock_count = 8'h03;
    value.acq_loss_count = 8'h03;
    value.acq_noise_shift = 4'h4;
    value.track_log2_periods = 4'd1;
    value.track_fll_enable = 1'b1;
    value.pll_proportional = 5'd1;
    value.pll_integral = 5'd14;
    value.dll_proportional = 5'd1;
    value.dll_integral = 5'd13;
    value.fll_shift = 5'd1;
    value.lock_threshold = 16'h0200;
    value.code_threshold = 16'h0800;
    for (int s = 0; s < SLOTS; s++) begin
      value.slot[s].kind = SLOT_UNUSED;
    end
    return value;
  endfunction

  function automatic capture_regs_t capture_regs_reset();
    capture_regs_t value;
    value = '0;
    value.code_count = CODE_COUNT_W'(1);
    value.periods = PERIOD_W'(1);
    value.fp_threshold = 16'h1800;
    value.fp_window = 7'h20;
    return value;
  endfunction

  function automatic scramble_regs_t scramble_regs_reset();
    scramble_regs_t value;
    value = '0;
    value.burst_periods = PERIOD_W'(1);
    value.noise_start = WINDOW_TAP_W'(32);
    value.noise_log2 = NOISE_LOG2_W'(5);
    value.match_factor = MATCH_W'(16'h1000);
    return value;
  endfunction

  localparam run_regs_t RUN_REGS_RESET = run_regs_reset();
  localparam scramble_regs_t SCRAMBLE_REGS_RESET = scramble_regs_reset();
  localparam capture_regs_t CAPTURE_REGS_RESET = capture_regs_reset();

endpackage
