// Compressor input stage: tap skid, exponent search and the block delay line
//
// Each transfer is laid out as four lanes in tap order, chip spacing using the first two. Each
// value is compared with the bounds at which its mantissa, rounded once to nearest even, still
// fits 13 bits, so the exponent of a tap or of a whole block is the position of the first clear
// bit in the OR of its thermometers. Pairs then wait in a delay line until the exponent of their
// block is known, with lanes 2 and 3 in a shorter line of their own.
module tbs_compressor_front
  import tbs_pkg::*;
  import tbs_compressor_pkg::*;
#(
    // Nine, not eight: a block's first pair leaves in the cycle that the next block's first pair
    // arrives, and the FIFO still counts itself full then. Sixteen would add 1,200 flops.
    parameter int unsigned DELAY_PAIRS = 9,
    // Only half-chip pairs, whose blocks are four pairs long, use lanes 2 and 3
    parameter int unsigned HALF_DELAY_PAIRS = 5,
    parameter int unsigned BLOCK_QUEUE = 4
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  format_e          [CONTEXTS-1:0] control_front_format,
    input  tap_spacing_e     [CONTEXTS-1:0] control_front_spacing,
    input  logic                            stats_front_full,
    input  logic                            postcorr_compressor_valid,
    output logic                            compressor_postcorr_ready,
    // A scrambled capture is formatted as any other code, so its flag is the statistics' only
    /* verilator lint_off UNUSEDSIGNAL */
    input  tap_pair_t                       postcorr_compressor_taps,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            front_back_pair_valid,
    input  logic                            back_front_pair_pop,
    output compressor_pair_t                front_back_pair,
    output logic                            front_back_exp_valid,
    input  logic                            back_front_exp_pop,
    output logic             [   EXP_W-1:0] front_back_exp
);

  // Delay line entries
  typedef struct packed {
    tap_t [1:0] tap;
    logic [1:0][EXP_W-1:0] tap_exp;
    logic block_last;
    format_e format;
    tap_spacing_e spacing;
    logic [BIN_IDX_W-1:0] index;
    logic [SLOT_IDX_W-1:0] code;
    logic code_last;
    logic capture_last;
    logic floor_applied;
    logic [TAG_W-1:0] tag;
  } delay_entry_t;

  typedef struct packed {
    tap_t [1:0] tap;
    logic [1:0][EXP_W-1:0] tap_exp;
  } half_entry_t;

  localparam int unsigned ENTRY_W = $bits(delay_entry_t);
  localparam int unsigned HALF_ENTRY_W = $bits(half_entry_t);

  // Mantissa bounds
  // At step s > 0 the value must lie in [-8193 * 2^(s-1), 8191 * 2^(s-1) - 1]. The asymmetry
  // is the tie rule: -4096.5 rounds to -4096, which fits, while 4095.5 rounds to 4096.
  function automatic logic [EXP_STEPS-1:0] needs_more(input logic signed [TAP_W-1:0] value);
    logic signed [TAP_W+1:0] wide;
    logic signed [TAP_W+1:0] upper;
    logic signed [TAP_W+1:0] lower;
    wide = (TAP_W + 2)'(value);
    for (int step = 0; step < int'(EXP_STEPS); step++) begin
      if (step == 0) begin
        upper = (TAP_W + 2)'(4095);
        lower = -(TAP_W + 2)'(4096);
      end else begin
        upper = ((TAP_W + 2)'(8191) <<< (step - 1)) - (TAP_W + 2)'(1);
        lower = -((TAP_W + 2)'(8193) <<< (step - 1));
      end
      needs_more[step] = (wide > upper) || (wide < lower);
    end
  endfunction

  function automatic logic [EXP_W-1:0] first_fit(input logic [EXP_STEPS-1:0] needs);
    first_fit = '0;
    for (int step = 0; step < int'(EXP_STEPS); step++) begin
      if (needs[step]) begin
        first_fit = EXP_W'(step + 1);
      end
    end
  endfunction

  // Lanes in tap order
  // An absent tap enters as zero, so it needs no exponent and packs as zero in every format.
  lane_pair_t input_pair;
  logic input_half;
  logic input_upper;

  assign input_half  = (control_front_spacing[postcorr_compressor_taps.tag] == SPACING_HALF);
  assign input_upper = postcorr_compressor_taps.upper_valid;

  always_comb begin
    input_pair.tap[0] = postcorr_compressor_taps.ontime[0];
    if (input_half) begin
      input_pair.tap[1] = postcorr_compressor_taps.midchip[0];
      input_pair.tap[2] = input_upper ? postcorr_compressor_taps.ontime[1] : '0;
      input_pair.tap[3] = input_upper ? postcorr_compressor_taps.midchip[1] : '0;
    end else begin
      input_pair.tap[1] = input_upper ? postcorr_compressor_taps.ontime[1] : '0;
      input_pair.tap[2] = '0;
      input_pair.tap[3] = '0;
    end
    input_pair.spacing = input_half ? SPACING_HALF : SPACING_CHIP;
    input_pair.index = postcorr_compressor_taps.index;
    input_pair.code = postcorr_compressor_taps.code;
    input_pair.code_last = postcorr_compressor_taps.code_last;
    input_pair.capture_last = postcorr_compressor_taps.capture_last;
    input_pair.floor_applied = postcorr_compressor_taps.floor_applied;
    input_pair.tag = postcorr_compressor_taps.tag;
  end

  // Input skid
  logic active_q;
  logic skid_valid_q;
  lane_pair_t skid_pair_q;
  logic head_valid_q;
  lane_pair_t head_pair_q;
  logic head_free;
  logic head_load;
  logic input_fire;
  logic head_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign compressor_postcorr_ready = active_q && !skid_valid_q && !stats_front_full;
  assign input_fire = postcorr_compressor_valid && compressor_postcorr_ready;
  assign head_free = !head_valid_q || head_take;
  assign head_load = head_free && (skid_valid_q || input_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (input_fire || head_free) begin
      skid_valid_q <= input_fire && !head_free;
    end
  end

  always_ff @(posedge clk) begin
    if (input_fire && !head_free) begin
      skid_pair_q <= input_pair;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= head_load;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_pair_q <= skid_valid_q ? skid_pair_q : input_pair;
    end
  end

  // Exponent thermometers
  logic search_valid_q;
  lane_pair_t search_pair_q;
  format_e search_format_q;
  logic [TAP_LANES-1:0][EXP_STEPS-1:0] search_needs_q;
  logic search_free;
  logic search_push;
  logic [TAP_LANES-1:0][EXP_STEPS-1:0] head_needs;

  for (genvar lane = 0; lane < int'(TAP_LANES); lane++) begin : g_needs
    assign head_needs[lane] = needs_more(
        head_pair_q.tap[lane].i
    ) | needs_more(
        head_pair_q.tap[lane].q
    );
  end

  assign head_take   = head_valid_q && search_free;
  assign search_free = !search_valid_q || search_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_q <= 1'b0;
    end else if (search_free) begin
      search_valid_q <= head_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (head_take) begin
      search_pair_q   <= head_pair_q;
      search_format_q <= control_front_format[head_pair_q.tag];
      search_needs_q  <= head_needs;
    end
  end

  // Block exponent
  // A block is 16 taps of the code in tap order: eight pairs in chip spacing, four in half.
  logic [EXP_STEPS-1:0] block_needs_q;
  logic [EXP_STEPS-1:0] block_needs;
  logic search_half;
  logic search_block;
  logic search_block_last;
  logic exp_push_ready;
  logic exp_push;
  logic pair_push_ready;
  logic half_push_ready;
  logic entries_ready;

  assign search_half = (search_pair_q.spacing == SPACING_HALF);
  assign search_block = (search_format_q == FORMAT_BLOCK_FLOAT);
  assign search_block_last = search_pair_q.code_last || (search_half
      ? (search_pair_q.index[2:1] == 2'(BLOCK_PAIRS_HALF - 1))
      : (search_pair_q.index[3:1] == 3'(BLOCK_PAIRS - 1)));
  assign block_needs = block_needs_q | search_needs_q[0] | search_needs_q[1]
      | search_needs_q[2] | search_needs_q[3];
  assign entries_ready = pair_push_ready && (!search_half || half_push_ready);
  assign search_push = search_valid_q && entries_ready
      && (!(search_block && search_block_last) || exp_push_ready);
  assign exp_push = search_push && search_block && search_block_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_needs_q <= '0;
    end else if (search_push && search_block) begin
      block_needs_q <= search_block_last ? '0 : block_needs;
    end
  end

  // Delay lines
  delay_entry_t search_entry;
  half_entry_t search_half_entry;
  logic [ENTRY_W-1:0] pair_pop_data;
  logic [HALF_ENTRY_W-1:0] half_pop_data;
  delay_entry_t pop_entry;
  half_entry_t pop_half_entry;
  logic pair_valid;
  logic half_valid;
  logic pop_half;
  // Fill levels are for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DELAY_PAIRS+1)-1:0] pair_count;
  logic [$clog2(HALF_DELAY_PAIRS+1)-1:0] half_count;
  logic [$clog2(BLOCK_QUEUE+1)-1:0] exp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    search_entry.tap = search_pair_q.tap[1:0];
    search_entry.tap_exp[0] = first_fit(search_needs_q[0]);
    search_entry.tap_exp[1] = first_fit(search_needs_q[1]);
    search_entry.block_last = search_block_last;
    search_entry.format = search_format_q;
    search_entry.spacing = search_pair_q.spacing;
    search_entry.index = search_pair_q.index;
    search_entry.code = search_pair_q.code;
    search_entry.code_last = search_pair_q.code_last;
    search_entry.capture_last = search_pair_q.capture_last;
    search_entry.floor_applied = search_pair_q.floor_applied;
    search_entry.tag = search_pair_q.tag;
    search_half_entry.tap = search_pair_q.tap[3:2];
    search_half_entry.tap_exp[0] = first_fit(search_needs_q[2]);
    search_half_entry.tap_exp[1] = first_fit(search_needs_q[3]);
  end

  tbs_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DELAY_PAIRS)
  ) u_pair_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(search_push),
      .push_ready(pair_push_ready),
      .push_data (search_entry),
      .pop_valid (pair_valid),
      .pop_ready (back_front_pair_pop),
      .pop_data  (pair_pop_data),
      .count     (pair_count)
  );

  tbs_fifo #(
      .WIDTH(HALF_ENTRY_W),
      .DEPTH(HALF_DELAY_PAIRS)
  ) u_half_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(search_push && search_half),
      .push_ready(half_push_ready),
      .push_data (search_half_entry),
      .pop_valid (half_valid),
      .pop_ready (back_front_pair_pop && pop_half),
      .pop_data  (half_pop_data),
      .count     (half_count)
  );

  // Merged head
  assign pop_entry = delay_entry_t'(pair_pop_data);
  assign pop_half_entry = half_entry_t'(half_pop_data);
  assign pop_half = (pop_entry.spacing == SPACING_HALF);
  assign front_back_pair_valid = pair_valid && (!pop_half || half_valid);

  always_comb begin
    front_back_pair.tap[1:0] = pop_entry.tap;
    front_back_pair.tap[3:2] = pop_half ? pop_half_entry.tap : '0;
    front_back_pair.tap_exp[1:0] = pop_entry.tap_exp;
    front_back_pair.tap_exp[3:2] = pop_half ? pop_half_entry.tap_exp : '0;
    front_back_pair.block_last = pop_entry.block_last;
    front_back_pair.format = pop_entry.format;
    front_back_pair.spacing = pop_entry.spacing;
    front_back_pair.index = pop_entry.index;
    front_back_pair.code = pop_entry.code;
    front_back_pair.code_last = pop_entry.code_last;
    front_back_pair.capture_last = pop_entry.capture_last;
    front_back_pair.floor_applied = pop_entry.floor_applied;
    front_back_pair.tag = pop_entry.tag;
  end

  tbs_fifo #(
      .WIDTH(EXP_W),
      .DEPTH(BLOCK_QUEUE)
  ) u_exp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(exp_push),
      .push_ready(exp_push_ready),
      .push_data (first_fit(block_needs)),
      .pop_valid (front_back_exp_valid),
      .pop_ready (back_front_exp_pop),
      .pop_data  (front_back_exp),
      .count     (exp_count)
  );

endmodule
