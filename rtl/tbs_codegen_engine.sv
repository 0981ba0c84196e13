// Code stream engine
//
// One engine streams a slot's chips in order and shows the next three every cycle. LFSR slots
// step one or two registers up to three times a cycle through a combinational lookahead and
// reload the seed after chip N-1. Memory slots prefetch 16-chip words through the shared read
// port into a 64-chip ring, and the words holding the code's first and last chips are kept
// locally so that a period wrap costs no extra read.
module tbs_codegen_engine
  import tbs_pkg::*;
#(
    parameter  int unsigned BUFFER_CHIPS = 64,
    parameter  int unsigned WORD_W       = $bits(code_chip_e) * CODE_MEM_CHIPS / CODE_MEM_WORDS,
    localparam int unsigned TAKE_W       = $clog2(CHIP_LANES + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             codegen_engine_restart,
    input  slot_cfg_t                        codegen_engine_slot,
    input  logic       [     CODE_LEN_W-1:0] codegen_engine_length,
    input  logic       [         TAKE_W-1:0] codegen_engine_take,
    output code_chip_e [     CHIP_LANES-1:0] engine_codegen_chip,
    output logic                             engine_codegen_valid,
    output logic                             engine_codegen_fetch_request,
    output logic                             engine_codegen_fetch_urgent,
    output logic                             engine_codegen_fetch_needy,
    output logic       [CODE_MEM_ADDR_W-1:0] engine_codegen_fetch_word,
    input  logic                             codegen_engine_fetch_grant,
    input  logic       [         WORD_W-1:0] codegen_engine_fetch_data
);

  localparam int unsigned CHIP_BITS = $bits(code_chip_e);
  localparam int unsigned WORD_CHIPS = WORD_W / CHIP_BITS;
  localparam int unsigned OFFSET_W = $clog2(WORD_CHIPS);
  localparam int unsigned COUNT_W = OFFSET_W + 1;
  localparam int unsigned CHIP_ADDR_W = CODE_MEM_ADDR_W + OFFSET_W;
  localparam int unsigned POINTER_W = $clog2(BUFFER_CHIPS);
  localparam int unsigned FILL_W = POINTER_W + 1;
  localparam int unsigned BUFFER_BITS = CHIP_BITS * BUFFER_CHIPS;
  localparam int unsigned LOOKAHEAD = CHIP_LANES;
  localparam int unsigned AHEAD_IDX_W = $clog2(LOOKAHEAD + 1);
  localparam int unsigned MASK_W = LFSR_W + 1;

  typedef logic [LFSR_W-1:0] lfsr_t;

  function automatic lfsr_t lfsr_step(input lfsr_t state, input lfsr_t taps, input lfsr_t mask);
    return ((state << 1) | lfsr_t'(^(state & taps))) & mask;
  endfunction

  function automatic code_chip_e chip_from_bit(input logic bit_value);
    return bit_value ? CHIP_MINUS : CHIP_PLUS;
  endfunction

  // The reserved pattern 10 reads as a zero chip
  function automatic code_chip_e chip_from_memory(input logic [CHIP_BITS-1:0] stored);
    return (stored == CHIP_RESERVED) ? CHIP_ZERO : code_chip_e'(stored);
  endfunction

  // Restart values
  lfsr_t                       restart_mask_a;
  lfsr_t                       restart_mask_b;
  logic  [CODE_MEM_ADDR_W-1:0] restart_head_word;
  logic  [CODE_MEM_ADDR_W-1:0] restart_tail_word;

  assign restart_mask_a = lfsr_t'((MASK_W'(1) << codegen_engine_slot.lfsr_a.degree) - MASK_W'(1));
  assign restart_mask_b = lfsr_t'((MASK_W'(1) << codegen_engine_slot.lfsr_b.degree) - MASK_W'(1));
  assign restart_head_word = codegen_engine_slot.mem_base[CHIP_ADDR_W-1:OFFSET_W];
  assign restart_tail_word = CODE_MEM_ADDR_W'((codegen_engine_slot.mem_base
      + CHIP_ADDR_W'(codegen_engine_length - 1'b1)) >> OFFSET_W);

  // Slot registers
  logic                         active_q;
  slot_kind_e                   kind_q;
  logic       [ CODE_LEN_W-1:0] length_q;
  lfsr_t                        taps_a_q;
  lfsr_t                        taps_b_q;
  lfsr_t                        mask_a_q;
  lfsr_t                        mask_b_q;
  lfsr_t                        seed_a_q;
  lfsr_t                        seed_b_q;
  logic       [CHIP_ADDR_W-1:0] base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      kind_q   <= SLOT_UNUSED;
      length_q <= '0;
      taps_a_q <= '0;
      taps_b_q <= '0;
      mask_a_q <= '0;
      mask_b_q <= '0;
      seed_a_q <= '0;
      seed_b_q <= '0;
      base_q   <= '0;
    end else if (codegen_engine_restart) begin
      active_q <= 1'b1;
      kind_q   <= codegen_engine_slot.kind;
      length_q <= codegen_engine_length;
      taps_a_q <= codegen_engine_slot.lfsr_a.taps & restart_mask_a;
      taps_b_q <= codegen_engine_slot.lfsr_b.taps & restart_mask_b;
      mask_a_q <= restart_mask_a;
      mask_b_q <= restart_mask_b;
      seed_a_q <= codegen_engine_slot.lfsr_a.seed & restart_mask_a;
      seed_b_q <= codegen_engine_slot.lfsr_b.seed & restart_mask_b;
      base_q   <= codegen_engine_slot.mem_base;
    end
  end

  logic lfsr_mode;
  logic gold_mode;
  logic memory_mode;

  assign lfsr_mode   = active_q && ((kind_q == SLOT_MSEQ) || (kind_q == SLOT_GOLD));
  assign gold_mode   = kind_q == SLOT_GOLD;
  assign memory_mode = active_q && (kind_q == SLOT_MEMORY);

  // LFSR lookahead
  // state_* holds the chip at the head of the stream. left_q counts the chips up to the end of
  // the period, so a lookahead position j at or past left_q comes from the seed instead.
  lfsr_t                  state_a_q;
  lfsr_t                  state_b_q;
  logic  [CODE_LEN_W-1:0] left_q;
  lfsr_t                  ahead_a   [LOOKAHEAD+1];
  lfsr_t                  ahead_b   [LOOKAHEAD+1];
  lfsr_t                  wrap_a    [LOOKAHEAD+1];
  lfsr_t                  wrap_b    [LOOKAHEAD+1];
  logic  [ LOOKAHEAD-1:0] lfsr_bit;

  assign ahead_a[0] = state_a_q;
  assign ahead_b[0] = state_b_q;
  assign wrap_a[0]  = seed_a_q;
  assign wrap_b[0]  = seed_b_q;

  for (genvar step = 1; step <= LOOKAHEAD; step++) begin : g_ahead
    assign ahead_a[step] = lfsr_step(ahead_a[step-1], taps_a_q, mask_a_q);
    assign ahead_b[step] = lfsr_step(ahead_b[step-1], taps_b_q, mask_b_q);
  end

  // One step more than a take can need, so that every index of the array is defined
  for (genvar step = 1; step <= LOOKAHEAD; step++) begin : g_wrap
    assign wrap_a[step] = lfsr_step(wrap_a[step-1], taps_a_q, mask_a_q);
    assign wrap_b[step] = lfsr_step(wrap_b[step-1], taps_b_q, mask_b_q);
  end

  // Output stage of a register is its top stage, degree-1
  lfsr_t top_a;
  lfsr_t top_b;

  assign top_a = mask_a_q & ~(mask_a_q >> 1);
  assign top_b = mask_b_q & ~(mask_b_q >> 1);

  always_comb begin
    for (int position = 0; position < LOOKAHEAD; position++) begin
      lfsr_t source_a;
      lfsr_t source_b;
      if (CODE_LEN_W'(position) < left_q) begin
        source_a = ahead_a[position];
        source_b = ahead_b[position];
      end else begin
        source_a = wrap_a[AHEAD_IDX_W'(CODE_LEN_W'(position)-left_q)];
        source_b = wrap_b[AHEAD_IDX_W'(CODE_LEN_W'(position)-left_q)];
      end
      lfsr_bit[position] = |(source_a & top_a) ^ (gold_mode && |(source_b & top_b));
    end
  end

  // LFSR advance
  logic [TAKE_W-1:0] lfsr_take;

  assign lfsr_take = lfsr_mode ? codegen_engine_take : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_a_q <= '0;
      state_b_q <= '0;
      left_q    <= '0;
    end else if (codegen_engine_restart) begin
      state_a_q <= codegen_engine_slot.lfsr_a.seed & restart_mask_a;
      state_b_q <= codegen_engine_slot.lfsr_b.seed & restart_mask_b;
      left_q    <= codegen_engine_length;
    end else if (lfsr_take != '0) begin
      if (CODE_LEN_W'(lfsr_take) < left_q) begin
        state_a_q <= ahead_a[lfsr_take];
        state_b_q <= ahead_b[lfsr_take];
        left_q    <= left_q - CODE_LEN_W'(lfsr_take);
      end else begin
        state_a_q <= wrap_a[AHEAD_IDX_W'(CODE_LEN_W'(lfsr_take)-left_q)];
        state_b_q <= wrap_b[AHEAD_IDX_W'(CODE_LEN_W'(lfsr_take)-left_q)];
        left_q    <= length_q + left_q - CODE_LEN_W'(lfsr_take);
      end
    end
  end

  // Fetch address
  // fetch_left_q counts the chips up to the end of the period from fetch_address_q, so a fetch
  // never crosses a period wrap. The words holding the code's first and last chips are kept
  // once read, because short codes would otherwise spend two reads a period on a few chips.
  logic [    CHIP_ADDR_W-1:0] fetch_address_q;
  logic [     CODE_LEN_W-1:0] fetch_left_q;
  logic [       OFFSET_W-1:0] fetch_offset;
  logic [        COUNT_W-1:0] fetch_to_word_end;
  logic [        COUNT_W-1:0] fetch_count;
  logic                       fetch_fits;
  logic                       fetch_issue;
  logic [         FILL_W-1:0] room_q;

  logic [CODE_MEM_ADDR_W-1:0] head_index_q;
  logic [CODE_MEM_ADDR_W-1:0] tail_index_q;
  logic                       head_kept_q;
  logic                       tail_kept_q;
  logic                       fetch_is_head;
  logic                       fetch_is_tail;
  logic                       fetch_from_head;
  logic                       fetch_from_tail;

  assign fetch_offset = fetch_address_q[OFFSET_W-1:0];
  assign fetch_to_word_end = COUNT_W'(WORD_CHIPS) - COUNT_W'(fetch_offset);
  assign fetch_count = (CODE_LEN_W'(fetch_to_word_end) < fetch_left_q) ? fetch_to_word_end
      : COUNT_W'(fetch_left_q);
  assign engine_codegen_fetch_word = fetch_address_q[CHIP_ADDR_W-1:OFFSET_W];
  assign fetch_is_head = engine_codegen_fetch_word == head_index_q;
  assign fetch_is_tail = engine_codegen_fetch_word == tail_index_q;
  assign fetch_from_head = fetch_is_head && head_kept_q;
  assign fetch_from_tail = fetch_is_tail && tail_kept_q && !fetch_from_head;
  assign fetch_fits = memory_mode && (FILL_W'(fetch_count) <= room_q);
  assign engine_codegen_fetch_request = fetch_fits && !fetch_from_head && !fetch_from_tail;
  assign fetch_issue = fetch_fits
      && (fetch_from_head || fetch_from_tail || codegen_engine_fetch_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_address_q <= '0;
      fetch_left_q    <= '0;
      head_index_q    <= '0;
      tail_index_q    <= '0;
      head_kept_q     <= 1'b0;
      tail_kept_q     <= 1'b0;
    end else if (codegen_engine_restart) begin
      fetch_address_q <= codegen_engine_slot.mem_base;
      fetch_left_q <= codegen_engine_length;
      head_index_q <= restart_head_word;
      tail_index_q <= restart_tail_word;
      head_kept_q <= 1'b0;
      tail_kept_q <= 1'b0;
    end else if (fetch_issue) begin
      head_kept_q <= head_kept_q || fetch_is_head;
      tail_kept_q <= tail_kept_q || fetch_is_tail;
      if (CODE_LEN_W'(fetch_count) == fetch_left_q) begin
        fetch_address_q <= base_q;
        fetch_left_q    <= length_q;
      end else begin
        fetch_address_q <= fetch_address_q + CHIP_ADDR_W'(fetch_count);
        fetch_left_q    <= fetch_left_q - CODE_LEN_W'(fetch_count);
      end
    end
  end

  // Arrival of a fetched word, one cycle after its issue
  // A kept word is written when its read data arrives, and a later fetch that takes it from
  // the keeper arrives a cycle after that at the earliest.
  logic                arrive_valid_q;
  logic                arrive_from_head_q;
  logic                arrive_from_tail_q;
  logic                arrive_keep_head_q;
  logic                arrive_keep_tail_q;
  logic [OFFSET_W-1:0] arrive_offset_q;
  logic [ COUNT_W-1:0] arrive_count_q;
  logic [  WORD_W-1:0] head_word_q;
  logic [  WORD_W-1:0] tail_word_q;
  logic [  WORD_W-1:0] arrive_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid_q     <= 1'b0;
      arrive_from_head_q <= 1'b0;
      arrive_from_tail_q <= 1'b0;
      arrive_keep_head_q <= 1'b0;
      arrive_keep_tail_q <= 1'b0;
      arrive_offset_q    <= '0;
      arrive_count_q     <= '0;
    end else begin
      arrive_valid_q <= fetch_issue && !codegen_engine_restart;
      if (fetch_issue) begin
        arrive_from_head_q <= fetch_from_head;
        arrive_from_tail_q <= fetch_from_tail;
        arrive_keep_head_q <= engine_codegen_fetch_request && fetch_is_head && !head_kept_q;
        arrive_keep_tail_q <= engine_codegen_fetch_request && fetch_is_tail && !tail_kept_q;
        arrive_offset_q    <= fetch_offset;
        arrive_count_q     <= fetch_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_valid_q && arrive_keep_head_q) begin
      head_word_q <= codegen_engine_fetch_data;
    end
    if (arrive_valid_q && arrive_keep_tail_q) begin
      tail_word_q <= codegen_engine_fetch_data;
    end
  end

  always_comb begin
    if (arrive_from_head_q) begin
      arrive_word = head_word_q;
    end else if (arrive_from_tail_q) begin
      arrive_word = tail_word_q;
    end else begin
      arrive_word = codegen_engine_fetch_data;
    end
  end

  // Chip ring
  // A word is rotated so that chip arrive_offset_q lands on write_pointer_q, and only the
  // arrive_count_q entries from there are written.
  logic [   BUFFER_BITS-1:0] ring_q;
  logic [     POINTER_W-1:0] write_pointer_q;
  logic [     POINTER_W-1:0] read_pointer_q;
  logic [        FILL_W-1:0] filled_q;
  logic [   BUFFER_BITS-1:0] arrive_wide;
  logic [ 2*BUFFER_BITS-1:0] arrive_doubled;
  logic [     POINTER_W-1:0] arrive_shift;
  logic [   BUFFER_BITS-1:0] arrive_spread;
  logic [  BUFFER_CHIPS-1:0] arrive_count_mask;
  logic [2*BUFFER_CHIPS-1:0] arrive_mask_doubled;
  logic [  BUFFER_CHIPS-1:0] arrive_mask;

  always_comb begin
    arrive_wide = '0;
    for (int index = 0; index < WORD_CHIPS; index++) begin
      arrive_wide[CHIP_BITS*index+:CHIP_BITS] =
          chip_from_memory(arrive_word[CHIP_BITS*index+:CHIP_BITS]);
    end
  end

  assign arrive_shift = write_pointer_q - POINTER_W'(arrive_offset_q);
  assign arrive_doubled = {arrive_wide, arrive_wide};
  assign arrive_spread = arrive_doubled[CHIP_BITS*(BUFFER_CHIPS-int'(arrive_shift))+:BUFFER_BITS];
  assign arrive_count_mask = (BUFFER_CHIPS'(1) << arrive_count_q) - BUFFER_CHIPS'(1);
  assign arrive_mask_doubled = {arrive_count_mask, arrive_count_mask};
  assign arrive_mask = arrive_mask_doubled[BUFFER_CHIPS-int'(write_pointer_q)+:BUFFER_CHIPS];

  always_ff @(posedge clk) begin
    if (arrive_valid_q) begin
      for (int entry = 0; entry < BUFFER_CHIPS; entry++) begin
        if (arrive_mask[entry]) begin
          ring_q[CHIP_BITS*entry+:CHIP_BITS] <= arrive_spread[CHIP_BITS*entry+:CHIP_BITS];
        end
      end
    end
  end

  // Ring pointers and space
  logic               memory_valid;
  logic [ TAKE_W-1:0] memory_take;
  logic [COUNT_W-1:0] arrive_added;
  logic [COUNT_W-1:0] issue_reserved;

  // Priming
  // After a restart the stream is held back until a word's worth of chips is buffered, so a
  // consumer taking three a cycle never catches up with the reads that follow.
  logic primed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q <= 1'b0;
    end else if (codegen_engine_restart) begin
      primed_q <= 1'b0;
    end else if (filled_q >= FILL_W'(WORD_CHIPS)) begin
      primed_q <= 1'b1;
    end
  end

  assign memory_valid = memory_mode && (filled_q >= FILL_W'(LOOKAHEAD))
      && (primed_q || (filled_q >= FILL_W'(WORD_CHIPS)));
  assign memory_take = memory_valid ? codegen_engine_take : '0;
  assign arrive_added = arrive_valid_q ? arrive_count_q : '0;
  assign issue_reserved = fetch_issue ? fetch_count : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      filled_q        <= '0;
      room_q          <= FILL_W'(BUFFER_CHIPS);
    end else if (codegen_engine_restart) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      filled_q        <= '0;
      room_q          <= FILL_W'(BUFFER_CHIPS);
    end else begin
      write_pointer_q <= write_pointer_q + POINTER_W'(arrive_added);
      read_pointer_q  <= read_pointer_q + POINTER_W'(memory_take);
      filled_q        <= filled_q + FILL_W'(arrive_added) - FILL_W'(memory_take);
      room_q          <= room_q - FILL_W'(issue_reserved) + FILL_W'(memory_take);
    end
  end

  // Read-port priority: a ring that holds or expects fewer chips than the lookahead goes first,
  // then one holding less than a word
  assign engine_codegen_fetch_urgent = memory_mode && (room_q > FILL_W'(BUFFER_CHIPS - LOOKAHEAD));
  assign engine_codegen_fetch_needy  = memory_mode && (filled_q < FILL_W'(WORD_CHIPS));

  // Stream outputs
  always_comb begin
    for (int position = 0; position < LOOKAHEAD; position++) begin
      if (memory_mode) begin
        engine_codegen_chip[position] = code_chip_e'(
            ring_q[CHIP_BITS*POINTER_W'(read_pointer_q+POINTER_W'(position))+:CHIP_BITS]);
      end else if (lfsr_mode) begin
        engine_codegen_chip[position] = chip_from_bit(lfsr_bit[position]);
      end else begin
        engine_codegen_chip[position] = CHIP_ZERO;
      end
    end
  end

  assign engine_codegen_valid = memory_mode ? memory_valid : active_q;

endmodule
