// Internal widths and formats of the tracking unit
package tbs_tracking_pkg;
  import tbs_pkg::*;

  // Finger sums of one period: N <= 1024 chips of at most 511 fit 20 bits a rail
  localparam int unsigned PERIOD_FINGER_W = 20;
  localparam int unsigned TERM_W = CHIP_W + 1;
  localparam int unsigned GROUP_W = TERM_W + 2;

  // Normalization keeps every rail inside -16384..16383
  localparam int unsigned NORMAL_W = 15;
  localparam int unsigned SHIFT_W = 5;

  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned MAGNITUDE_W = 17;
  localparam int unsigned LOOP_W = 32;
  localparam int unsigned LOCK_COUNT_W = 3;
  localparam int unsigned DIFFERENCE_W = MAGNITUDE_W + 1;
  localparam int unsigned POSITION_W = 4;

  localparam int unsigned CHIP_FIFO_DEPTH = 16;
  localparam int unsigned PERIOD_QUEUE_DEPTH = 8;

  typedef struct packed {
    logic signed [PERIOD_FINGER_W-1:0] q;
    logic signed [PERIOD_FINGER_W-1:0] i;
  } period_value_t;

  typedef struct packed {
    period_value_t prompt;
    period_value_t early;
    period_value_t late;
  } period_fingers_t;

  typedef struct packed {
    logic signed [FINGER_W-1:0] q;
    logic signed [FINGER_W-1:0] i;
  } finger_value_t;

  typedef struct packed {
    finger_value_t prompt;
    finger_value_t early;
    finger_value_t late;
  } update_fingers_t;

  typedef struct packed {
    logic signed [CORDIC_W-1:0] y;
    logic signed [CORDIC_W-1:0] x;
  } cordic_vector_t;

  typedef enum logic [1:0] {
    VECTOR_FLL = 2'd0,
    VECTOR_PROMPT = 2'd1,
    VECTOR_EARLY = 2'd2,
    VECTOR_LATE = 2'd3
  } vector_kind_e;

  typedef struct packed {
    logic signed [TERM_W-1:0] q;
    logic signed [TERM_W-1:0] i;
  } term_t;

  // Shift that brings every rail whose folded value is in `folded` into NORMAL_W signed bits.
  // Folding a rail (v, or ~v when negative) turns the range test into a leading-one search.
  function automatic logic [SHIFT_W-1:0] normal_shift(input logic [FINGER_W-1:0] folded);
    logic [SHIFT_W-1:0] shift;
    shift = '0;
    for (int bit_index = NORMAL_W - 1; bit_index < FINGER_W; bit_index++) begin
      if (folded[bit_index]) begin
        shift = SHIFT_W'(bit_index - (NORMAL_W - 2));
      end
    end
    return shift;
  endfunction

  function automatic logic [FINGER_W-1:0] fold(input logic signed [FINGER_W-1:0] value);
    return value[FINGER_W-1] ? ~value : value;
  endfunction

endpackage
