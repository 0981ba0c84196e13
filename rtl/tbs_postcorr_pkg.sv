// Internal widths, pipeline words and helpers of the post-correlator
package tbs_postcorr_pkg;
  import tbs_pkg::*;

  // Lane array and fan-out tree
  localparam int unsigned WINDOW = LANES + 1;
  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_LANES = LANES / GROUPS;
  localparam int unsigned LANE_SHIFT = 7;

  // Lane sums add in three parts, and each part's carry out enters the next part a cycle later
  localparam int unsigned SUM_PARTS = 3;
  localparam int unsigned SUM_PART_W = TAP_W / SUM_PARTS;

  // Registered copies of the lane control, each of which reaches at most eight lanes
  localparam int unsigned CONTROL_COPIES = 16;
  localparam int unsigned COPY_LANES = LANES / CONTROL_COPIES;
  localparam int unsigned FEED_COPIES = 4;

  // Pass sequencing
  localparam int unsigned PASS_W = 3;
  localparam int unsigned PASS_COUNT_W = PASS_W + 1;
  localparam int unsigned LANE_COUNT_W = 8;
  localparam int unsigned TRANSFER_W = 7;

  // Code window loading
  localparam int unsigned FILL_W = CODE_LEN_W;
  localparam int unsigned FEED_DEPTH = 16;
  localparam int unsigned FEED_COUNT_W = $clog2(FEED_DEPTH + 1);
  localparam int unsigned ENGINES = 2;
  localparam int unsigned CHIP_SUM_W = 12;

  // Tap stream
  // A pass-end decision is taken ten cycles before the holding bank can hand its last pair to
  // the output queue, so the queue is as deep as that distance and the check never stalls a
  // stream whose consumer is always ready.
  localparam int unsigned OUT_DEPTH = 10;
  localparam int unsigned OWED_W = 8;

  // One pass as it leaves through the holding bank
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_IDX_W-1:0] code;
    logic [BIN_IDX_W-1:0] base;
    logic [LANE_COUNT_W-1:0] count;
    logic code_last;
    logic capture_last;
    logic floor_applied;
    logic floor_negative;
  } pass_desc_t;

  // Lane control flags, as the copies carry them
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } lane_flags_t;

  // Control word that travels with every pair request to the lanes
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic code_start;
    logic single;
    logic capture_first_pass;
    code_chip_e chip_a;
    code_chip_e chip_b;
    pass_desc_t desc;
  } lane_ctrl_t;

  // Queued job with the counts of its passes worked out once
  typedef struct packed {
    logic buffer;
    logic [TAG_W-1:0] tag;
    logic clear_only;
    logic [CODE_LEN_W-1:0] code_length;
    logic [PAIR_IDX_W-1:0] pair_last;
    logic [PASS_W-1:0] pass_last;
    logic [SLOT_IDX_W-1:0] code_last;
    logic [SLOTS-1:0] floor_removal;
    logic [LANE_COUNT_W-1:0] tail_count;
  } job_t;

  // Lane sums as the lanes keep them, with the carries that each part still owes the next
  typedef struct packed {
    logic [SUM_PARTS-2:0] i;
    logic [SUM_PARTS-2:0] q;
  } tap_carry_t;

  typedef struct packed {
    tap_t ontime;
    tap_t midchip;
    tap_carry_t ontime_carry;
    tap_carry_t midchip_carry;
  } hold_entry_t;

  // Owed carries at the low bits of the parts they enter, with a free bit 0
  function automatic logic [TAP_W-1:0] owed_carries(logic [SUM_PARTS-2:0] carry, logic carry_in);
    owed_carries = TAP_W'(carry_in);
    for (int part = 1; part < SUM_PARTS; part++) begin
      owed_carries[part*SUM_PART_W] = carry[part-1];
    end
  endfunction

  // Lane sum with its owed carries, plus the floor term
  // The low carry-in completes a floor term kept in ones' complement
  function automatic tap_t add_taps(tap_t left, tap_carry_t carry, tap_t right, logic carry_in);
    add_taps.i = left.i + right.i + owed_carries(carry.i, carry_in);
    add_taps.q = left.q + right.q + owed_carries(carry.q, carry_in);
  endfunction

  function automatic tap_t settle_tap(tap_t sum, tap_carry_t carry);
    settle_tap.i = sum.i + owed_carries(carry.i, 1'b0);
    settle_tap.q = sum.q + owed_carries(carry.q, 1'b0);
  endfunction

  // Floor term of a pass, S times the DC sum with S = +1 or -1. For S = -1 it is the ones'
  // complement of the sum, and the +1 that completes the negation enters the tap's add.
  function automatic tap_t floor_term(tap_t dc, logic applied, logic negative);
    floor_term = '0;
    if (applied) begin
      floor_term.i = dc.i ^ {TAP_W{negative}};
      floor_term.q = dc.q ^ {TAP_W{negative}};
    end
  endfunction

  function automatic logic signed [1:0] chip_value(code_chip_e chip);
    case (chip)
      CHIP_PLUS: chip_value = 2'sd1;
      CHIP_MINUS: chip_value = -2'sd1;
      default: chip_value = 2'sd0;
    endcase
  endfunction

endpackage
