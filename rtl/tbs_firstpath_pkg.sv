// Widths and types shared by the first-path estimator's submodules
package tbs_firstpath_pkg;

  import tbs_pkg::*;

  // Half-chip taps: on-time t at index 2t, mid-chip t at 2t+1, four in each tap pair
  localparam int unsigned IN_LANES = 4;
  localparam int unsigned HALF_IDX_W = 12;
  localparam int unsigned SIZE_W = 12;
  localparam int unsigned POWER_IN_W = 72;
  localparam int unsigned TOP_BITS_W = 6;

  // Stored taps keep 16 bits of each rail, floor-shifted by a lower bound of the final shift
  localparam int unsigned VALUE_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned NORM_BITS = 14;

  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    logic signed [VALUE_W-1:0] q;
    logic signed [VALUE_W-1:0] i;
  } stored_tap_t;

  typedef struct packed {
    logic signed [VALUE_W-1:0] q;
    logic signed [VALUE_W-1:0] i;
  } norm_tap_t;

  // Snapshot: slot q holds half-chip tap (lead - q) mod 2N, lead = 2 * index of the peak's
  // transfer + SNAP_LEAD, so the peak sits in slot SNAP_LEAD - lane
  localparam int unsigned SNAP_SLOTS = 176;
  localparam int unsigned SNAP_POS_W = 8;
  localparam int unsigned SNAP_AHEAD = 22;
  localparam int unsigned SNAP_LEAD = 25;
  localparam int unsigned HEAD_SLOTS = 24;
  localparam int unsigned REPLAY_STEPS = HEAD_SLOTS / IN_LANES;
  localparam int unsigned SCAN_LANES = 8;
  localparam int unsigned WINDOW_MAX = 64;
  localparam int unsigned WINDOW_W = 7;
  // Search-back reach in half-chips, 2W or less
  localparam int unsigned SEARCH_REACH_W = WINDOW_W + 1;
  // Shortest code the estimator answers. Windows longer than the code wrap round the CIR.
  localparam int unsigned CODE_MIN = 15;

  // A scrambled capture's window is a line of 128 half-chip taps, which the estimator places on a
  // circle of 512 with zeros beyond the line. Nothing the estimator reads around a path reaches
  // round that circle, so the line never meets its own far end.
  localparam int unsigned LINE_HALF_TAPS = 2 * LIVE_LANES;
  localparam int unsigned LINE_SIZE = 512;

  // Working windows: 45 half-chip taps around a path, the path's tap in lane 22
  localparam int unsigned WIN_TAPS = 45;
  localparam int unsigned WIN_CENTRE = 22;
  localparam int unsigned WIN_SLOT_TOP = 47;
  localparam int unsigned EVAL_TAPS = 17;
  localparam int unsigned AMP_TAPS = 35;

  // Datapath widths, from the operand bounds checked by the table generator
  localparam int unsigned OTHER_W = 19;
  localparam int unsigned AMP_W = 18;
  localparam int unsigned REM_W = 18;
  localparam int unsigned Y_W = 38;
  localparam int unsigned OPERAND_W = 38;
  localparam int unsigned OPERAND_LO_W = 20;
  localparam int unsigned COEF_W = 19;
  localparam int unsigned OPERAND_HI_W = OPERAND_W - OPERAND_LO_W;
  localparam int unsigned PRODUCT_HI_W = OPERAND_HI_W + COEF_W;
  localparam int unsigned PRODUCT_LO_W = OPERAND_LO_W + 1 + COEF_W;
  localparam int unsigned LANE_PRODUCT_W = 57;
  localparam int unsigned EVAL_W = 56;
  localparam int unsigned TOTAL_W = 35;
  localparam int unsigned POWER_W = 38;
  localparam int unsigned DELTA_W = 10;
  localparam int unsigned DIST_W = 8;
  localparam int unsigned ALIGN_W = 8;
  localparam int signed ALIGN_MIN = -34;
  localparam int signed ALIGN_MAX = 44;
  localparam int unsigned BISECT_W = 7;
  // A removal is tried at five images of the CIR, two periods of 2N half-chips either side
  localparam int unsigned REM_IMAGES = 5;

  // Engine resources
  localparam int unsigned FP_CONTEXTS = 2;
  localparam int unsigned FP_SNAPSHOTS = 4;
  // Snapshots that codes of other captures may hold when a code arrives
  localparam int unsigned FP_SHARED_SNAPSHOTS = 2;
  localparam int unsigned NOISE_WAIT = 255;
  // Intake stages from the tap input to the snapshot write
  localparam int unsigned INTAKE_STAGES = 8;

  typedef struct packed {
    logic signed [OTHER_W-1:0] q;
    logic signed [OTHER_W-1:0] i;
  } other_tap_t;

  typedef struct packed {
    logic signed [AMP_W-1:0] q;
    logic signed [AMP_W-1:0] i;
  } amp_t;

  // Code facts taken at its first tap pair and completed at its last
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_IDX_W-1:0] code;
    logic [SIZE_W-1:0] size;
    logic [WINDOW_W-1:0] window;
    logic [15:0] factor;
    logic [TIME_W-1:0] timestamp;
    logic line;
    logic [BIN_IDX_W-1:0] window_start;
    logic [HALF_IDX_W-1:0] peak;
    logic [1:0] peak_lane;
    logic [SHIFT_W-1:0] shift;
  } code_record_t;

  // A code in result order, and whether a snapshot was kept for it
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_IDX_W-1:0] code;
    logic kept;
  } order_entry_t;

  // Codes in flight: answers leave within 1,200 cycles of a code's last tap, and the correlator
  // gives at most one code in ceil(CODE_MIN/2) cycles
  localparam int unsigned ANSWER_LATENCY_MAX = 1200;
  localparam int unsigned ORDER_DEPTH = ANSWER_LATENCY_MAX / ((CODE_MIN + 1) / 2) + 10;

  // Tap-pair lanes on their way into a snapshot
  typedef struct packed {
    logic [IN_LANES-1:0] lane_valid;
    stored_tap_t [IN_LANES-1:0] lane;
    logic [HALF_IDX_W-1:0] base;
    logic new_peak;
  } snap_write_t;

  // Micro-ops of the shared multiplier array
  typedef enum logic [1:0] {
    OP_Y = 2'd0,
    OP_EVAL = 2'd1,
    OP_AMP = 2'd2,
    OP_REM = 2'd3
  } op_kind_e;

  // Where an evaluation's result goes: the slope at low + k*step, or the correlation at low + k
  typedef enum logic [2:0] {
    EV_S1 = 3'd0,
    EV_S2 = 3'd1,
    EV_S3 = 3'd2,
    EV_C0 = 3'd3,
    EV_C1 = 3'd4,
    EV_C2 = 3'd5,
    EV_C3 = 3'd6,
    EV_C4 = 3'd7
  } eval_slot_e;

  typedef struct packed {
    op_kind_e kind;
    logic part;
    logic [1:0] eval_valid;
    eval_slot_e [1:0] eval_slot;
    logic [1:0] eval_pulse;
    logic [1:0][6:0] eval_offset;
    logic [4:0] amp_offset;
    logic signed [ALIGN_W-1:0] align;
  } op_info_t;

  typedef struct packed {
    logic ctx;
    op_info_t info;
  } op_tag_t;

endpackage
