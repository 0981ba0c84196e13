// Period sums to CORDIC vectors
//
// In the FLL stage each period's prompt is normalized alone into the FLL vector, and in the PLL
// stage periods add into update blocks of 2^U periods whose P, E and L share one shift. Periods
// wait in a queue until their stage is known, because the FLL decision of one period lands after
// the next periods have ended. Every period's prompt power also goes to acquisition. Periods
// that touched a scrambled capture go nowhere, and while a pattern is committed a period waits
// for acquisition's verdict and is dropped from the loops when it missed.
module tbs_tracking_vectors
  import tbs_pkg::*;
  import tbs_tracking_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   flush,
    input  logic            [                 3:0] log2_periods,
    input  logic                                   fll_stage,
    input  logic                                   pull_stage,
    input  logic                                   loops_vectors_fll_done,
    input  logic                                   fingers_loops_valid,
    input  period_fingers_t                        fingers_loops_period,
    input  capture_mark_t                          fingers_loops_capture,
    input  logic            [RUN_PERIOD_LOW_W-1:0] fingers_loops_run_period,
    input  logic                                   fingers_loops_scrambled,
    input  logic                                   pattern,
    input  logic                                   acquisition_tracking_verdict_valid,
    input  logic                                   acquisition_tracking_verdict_miss,
    input  logic            [RUN_PERIOD_LOW_W-1:0] acquisition_tracking_verdict_period,
    output logic                                   vectors_loops_fll_hold,
    output prompt_power_t                          tracking_acquisition_prompt,
    output logic                                   cordic_in_valid,
    output vector_kind_e                           cordic_in_tag,
    output cordic_vector_t                         cordic_in_vector
);

  localparam int unsigned SQUARE_W = 2 * PERIOD_FINGER_W;
  localparam int unsigned QUEUE_PTR_W = $clog2(PERIOD_QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam int unsigned BLOCK_W = TRACK_LOG2_PERIODS_MAX;

  function automatic finger_value_t widen(input period_value_t value);
    finger_value_t result;
    result.i = FINGER_W'(value.i);
    result.q = FINGER_W'(value.q);
    return result;
  endfunction

  function automatic finger_value_t add_value(input finger_value_t sum, input period_value_t value);
    finger_value_t result;
    result.i = sum.i + FINGER_W'(value.i);
    result.q = sum.q + FINGER_W'(value.q);
    return result;
  endfunction

  function automatic logic [FINGER_W-1:0] fold_value(input finger_value_t value);
    return fold(value.i) | fold(value.q);
  endfunction

  function automatic cordic_vector_t shift_value(input finger_value_t value,
                                                 input logic [SHIFT_W-1:0] shift);
    cordic_vector_t vector;
    vector.x = CORDIC_W'(value.i >>> shift);
    vector.y = CORDIC_W'(value.q >>> shift);
    return vector;
  endfunction

  // Copies of the flush, one per register group, because it comes late from control and a
  // single net would steer every vector register
  localparam int unsigned FLUSH_COPIES = 8;

  (* dont_touch *)
  logic [FLUSH_COPIES-1:0] flush_copy;

  assign flush_copy = {FLUSH_COPIES{flush}};

  // A period that touched a scrambled capture is not decided and never reaches the loops
  logic period_open;

  assign period_open = fingers_loops_valid && !fingers_loops_scrambled;

  // Prompt power
  // Each square is built from 10-bit halves, x^2 = h^2 2^20 + h l 2^11 + l^2, because a full
  // 20 x 20 product does not fit one cycle. Periods are at least five cycles apart.
  localparam int unsigned HALF_W = PERIOD_FINGER_W / 2;

  typedef struct packed {
    logic signed [2*HALF_W-1:0] high_high;
    logic signed [2*HALF_W:0]   high_low;
    logic [2*HALF_W-1:0]        low_low;
  } partial_t;

  function automatic partial_t partial_squares(input logic signed [PERIOD_FINGER_W-1:0] value);
    logic signed [HALF_W-1:0] high;
    logic signed [  HALF_W:0] low;
    partial_t                 partial;
    high              = value[PERIOD_FINGER_W-1:HALF_W];
    low               = {1'b0, value[HALF_W-1:0]};
    partial.high_high = high * high;
    partial.high_low  = high * low;
    partial.low_low   = value[HALF_W-1:0] * value[HALF_W-1:0];
    return partial;
  endfunction

  function automatic logic signed [SQUARE_W-1:0] square(input partial_t partial);
    return (SQUARE_W'(partial.high_high) <<< (2 * HALF_W)) + (SQUARE_W'(partial.high_low) <<< (
        HALF_W + 1)) + SQUARE_W'({1'b0, partial.low_low});
  endfunction

  typedef struct packed {
    logic [RUN_PERIOD_LOW_W-1:0] run_period_low;
    capture_mark_t               capture;
  } period_mark_t;

  logic                         power_valid_s0;
  logic                         power_valid_s1;
  logic                         power_valid_s2;
  period_value_t                prompt_s0;
  period_mark_t                 mark_s0;
  period_mark_t                 mark_s1;
  period_mark_t                 mark_s2;
  partial_t                     partial_i_s1;
  partial_t                     partial_q_s1;
  logic signed   [SQUARE_W-1:0] square_i_s2;
  logic signed   [SQUARE_W-1:0] square_q_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid_s0              <= 1'b0;
      power_valid_s1              <= 1'b0;
      power_valid_s2              <= 1'b0;
      tracking_acquisition_prompt <= '0;
    end else if (flush_copy[0]) begin
      power_valid_s0              <= 1'b0;
      power_valid_s1              <= 1'b0;
      power_valid_s2              <= 1'b0;
      tracking_acquisition_prompt <= '0;
    end else begin
      power_valid_s0                    <= period_open;
      power_valid_s1                    <= power_valid_s0;
      power_valid_s2                    <= power_valid_s1;
      tracking_acquisition_prompt.valid <= power_valid_s2;
      if (power_valid_s2) begin
        tracking_acquisition_prompt.power <= PROMPT_POWER_W'(square_i_s2)
            + PROMPT_POWER_W'(square_q_s2);
        tracking_acquisition_prompt.capture <= mark_s2.capture;
        tracking_acquisition_prompt.run_period_low <= mark_s2.run_period_low;
      end
    end
  end

  // The prompt is copied first, because the period register also fans out to the queue and
  // the FLL, and the half products need the whole cycle.
  always_ff @(posedge clk) begin
    if (period_open) begin
      prompt_s0 <= fingers_loops_period.prompt;
      mark_s0   <= '{run_period_low: fingers_loops_run_period, capture: fingers_loops_capture};
    end
    if (power_valid_s0) begin
      partial_i_s1 <= partial_squares(prompt_s0.i);
      partial_q_s1 <= partial_squares(prompt_s0.q);
      mark_s1      <= mark_s0;
    end
    if (power_valid_s1) begin
      square_i_s2 <= square(partial_i_s1);
      square_q_s2 <= square(partial_q_s1);
      mark_s2     <= mark_s1;
    end
  end

  // FLL vector: fold, shift amount, shift
  logic                          fll_valid_s1;
  logic                          fll_valid_s2;
  logic                          fll_pending_q;
  logic                          fll_issue;
  finger_value_t                 fll_prompt_s1;
  finger_value_t                 fll_prompt_s2;
  logic           [FINGER_W-1:0] fll_folded_s1;
  logic           [ SHIFT_W-1:0] fll_shift_s2;
  cordic_vector_t                fll_vector_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_valid_s1  <= 1'b0;
      fll_valid_s2  <= 1'b0;
      fll_pending_q <= 1'b0;
    end else if (flush_copy[1]) begin
      fll_valid_s1  <= 1'b0;
      fll_valid_s2  <= 1'b0;
      fll_pending_q <= 1'b0;
    end else begin
      fll_valid_s1 <= period_open && fll_stage;
      fll_valid_s2 <= fll_valid_s1;
      if (fll_valid_s2 && fll_stage) begin
        fll_pending_q <= 1'b1;
      end else if (fll_issue || !fll_stage) begin
        fll_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (period_open) begin
      fll_prompt_s1 <= widen(fingers_loops_period.prompt);
      fll_folded_s1 <= fold_value(widen(fingers_loops_period.prompt));
    end
    if (fll_valid_s1) begin
      fll_prompt_s2 <= fll_prompt_s1;
      fll_shift_s2  <= normal_shift(fll_folded_s1);
    end
    if (fll_valid_s2) begin
      fll_vector_q <= shift_value(fll_prompt_s2, fll_shift_s2);
    end
  end

  // Period queue
  // Periods queued during the FLL stage can leave one a cycle once it ends, but each update
  // block needs three CORDIC slots, so a finished block holds the queue for two more cycles.
  localparam int unsigned BLOCK_HOLD_CYCLES = 2;

  logic            [                   1:0] block_hold_q;
  period_fingers_t                          queue_q          [PERIOD_QUEUE_DEPTH];
  logic            [       QUEUE_PTR_W-1:0] queue_write_q;
  logic            [       QUEUE_PTR_W-1:0] queue_read_q;
  logic            [     QUEUE_COUNT_W-1:0] queue_count_q;
  logic                                     queue_push;
  logic                                     queue_pop;
  logic                                     block_ready;
  logic                                     block_pop;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     block_skip;
  /* verilator lint_on UNUSEDSIGNAL */
  period_fingers_t                          queue_head;

  // Verdicts of the queued periods
  // A verdict finds its period by the run period's low bits, which differ across the queue.
  // While a pattern is committed a period leaves for an update block only once its verdict is
  // in, and a withheld period leaves without being summed. An FLL result is held back when its
  // period or the one before was withheld, or when scrambled periods came between them.
  logic            [PERIOD_QUEUE_DEPTH-1:0] entry_live_q;
  logic            [PERIOD_QUEUE_DEPTH-1:0] entry_known_q;
  logic            [PERIOD_QUEUE_DEPTH-1:0] entry_withheld_q;
  logic            [PERIOD_QUEUE_DEPTH-1:0] entry_resumed_q;
  logic            [  RUN_PERIOD_LOW_W-1:0] entry_period_q   [PERIOD_QUEUE_DEPTH];
  logic            [PERIOD_QUEUE_DEPTH-1:0] entry_match;
  logic                                     verdict_valid_q;
  logic                                     verdict_miss_q;
  logic            [  RUN_PERIOD_LOW_W-1:0] verdict_period_q;
  logic                                     gap_q;
  logic                                     last_withheld_q;
  logic                                     head_known;
  logic                                     head_withheld;
  logic                                     head_resumed;

  assign queue_push = period_open;
  assign queue_head = queue_q[queue_read_q];
  assign head_known = entry_known_q[queue_read_q];
  assign head_withheld = entry_withheld_q[queue_read_q];
  assign head_resumed = entry_resumed_q[queue_read_q];
  assign block_ready   = pull_stage && queue_count_q != '0 && block_hold_q == '0
      && (!pattern || head_known);
  assign block_pop = block_ready && !head_withheld;
  assign block_skip = block_ready && head_withheld;
  assign queue_pop = block_ready || loops_vectors_fll_done;

  assign vectors_loops_fll_hold = head_withheld || head_resumed || last_withheld_q;

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_q[queue_write_q]        <= fingers_loops_period;
      entry_period_q[queue_write_q] <= fingers_loops_run_period;
    end
  end

  always_comb begin
    for (int entry = 0; entry < PERIOD_QUEUE_DEPTH; entry++) begin
      entry_match[entry] = verdict_valid_q && entry_live_q[entry]
          && entry_period_q[entry] == verdict_period_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_q  <= 1'b0;
      verdict_miss_q   <= 1'b0;
      verdict_period_q <= '0;
    end else begin
      verdict_valid_q <= acquisition_tracking_verdict_valid && !flush_copy[6];
      if (acquisition_tracking_verdict_valid) begin
        verdict_miss_q   <= acquisition_tracking_verdict_miss;
        verdict_period_q <= acquisition_tracking_verdict_period;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_live_q     <= '0;
      entry_known_q    <= '0;
      entry_withheld_q <= '0;
      entry_resumed_q  <= '0;
      gap_q            <= 1'b0;
      last_withheld_q  <= 1'b0;
    end else if (flush_copy[7]) begin
      entry_live_q     <= '0;
      entry_known_q    <= '0;
      entry_withheld_q <= '0;
      entry_resumed_q  <= '0;
      gap_q            <= 1'b0;
      last_withheld_q  <= 1'b0;
    end else begin
      for (int entry = 0; entry < PERIOD_QUEUE_DEPTH; entry++) begin
        if (entry_match[entry]) begin
          entry_known_q[entry]    <= 1'b1;
          entry_withheld_q[entry] <= pattern && verdict_miss_q;
        end
      end
      if (queue_pop) begin
        entry_live_q[queue_read_q] <= 1'b0;
        last_withheld_q            <= head_withheld;
      end
      if (queue_push) begin
        entry_live_q[queue_write_q]     <= 1'b1;
        entry_known_q[queue_write_q]    <= 1'b0;
        entry_withheld_q[queue_write_q] <= 1'b0;
        entry_resumed_q[queue_write_q]  <= gap_q;
      end
      if (fingers_loops_valid) begin
        gap_q <= fingers_loops_scrambled;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else if (flush_copy[2]) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      queue_write_q <= queue_write_q + QUEUE_PTR_W'(queue_push);
      queue_read_q  <= queue_read_q + QUEUE_PTR_W'(queue_pop);
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);
    end
  end

  // Update blocks
  logic            [BLOCK_W-1:0] block_index_q;
  logic            [BLOCK_W-1:0] block_last_index;
  logic                          block_first;
  logic                          block_done;
  update_fingers_t               block_sum_q;
  update_fingers_t               block_next;

  always_comb begin
    block_last_index = '1;
    if (log2_periods < 4'(BLOCK_W)) begin
      block_last_index = BLOCK_W'((1 << log2_periods) - 1);
    end
  end

  assign block_first = block_index_q == '0;
  assign block_done  = block_pop && block_index_q == block_last_index;

  always_comb begin
    if (block_first) begin
      block_next.prompt = widen(queue_head.prompt);
      block_next.early  = widen(queue_head.early);
      block_next.late   = widen(queue_head.late);
    end else begin
      block_next.prompt = add_value(block_sum_q.prompt, queue_head.prompt);
      block_next.early  = add_value(block_sum_q.early, queue_head.early);
      block_next.late   = add_value(block_sum_q.late, queue_head.late);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_index_q <= '0;
      block_hold_q  <= '0;
    end else if (flush_copy[3]) begin
      block_index_q <= '0;
      block_hold_q  <= '0;
    end else begin
      if (block_pop) begin
        block_index_q <= block_done ? '0 : block_index_q + BLOCK_W'(1);
      end
      if (block_done) begin
        block_hold_q <= 2'(BLOCK_HOLD_CYCLES);
      end else if (block_hold_q != '0) begin
        block_hold_q <= block_hold_q - 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_pop) begin
      block_sum_q <= block_next;
    end
  end

  // Update vectors: fold, shift amount, shift
  logic                           update_valid_s1;
  logic                           update_valid_s2;
  logic                           update_valid_s3;
  update_fingers_t                update_s1;
  update_fingers_t                update_s2;
  update_fingers_t                update_s3;
  logic            [FINGER_W-1:0] update_folded_s2;
  logic            [ SHIFT_W-1:0] update_shift_s3;
  logic            [         2:0] update_pending_q;
  cordic_vector_t  [         2:0] update_vector_q;
  logic            [         2:0] update_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_s1  <= 1'b0;
      update_valid_s2  <= 1'b0;
      update_valid_s3  <= 1'b0;
      update_pending_q <= '0;
    end else if (flush_copy[4]) begin
      update_valid_s1  <= 1'b0;
      update_valid_s2  <= 1'b0;
      update_valid_s3  <= 1'b0;
      update_pending_q <= '0;
    end else begin
      update_valid_s1 <= block_done;
      update_valid_s2 <= update_valid_s1;
      update_valid_s3 <= update_valid_s2;
      if (update_valid_s3) begin
        update_pending_q <= '1;
      end else begin
        update_pending_q <= update_pending_q & ~update_issue;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_done) begin
      update_s1 <= block_next;
    end
    if (update_valid_s1) begin
      update_s2 <= update_s1;
      update_folded_s2 <= fold_value(
          update_s1.prompt
      ) | fold_value(
          update_s1.early
      ) | fold_value(
          update_s1.late
      );
    end
    if (update_valid_s2) begin
      update_s3       <= update_s2;
      update_shift_s3 <= normal_shift(update_folded_s2);
    end
    if (update_valid_s3) begin
      update_vector_q[0] <= shift_value(update_s3.prompt, update_shift_s3);
      update_vector_q[1] <= shift_value(update_s3.early, update_shift_s3);
      update_vector_q[2] <= shift_value(update_s3.late, update_shift_s3);
    end
  end

  // Issue, one vector a cycle: FLL first, then prompt, early and late in order
  // FLL vectors still in the pipe when the stage ends are dropped, because their results would
  // be ignored and their slots are needed by the first update blocks
  always_comb begin
    fll_issue    = fll_pending_q && fll_stage;
    update_issue = '0;
    if (!fll_issue) begin
      if (update_pending_q[0]) begin
        update_issue[0] = 1'b1;
      end else if (update_pending_q[1]) begin
        update_issue[1] = 1'b1;
      end else if (update_pending_q[2]) begin
        update_issue[2] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_in_valid <= 1'b0;
    end else if (flush_copy[5]) begin
      cordic_in_valid <= 1'b0;
    end else begin
      cordic_in_valid <= fll_issue || update_issue != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (fll_issue) begin
      cordic_in_tag    <= VECTOR_FLL;
      cordic_in_vector <= fll_vector_q;
    end else if (update_issue[0]) begin
      cordic_in_tag    <= VECTOR_PROMPT;
      cordic_in_vector <= update_vector_q[0];
    end else if (update_issue[1]) begin
      cordic_in_tag    <= VECTOR_EARLY;
      cordic_in_vector <= update_vector_q[1];
    end else if (update_issue[2]) begin
      cordic_in_tag    <= VECTOR_LATE;
      cordic_in_vector <= update_vector_q[2];
    end
  end

endmodule
