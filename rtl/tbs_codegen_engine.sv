// Code stream engine
//
// One engine streams a slot's chips in order and shows the next three every cycle. LFSR slots
// step one or two registers up to three times a cycle through a combinational lookahead and
// reload the seed after chip N-1. Memory slots prefetch 16-chip words through the code memory's
// read ports into a 64-chip ring, and the words holding the code's first and last chips are kept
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

  // First fetch of a period
  logic [COUNT_W-1:0] restart_to_word_end;
  logic               restart_short;
  logic [COUNT_W-1:0] restart_count;

  assign restart_to_word_end = COUNT_W'(WORD_CHIPS)
      - COUNT_W'(codegen_engine_slot.mem_base[OFFSET_W-1:0]);
  assign restart_short = CODE_LEN_W'(restart_to_word_end) < codegen_engine_length;
  assign restart_count = restart_short ? restart_to_word_end : COUNT_W'(codegen_engine_length);

  // Slot registers
  logic                             restart_q;
  logic                             active_q;
  slot_kind_e                       kind_q;
  logic       [     CODE_LEN_W-1:0] length_q;
  lfsr_t                            taps_a_q;
  lfsr_t                            taps_b_q;
  lfsr_t                            mask_a_q;
  lfsr_t                            mask_b_q;
  lfsr_t                            seed_a_q;
  lfsr_t                            seed_b_q;
  logic       [    CHIP_ADDR_W-1:0] base_q;
  logic       [CODE_MEM_ADDR_W-1:0] head_index_q;
  logic       [CODE_MEM_ADDR_W-1:0] tail_index_q;
  logic       [        COUNT_W-1:0] first_count_q;
  logic                             first_wraps_q;
  logic                             first_is_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= codegen_engine_restart;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      kind_q <= SLOT_UNUSED;
      length_q <= '0;
      taps_a_q <= '0;
      taps_b_q <= '0;
      mask_a_q <= '0;
      mask_b_q <= '0;
      seed_a_q <= '0;
      seed_b_q <= '0;
      base_q <= '0;
      head_index_q <= '0;
      tail_index_q <= '0;
      first_count_q <= '0;
      first_wraps_q <= 1'b0;
      first_is_tail_q <= 1'b0;
    end else if (codegen_engine_restart) begin
      active_q <= 1'b1;
      kind_q <= codegen_engine_slot.kind;
      length_q <= codegen_engine_length;
      taps_a_q <= codegen_engine_slot.lfsr_a.taps & restart_mask_a;
      taps_b_q <= codegen_engine_slot.lfsr_b.taps & restart_mask_b;
      mask_a_q <= restart_mask_a;
      mask_b_q <= restart_mask_b;
      seed_a_q <= codegen_engine_slot.lfsr_a.seed & restart_mask_a;
      seed_b_q <= codegen_engine_slot.lfsr_b.seed & restart_mask_b;
      base_q <= codegen_engine_slot.mem_base;
      head_index_q <= restart_head_word;
      tail_index_q <= restart_tail_word;
      first_count_q <= restart_count;
      first_wraps_q <= !restart_short;
      first_is_tail_q <= restart_head_word == restart_tail_word;
    end
  end

  logic lfsr_mode;
  logic gold_mode;
  logic memory_mode;

  assign lfsr_mode   = active_q && ((kind_q == SLOT_MSEQ) || (kind_q == SLOT_GOLD));
  assign gold_mode   = kind_q == SLOT_GOLD;
  assign memory_mode = active_q && (kind_q == SLOT_MEMORY);

  // LFSR lookahead
  // state_* holds the chip at the head of the stream. left counts the chips up to the end of
  // the period, so a lookahead position j at or past left comes from the seed instead.
  // A restart does not load state_*_q. In the cycle after it the lookahead starts from the
  // seed through restart_q instead, because the restart input arrives late and, steering
  // state_*_q directly, was spread over every lookahead stage.
  lfsr_t                  state_a_q;
  lfsr_t                  state_b_q;
  logic  [CODE_LEN_W-1:0] left_q;
  lfsr_t                  state_a;
  lfsr_t                  state_b;
  logic  [CODE_LEN_W-1:0] left;
  lfsr_t                  ahead_a   [LOOKAHEAD+1];
  lfsr_t                  ahead_b   [LOOKAHEAD+1];
  lfsr_t                  wrap_a    [LOOKAHEAD+1];
  lfsr_t                  wrap_b    [LOOKAHEAD+1];
  logic  [ LOOKAHEAD-1:0] lfsr_bit;

  assign state_a = restart_q ? seed_a_q : state_a_q;
  assign state_b = restart_q ? seed_b_q : state_b_q;
  assign left    = restart_q ? length_q : left_q;

  assign ahead_a[0] = state_a;
  assign ahead_b[0] = state_b;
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

  // Stream positions a take can reach
  lfsr_t                  position_a   [LOOKAHEAD+1];
  lfsr_t                  position_b   [LOOKAHEAD+1];
  logic  [CODE_LEN_W-1:0] position_left[LOOKAHEAD+1];

  always_comb begin
    for (int position = 0; position <= LOOKAHEAD; position++) begin
      if (CODE_LEN_W'(position) < left) begin
        position_a[position]    = ahead_a[position];
        position_b[position]    = ahead_b[position];
        position_left[position] = left - CODE_LEN_W'(position);
      end else begin
        position_a[position]    = wrap_a[AHEAD_IDX_W'(CODE_LEN_W'(position)-left)];
        position_b[position]    = wrap_b[AHEAD_IDX_W'(CODE_LEN_W'(position)-left)];
        position_left[position] = length_q + left - CODE_LEN_W'(position);
      end
    end
  end

  always_comb begin
    for (int position = 0; position < LOOKAHEAD; position++) begin
      lfsr_bit[position] = |(position_a[position] & top_a)
          ^ (gold_mode && |(position_b[position] & top_b));
    end
  end

  // LFSR advance
  // The take arrives late, so it only selects among positions formed from registers
  logic [TAKE_W-1:0] lfsr_take;

  assign lfsr_take = lfsr_mode ? codegen_engine_take : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_a_q <= '0;
      state_b_q <= '0;
      left_q    <= '0;
    end else if (restart_q || (lfsr_take != '0)) begin
      state_a_q <= position_a[lfsr_take];
      state_b_q <= position_b[lfsr_take];
      left_q    <= position_left[lfsr_take];
    end
  end

  // Fetch address
  // fetch_left_q counts the chips up to the end of the period from fetch_address_q, so a fetch
  // never crosses a period wrap. The words holding the code's first and last chips are kept
  // once read, because short codes would otherwise spend two reads a period on a few chips.
  // The size of the next fetch and whether it hits a kept word are worked out when the
  // current one issues, which keeps the compares off the read-port arbitration.
  logic [    CHIP_ADDR_W-1:0] fetch_address_q;
  logic [     CODE_LEN_W-1:0] fetch_left_q;
  logic [        COUNT_W-1:0] fetch_count_q;
  logic                       fetch_wraps_q;
  logic                       fetch_is_head_q;
  logic                       fetch_is_tail_q;
  logic                       head_kept_q;
  logic                       tail_kept_q;
  logic [         FILL_W-1:0] room_q;
  logic [       OFFSET_W-1:0] fetch_offset;
  logic                       fetch_fits;
  logic                       fetch_issue;
  logic                       fetch_from_head;
  logic                       fetch_from_tail;
  logic [     CODE_LEN_W-1:0] step_left;
  logic                       step_short;
  logic [CODE_MEM_ADDR_W-1:0] step_word;

  assign fetch_offset = fetch_address_q[OFFSET_W-1:0];
  assign engine_codegen_fetch_word = fetch_address_q[CHIP_ADDR_W-1:OFFSET_W];
  assign fetch_from_head = fetch_is_head_q && head_kept_q;
  assign fetch_from_tail = fetch_is_tail_q && tail_kept_q && !fetch_from_head;
  assign fetch_fits = memory_mode && (FILL_W'(fetch_count_q) <= room_q);
  assign engine_codegen_fetch_request = fetch_fits && !fetch_from_head && !fetch_from_tail;
  assign fetch_issue = fetch_fits
      && (fetch_from_head || fetch_from_tail || codegen_engine_fetch_grant);

  // A fetch that does not wrap runs to the end of its word, so the next one starts a word
  assign step_left = fetch_left_q - CODE_LEN_W'(fetch_count_q);
  assign step_short = CODE_LEN_W'(WORD_CHIPS) < step_left;
  assign step_word = engine_codegen_fetch_word + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_address_q <= '0;
      fetch_left_q    <= '0;
      fetch_count_q   <= '0;
      fetch_wraps_q   <= 1'b0;
      fetch_is_head_q <= 1'b0;
      fetch_is_tail_q <= 1'b0;
      head_kept_q     <= 1'b0;
      tail_kept_q     <= 1'b0;
    end else if (codegen_engine_restart) begin
      fetch_address_q <= codegen_engine_slot.mem_base;
      fetch_left_q    <= codegen_engine_length;
      fetch_count_q   <= restart_count;
      fetch_wraps_q   <= !restart_short;
      fetch_is_head_q <= 1'b1;
      fetch_is_tail_q <= restart_head_word == restart_tail_word;
      head_kept_q     <= 1'b0;
      tail_kept_q     <= 1'b0;
    end else if (fetch_issue) begin
      head_kept_q <= head_kept_q || fetch_is_head_q;
      tail_kept_q <= tail_kept_q || fetch_is_tail_q;
      if (fetch_wraps_q) begin
        fetch_address_q <= base_q;
        fetch_left_q    <= length_q;
        fetch_count_q   <= first_count_q;
        fetch_wraps_q   <= first_wraps_q;
        fetch_is_head_q <= 1'b1;
        fetch_is_tail_q <= first_is_tail_q;
      end else begin
        fetch_address_q <= fetch_address_q + CHIP_ADDR_W'(fetch_count_q);
        fetch_left_q    <= step_left;
        fetch_count_q   <= step_short ? COUNT_W'(WORD_CHIPS) : COUNT_W'(step_left);
        fetch_wraps_q   <= !step_short;
        fetch_is_head_q <= step_word == head_index_q;
        fetch_is_tail_q <= step_word == tail_index_q;
      end
    end
  end

  // Ring write position of an issued fetch
  // A fetch arrives one cycle after its issue, when the write pointer has moved by the word
  // arriving now. The ring entries it fills and the rotation of its word are worked out here
  // and registered, which keeps the write-pointer decode off the ring write enables.
  logic [     POINTER_W-1:0] write_pointer_q;
  logic [       COUNT_W-1:0] arrive_added;
  logic [     POINTER_W-1:0] issue_pointer;
  logic [      OFFSET_W-1:0] issue_shift;
  logic [  BUFFER_CHIPS-1:0] issue_count_mask;
  logic [2*BUFFER_CHIPS-1:0] issue_mask_doubled;
  logic [  BUFFER_CHIPS-1:0] issue_mask;

  assign issue_pointer = write_pointer_q + POINTER_W'(arrive_added);
  assign issue_shift = OFFSET_W'(issue_pointer) - fetch_offset;
  assign issue_count_mask = (BUFFER_CHIPS'(1) << fetch_count_q) - BUFFER_CHIPS'(1);
  assign issue_mask_doubled = {issue_count_mask, issue_count_mask};
  assign issue_mask = issue_mask_doubled[BUFFER_CHIPS-int'(issue_pointer)+:BUFFER_CHIPS];

  // Arrival of a fetched word
  // Only arrive_valid_q depends on the issue. The other fields are taken every cycle and read
  // only with it, which keeps the issue decision off their enables.
  // A kept word is written when its read data arrives, and a later fetch that takes it from
  // the keeper arrives a cycle after that at the earliest.
  logic                    arrive_valid_q;
  logic                    arrive_from_head_q;
  logic                    arrive_from_tail_q;
  logic                    arrive_keep_head_q;
  logic                    arrive_keep_tail_q;
  logic [    OFFSET_W-1:0] arrive_rotate_q;
  logic [BUFFER_CHIPS-1:0] arrive_mask_q;
  logic [     COUNT_W-1:0] arrive_count_q;
  logic [      WORD_W-1:0] head_word_q;
  logic [      WORD_W-1:0] tail_word_q;
  logic [      WORD_W-1:0] arrive_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid_q     <= 1'b0;
      arrive_from_head_q <= 1'b0;
      arrive_from_tail_q <= 1'b0;
      arrive_keep_head_q <= 1'b0;
      arrive_keep_tail_q <= 1'b0;
      arrive_rotate_q    <= '0;
      arrive_mask_q      <= '0;
      arrive_count_q     <= '0;
    end else begin
      arrive_valid_q     <= fetch_issue && !codegen_engine_restart;
      arrive_from_head_q <= fetch_from_head;
      arrive_from_tail_q <= fetch_from_tail;
      arrive_keep_head_q <= engine_codegen_fetch_request && fetch_is_head_q && !head_kept_q;
      arrive_keep_tail_q <= engine_codegen_fetch_request && fetch_is_tail_q && !tail_kept_q;
      arrive_rotate_q    <= issue_shift;
      arrive_mask_q      <= issue_mask;
      arrive_count_q     <= fetch_count_q;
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
  // Chip k of the word goes to the entry whose index is k plus the rotation, modulo the word.
  // A fetch never runs past its word, so the rotated word repeated around the ring lines up
  // with every entry the mask selects.
  logic [BUFFER_BITS-1:0] ring_q;
  logic [     WORD_W-1:0] arrive_chips;
  logic [   2*WORD_W-1:0] arrive_doubled;
  logic [     WORD_W-1:0] arrive_rotated;

  always_comb begin
    for (int index = 0; index < WORD_CHIPS; index++) begin
      arrive_chips[CHIP_BITS*index+:CHIP_BITS] =
          chip_from_memory(arrive_word[CHIP_BITS*index+:CHIP_BITS]);
    end
  end

  assign arrive_doubled = {arrive_chips, arrive_chips};
  assign arrive_rotated = arrive_doubled[CHIP_BITS*(WORD_CHIPS-int'(arrive_rotate_q))+:WORD_W];

  always_ff @(posedge clk) begin
    if (arrive_valid_q) begin
      for (int entry = 0; entry < BUFFER_CHIPS; entry++) begin
        if (arrive_mask_q[entry]) begin
          ring_q[CHIP_BITS*entry+:CHIP_BITS] <=
              arrive_rotated[CHIP_BITS*(entry%WORD_CHIPS)+:CHIP_BITS];
        end
      end
    end
  end

  // Ring pointers and space
  logic [POINTER_W-1:0] read_pointer_q;
  logic [   FILL_W-1:0] filled_q;
  logic                 memory_valid;
  logic [   TAKE_W-1:0] memory_take;
  logic [  COUNT_W-1:0] issue_reserved;

  // Priming
  // After a restart the stream is held back until a word's worth of chips is buffered, so a
  // consumer taking three a cycle never catches up with the reads that follow. A code shorter
  // than a word needs only its whole period, because every later fetch hits a kept word, and
  // waiting for a word would cost it a third fetch and a fifth cycle of restart latency.
  logic [   FILL_W-1:0] prime_fill;
  logic [   FILL_W-1:0] prime_fill_q;
  logic                 primed_q;

  assign prime_fill = (codegen_engine_length < CODE_LEN_W'(WORD_CHIPS))
      ? FILL_W'(codegen_engine_length) : FILL_W'(WORD_CHIPS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prime_fill_q <= FILL_W'(WORD_CHIPS);
    end else if (codegen_engine_restart) begin
      prime_fill_q <= prime_fill;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q <= 1'b0;
    end else if (codegen_engine_restart) begin
      primed_q <= 1'b0;
    end else if (filled_q >= prime_fill_q) begin
      primed_q <= 1'b1;
    end
  end

  assign memory_valid = memory_mode && (filled_q >= FILL_W'(LOOKAHEAD))
      && (primed_q || (filled_q >= prime_fill_q));
  assign memory_take = memory_valid ? codegen_engine_take : '0;
  assign arrive_added = arrive_valid_q ? arrive_count_q : '0;
  assign issue_reserved = fetch_issue ? fetch_count_q : '0;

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
      write_pointer_q <= issue_pointer;
      read_pointer_q  <= read_pointer_q + POINTER_W'(memory_take);
      filled_q        <= filled_q + FILL_W'(arrive_added) - FILL_W'(memory_take);
      room_q          <= room_q - FILL_W'(issue_reserved) + FILL_W'(memory_take);
    end
  end

  // Read-port priority for a ring holding less than a word
  assign engine_codegen_fetch_needy = memory_mode && (filled_q < FILL_W'(WORD_CHIPS));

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
