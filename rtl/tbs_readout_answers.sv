// Readout first-path answers: results matched to waiting captures, and given up
//
// Every capture that takes a wait entry waits here for one result per code. Results come in
// capture and code order and go to the oldest waiting capture, and their TOA and computed bit
// are kept by wait entry and code until the header is built. When the intake says that it is
// crowded, the oldest held capture still missing results is given up, and the results of its
// unanswered codes are dropped by count when they come.
module tbs_readout_answers
  import tbs_pkg::*;
#(
    parameter int unsigned WAITING = 128,
    localparam int unsigned WAIT_W = $clog2(WAITING),
    localparam int unsigned CODE_ADDR_W = WAIT_W + SLOT_IDX_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           firstpath_readout_valid,
    input  toa_result_t                    firstpath_readout_toa,
    // Wait entries taken and built
    input  logic                           intake_answers_start,
    input  logic        [        WAIT_W:0] intake_answers_wait_ptr,
    input  logic        [CODE_COUNT_W-1:0] intake_answers_codes,
    input  logic        [       TAG_W-1:0] intake_answers_tag,
    input  logic                           intake_answers_crowded,
    input  logic                           intake_answers_head_closed,
    input  logic                           intake_answers_builder_busy,
    input  logic                           intake_answers_taken,
    output logic                           answers_intake_head_answered,
    // Stored answers, read by the header builder
    input  logic                           intake_answers_toa_read,
    input  logic        [ CODE_ADDR_W-1:0] intake_answers_toa_addr,
    output logic        [      TIME_W-1:0] answers_intake_toa,
    input  logic        [      WAIT_W-1:0] intake_answers_computed_entry,
    output logic        [       SLOTS-1:0] answers_intake_computed
);

  localparam int unsigned HELD_W = $clog2(WAITING + 1);
  localparam int unsigned CODE_ENTRIES = WAITING * SLOTS;
  localparam int unsigned RESULTS = 8;
  localparam int unsigned RESULT_SLICES = 4;
  localparam int unsigned SKIP_W = 12;

  logic [WAIT_W:0] wait_ptr;
  logic [WAIT_W-1:0] wait_entry;
  logic first_beat;
  logic head_closed;
  logic head_taken;
  logic builder_busy;

  assign wait_ptr = intake_answers_wait_ptr;
  assign wait_entry = wait_ptr[WAIT_W-1:0];
  assign first_beat = intake_answers_start;
  assign head_closed = intake_answers_head_closed;
  assign head_taken = intake_answers_taken;
  assign builder_busy = intake_answers_builder_busy;

  // Captures awaiting first-path results
  // K and the tag of every wait entry, written on the first beat. The entries from
  // answer_entry up to the allocation pointer are the captures still missing results, oldest
  // first. The pointers carry a wrap bit so that 128 waiting captures are told from none. The
  // head's K is kept in a register of its own, loaded from the next entry as the head moves or
  // from the first beat that writes the head entry, so matching never waits for the entry mux.
  logic [WAIT_W:0] answer_ptr_q;
  logic [WAIT_W-1:0] answer_entry;
  logic [WAIT_W-1:0] answer_next_q;
  logic [WAITING-1:0][CODE_COUNT_W-1:0] wait_codes_q;
  logic [CODE_COUNT_W-1:0] awaiting_codes_q;
  logic head_written;
  logic next_written;
  // Tags are only read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WAITING-1:0][TAG_W-1:0] wait_tag_q;
  logic [TAG_W-1:0] awaiting_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CODE_COUNT_W-1:0] awaiting_codes;
  logic awaiting_valid;
  logic awaiting_pop;

  assign answer_entry = answer_ptr_q[WAIT_W-1:0];

  // Registered, so that a result's pop waits for no pointer compare
  logic awaiting_valid_q;
  logic [WAIT_W:0] awaiting_next;

  assign awaiting_next = wait_ptr + (WAIT_W + 1)'(first_beat) - answer_ptr_q
      - (WAIT_W + 1)'(awaiting_pop);
  assign awaiting_valid = awaiting_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_valid_q <= 1'b0;
    end else begin
      awaiting_valid_q <= (awaiting_next != '0);
    end
  end

  assign awaiting_codes = awaiting_codes_q;
  assign head_written   = first_beat && (wait_entry == answer_entry);
  assign next_written   = first_beat && (wait_entry == answer_next_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_next_q <= WAIT_W'(1);
      awaiting_codes_q <= '0;
    end else if (awaiting_pop) begin
      answer_next_q <= answer_next_q + 1'b1;
      awaiting_codes_q <= next_written ? intake_answers_codes : wait_codes_q[answer_next_q];
    end else if (head_written) begin
      awaiting_codes_q <= intake_answers_codes;
    end
  end

  assign awaiting_tag = wait_tag_q[answer_entry];

  always_ff @(posedge clk) begin
    if (first_beat) begin
      wait_codes_q[wait_entry] <= intake_answers_codes;
      wait_tag_q[wait_entry]   <= intake_answers_tag;
    end
  end

  // First-path results, in arrival order
  // The estimator answers every code of every capture once, in capture and code order, and may
  // run ahead of a capture's first beat, so results wait here for their capture. The queue cannot
  // hold the estimator, and the checker flags a push into a full queue.
  logic result_valid;
  logic result_pop;
  // Tags and codes, and the queue's room, are only read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  toa_result_t result_head;
  logic result_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The result is wide and its pop comes late, so the output stage steers in four slices.
  tbs_fifo #(
      .WIDTH ($bits(toa_result_t)),
      .DEPTH (RESULTS),
      .SLICES(RESULT_SLICES)
  ) u_results (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(firstpath_readout_valid),
      .push_ready(result_push_ready),
      .push_data (firstpath_readout_toa),
      .pop_valid (result_valid),
      .pop_ready (result_pop),
      .pop_data  (result_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Matching
  // A result goes to the oldest awaiting capture, code by code, unless it belongs to a code that
  // was given up. Those results are the next skip_q ones in order, and they are dropped.
  logic [SKIP_W-1:0] skip_q;
  logic [SKIP_W-1:0] skip_next;
  logic skipping_q;
  logic skip;
  logic match;
  logic match_last;
  logic give_up;
  logic [SLOT_IDX_W-1:0] match_code_q;
  logic [HELD_W-1:0] answered_q;
  logic [WAITING-1:0][SLOTS-1:0] computed_q;
  logic [CODE_COUNT_W-1:0] given_up_codes;

  assign skip = result_valid && skipping_q;
  assign match = result_valid && !skipping_q && awaiting_valid;
  assign match_last = match && (CODE_COUNT_W'(match_code_q) + 1'b1 == awaiting_codes);
  assign result_pop = skip || match;

  // Give-up
  // Only the oldest held record is given up, once its last beat is in, so that the wait entry
  // it frees is the next one to be built. answered_q counts records with every result in that
  // are not yet taken by the header writer, and when it is zero the awaiting head is the oldest
  // held record. A header being built still holds its entry, so we wait for the builder to
  // finish before we look again, or one give-up would be followed by a second.
  assign give_up = intake_answers_crowded && (answered_q == '0) && head_closed && awaiting_valid
      && !match && !builder_busy;
  assign given_up_codes = awaiting_codes - CODE_COUNT_W'(match_code_q);
  assign awaiting_pop = match_last || give_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_code_q <= '0;
    end else if (awaiting_pop) begin
      match_code_q <= '0;
    end else if (match) begin
      match_code_q <= match_code_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_ptr_q <= '0;
    end else if (awaiting_pop) begin
      answer_ptr_q <= answer_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else if (awaiting_pop != head_taken) begin
      answered_q <= awaiting_pop ? answered_q + 1'b1 : answered_q - 1'b1;
    end
  end

  // Answered head, a cycle ahead
  // The intake's header pop reads this flag, so it is registered from the count's next value
  // rather than decoded from the count after the edge. The checker asserts that they agree.
  logic answered_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_any_q <= 1'b0;
    end else begin
      answered_any_q <= awaiting_pop || (answered_q > HELD_W'(1))
          || (answered_q == HELD_W'(1) && !head_taken);
    end
  end

  assign skip_next = skip_q - SKIP_W'(skip) + (give_up ? SKIP_W'(given_up_codes) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= '0;
      skipping_q <= 1'b0;
    end else if (skip || give_up) begin
      skip_q <= skip_next;
      skipping_q <= (skip_next != '0);
    end
  end

  // Computed bits, cleared when the entry is taken and set by a computed result
  // The result is written a cycle late. The header writer reads the bits two cycles after the
  // last match at the earliest, and an entry is taken again only after its header is built.
  logic computed_write_q;
  logic [CODE_ADDR_W-1:0] computed_addr_q;
  logic computed_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      computed_write_q <= 1'b0;
    end else begin
      computed_write_q <= match;
    end
  end

  always_ff @(posedge clk) begin
    if (match) begin
      computed_addr_q  <= {answer_entry, match_code_q};
      computed_value_q <= result_head.computed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      computed_q <= '0;
    end else begin
      if (first_beat) begin
        computed_q[wait_entry] <= '0;
      end
      if (computed_write_q) begin
        computed_q[computed_addr_q[CODE_ADDR_W-1:SLOT_IDX_W]][computed_addr_q[SLOT_IDX_W-1:0]]
            <= computed_value_q;
      end
    end
  end

  // A refused capture's TOAs are stored as well and never read
  tbs_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(CODE_ENTRIES)
  ) u_toa_store (
      .clk         (clk),
      .write_enable(match),
      .write_addr  ({answer_entry, match_code_q}),
      .write_data  (result_head.toa),
      .read_enable (intake_answers_toa_read),
      .read_addr   (intake_answers_toa_addr),
      .read_data   (answers_intake_toa)
  );

  assign answers_intake_head_answered = answered_any_q;
  // The bits of the capture the builder takes next, with a write still on its way forwarded
  always_comb begin
    answers_intake_computed = computed_q[intake_answers_computed_entry];
    if (computed_write_q
        && (computed_addr_q[CODE_ADDR_W-1:SLOT_IDX_W] == intake_answers_computed_entry)) begin
      answers_intake_computed[computed_addr_q[SLOT_IDX_W-1:0]] = computed_value_q;
    end
  end

endmodule
