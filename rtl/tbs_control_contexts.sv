// Capture context table
//
// Eight contexts, indexed by the capture tag, hold the configuration and running status of every
// capture from its start until the readout has copied its header fields. We offer the lowest
// free tag, load a start's capture set and fold each capture's events into its status. The set
// is the one in force, or the one before the last switch when the start was decided under it.
// A dropped capture keeps its context until the numberer ends it and a short cooling time has
// passed, so its tag is never offered while chips or a period decision may still arrive. The
// live correlator's drop of a scrambled capture is handled as the accumulator's drop is.
module tbs_control_contexts
  import tbs_pkg::*;
  import tbs_control_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  capture_cfg_t                         control_capture_cfg,
    input  logic                                 regs_contexts_take_committed,
    input  slot_kind_e       [        SLOTS-1:0] regs_contexts_slot_kind,
    input  logic             [RECORD_SIZE_W-1:0] regs_contexts_force_beats,
    input  logic             [RECORD_SIZE_W-1:0] regs_contexts_force_scrambled_beats,
    input  capture_start_t                       resampler_control_start,
    input  capture_end_t                         resampler_control_end,
    input  logic                                 resampler_control_dropped_valid,
    input  logic                                 resampler_control_dropped_valid_q,
    input  capture_mark_t                        resampler_control_aborted,
    input  capture_slip_t                        resampler_control_slip,
    input  capture_mark_t                        resampler_control_gap,
    input  capture_clip_t                        resampler_control_clip_q,
    input  period_decision_t                     acquisition_control_period_q,
    input  logic             [        TAG_W-1:0] accumulator_control_dropped_tag_q,
    input  logic             [     CONTEXTS-1:0] accumulator_control_dropped_hot_q,
    input  logic             [        TAG_W-1:0] livecorr_control_dropped_tag_q,
    input  logic             [     CONTEXTS-1:0] livecorr_control_dropped_hot_q,
    input  capture_mark_t                        readout_control_release,
    input  logic                                 sequencer_contexts_counted,
    input  logic                                 sequencer_contexts_lock_lost,
    output capture_cfg_t     [     CONTEXTS-1:0] control_ctx_cfg,
    output capture_status_t  [     CONTEXTS-1:0] control_ctx_status,
    output logic             [        TAG_W-1:0] control_resampler_tag,
    output logic                                 control_resampler_tag_valid,
    output capture_mark_t                        control_accumulator_abort,
    output logic                                 contexts_sequencer_running,
    output logic                                 contexts_sequencer_counted_drop,
    output logic                                 contexts_regs_busy,
    output logic             [RECORD_SIZE_W-1:0] contexts_regs_live_beats,
    output logic             [RECORD_SIZE_W-1:0] contexts_regs_recent_beats,
    output logic                                 contexts_regs_memory_live,
    output logic                                 contexts_regs_drop_event,
    output logic             [             31:0] contexts_regs_captures_started,
    output logic             [             31:0] contexts_regs_captures_dropped,
    output logic             [             31:0] contexts_regs_slip_total,
    output logic             [             31:0] contexts_regs_slip_last
);

  localparam logic [15:0] COUNT16_MAX = '1;
  localparam logic [31:0] COUNT32_MAX = '1;
  localparam logic [MISSED_COUNT_W-1:0] MISSED_MAX = '1;
  // A period decision reaches us at most 32 cycles after the numberer reported the end of the
  // capture that holds the period's last chip (the checker asserts it), so a dropped capture's
  // tag waits 40 cycles before it is offered again and no late decision can land in the next
  // capture to take it
  localparam int unsigned COOL_CYCLES = 40;
  localparam int unsigned COOL_W = $clog2(COOL_CYCLES + 1);
  localparam int unsigned CLIP_LOW_W = 16;
  localparam int unsigned CLIP_HIGH_W = 32 - CLIP_LOW_W;

  logic [CONTEXTS-1:0] allocated_q;
  logic [CONTEXTS-1:0] dropped_q;
  logic [CONTEXTS-1:0] cooling_q;
  logic [CONTEXTS-1:0] cool_start;
  logic [COOL_W-1:0] cool_count_q[CONTEXTS];
  logic [CONTEXTS-1:0] counted_q;
  logic [CONTEXTS-1:0] uses_memory_q;
  capture_cfg_t [CONTEXTS-1:0] cfg_q;
  logic [CONTEXTS-1:0][RECORD_SIZE_W-1:0] record_beats_q;
  logic [CONTEXTS-1:0][RECORD_SIZE_W-1:0] live_beats;
  logic [CONTEXTS/2-1:0][RECORD_SIZE_W-1:0] pair_beats;
  logic [CONTEXTS/2-1:0][RECORD_SIZE_W-1:0] pair_beats_q;
  logic [CONTEXTS/4-1:0][RECORD_SIZE_W-1:0] quad_beats;
  logic [RECORD_SIZE_W-1:0] live_beats_q;
  logic [RECORD_SIZE_W-1:0] recent_beats_q;
  logic recent_hold_q;
  logic [CONTEXTS-1:0] ended;
  capture_status_t [CONTEXTS-1:0] status_q;

  logic running_valid_q;
  logic [TAG_W-1:0] running_tag_q;
  logic running_valid_next;
  logic [TAG_W-1:0] running_tag_next;
  capture_mark_t abort_q;

  logic counted_drop_q;
  logic [15:0] dropped_since_q;
  logic count_start_q;
  logic [1:0] count_drops_q;
  logic count_slip_q;
  logic [PERIOD_W-1:0] count_slip_period_q;
  logic [BIN_IDX_W-1:0] count_slip_bin_q;
  logic [31:0] captures_started;
  logic [31:0] captures_dropped;
  logic [31:0] slip_total;
  logic [31:0] slip_last_q;

  logic [CONTEXTS-1:0] allocate_mask;
  logic [CONTEXTS-1:0] free_mask;
  logic [CONTEXTS-1:0] dropped_set;
  logic [CONTEXTS-1:0] allocated_next;
  logic [TAG_W-1:0] offer_tag;
  logic offer_valid;

  logic [CONTEXTS-1:0] drop_select;
  logic accumulator_drop_hit;
  logic accumulator_drop_ended;
  logic [CONTEXTS-1:0] live_drop_select;
  logic live_drop_hit;
  logic live_drop_ended;
  logic [15:0] live_drop_amount;
  logic [15:0] live_amount_q;
  logic live_drop_q;
  logic [RECORD_SIZE_W-1:0] start_beats;

  // Capture whose record follows each one
  logic start_counts;
  logic last_start_valid_q;
  logic [TAG_W-1:0] last_start_tag_q;
  logic [CONTEXTS-1:0] follow_valid_q;
  logic [TAG_W-1:0] follow_tag_q[CONTEXTS];

  // Hands of a dropped capture's count to that capture, one for each source of drops
  localparam int unsigned HANDS = 2;
  localparam int unsigned HAND_ACCUMULATOR = 0;
  localparam int unsigned HAND_LIVE = 1;
  logic [HANDS-1:0] source_hit;
  logic [TAG_W-1:0] source_tag[HANDS];
  logic [15:0] source_amount[HANDS];
  logic [HANDS-1:0] source_follow_ok;
  logic [TAG_W-1:0] source_follow_tag[HANDS];
  logic [HANDS-1:0] hand_valid_q;
  logic [TAG_W-1:0] hand_tag_q[HANDS];
  logic [16:0] hand_amount_q[HANDS];
  logic [HANDS-1:0] hand_lands;
  logic [HANDS-1:0] hand_forward_wanted;
  logic [HANDS-1:0] hand_forward;
  logic [TAG_W-1:0] hand_forward_tag[HANDS];
  logic [HANDS-1:0] hand_back;
  logic [17:0] hand_both_amount;
  logic [17:0] hand_back_q;
  logic hand_shared;
  logic [18:0] hand_sum[HANDS];
  logic [15:0] hand_value[HANDS];

  // Keystream block of a scrambled start, added a cycle after it
  logic ks_pending_q;
  logic [TAG_W-1:0] ks_tag_q;
  logic [KS_BLOCK_W-1:0] ks_counter_q;
  logic [KS_POS_W-KS_BIT_W-1:0] ks_offset_q;
  logic [KS_BLOCK_W-1:0] ks_block;

  logic abort_hit;
  logic abort_hands_on;
  logic abort_of_start;
  logic [15:0] dropped_drop_amount;
  logic [15:0] abort_amount_q;
  logic [15:0] drop_amount_q;
  logic [19:0] dropped_sum;
  logic [15:0] dropped_pending;
  logic [1:0] drops_now;
  logic accumulator_drop_q;
  logic [1:0] drops_late;
  logic start_uses_memory;

  capture_status_t start_status;

  // Set of a start, and the set in force before the last switch
  capture_cfg_t previous_cfg_q;
  logic [RECORD_SIZE_W-1:0] previous_beats_q;
  logic [RECORD_SIZE_W-1:0] previous_scrambled_beats_q;
  logic start_takes_previous;
  capture_cfg_t start_cfg;
  logic [RECORD_SIZE_W-1:0] start_force_beats;
  logic [RECORD_SIZE_W-1:0] start_force_scrambled_beats;

  // The run period of a decision is only for the miss-run reports
  logic unused_period_low;
  assign unused_period_low = ^acquisition_control_period_q.run_period_low;

  // Drops and aborts
  // A drop only counts for a context that still takes events. When the numberer has already
  // ended the capture, the context goes at once, otherwise it waits for the end mark.
  // The mark also comes decoded, so the count it hands on is picked without a decoder
  assign drop_select = accumulator_control_dropped_hot_q & allocated_q & ~dropped_q;
  assign accumulator_drop_hit = |drop_select;
  assign accumulator_drop_ended = status_q[accumulator_control_dropped_tag_q].ended ||
      (resampler_control_end.valid &&
       resampler_control_end.tag == accumulator_control_dropped_tag_q);
  assign abort_of_start = resampler_control_start.valid && resampler_control_aborted.valid &&
      resampler_control_start.tag == resampler_control_aborted.tag;
  assign abort_hit = resampler_control_aborted.valid &&
      (allocated_q[resampler_control_aborted.tag] || abort_of_start);
  assign abort_hands_on = resampler_control_aborted.valid &&
      allocated_q[resampler_control_aborted.tag] && !dropped_q[resampler_control_aborted.tag] &&
      !(accumulator_drop_hit &&
        accumulator_control_dropped_tag_q == resampler_control_aborted.tag) &&
      !(live_drop_hit && livecorr_control_dropped_tag_q == resampler_control_aborted.tag);

  // The live correlator drops a scrambled capture when its result bank is still full at the
  // capture's end, so its context has usually ended already and starts to cool at once
  assign live_drop_select = livecorr_control_dropped_hot_q & allocated_q & ~dropped_q;
  assign live_drop_hit = |live_drop_select;
  assign live_drop_ended = status_q[livecorr_control_dropped_tag_q].ended ||
      (resampler_control_end.valid &&
       resampler_control_end.tag == livecorr_control_dropped_tag_q);

  // Follower of each capture
  // A drop counts in the record of the next capture to start after the dropped one. The
  // accumulator sees a capture only after the elastic buffer, up to 16 cycles late, and the live
  // correlator at its end, so that capture has often started already. A capture that starts in
  // the cycle of the drop counts as its follower too.
  assign start_counts = resampler_control_start.valid && !abort_of_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_start_valid_q <= 1'b0;
      last_start_tag_q <= '0;
      follow_valid_q <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        follow_tag_q[c] <= '0;
      end
    end else if (start_counts) begin
      last_start_valid_q <= 1'b1;
      last_start_tag_q   <= resampler_control_start.tag;
      if (last_start_valid_q) begin
        follow_valid_q[last_start_tag_q] <= 1'b1;
        follow_tag_q[last_start_tag_q]   <= resampler_control_start.tag;
      end
      follow_valid_q[resampler_control_start.tag] <= 1'b0;
    end
  end

  // Hands
  // With a follower known, the drop and the count the dropped capture hands on go into the
  // follower's context a cycle later, otherwise into the drops since the last start. A hand that
  // finds its follower dropped in the meantime moves on to that capture's own follower, and one
  // that finds it aborted goes to the next start, which comes only after IDLE and PENDING.
  assign source_hit[HAND_ACCUMULATOR] = accumulator_drop_hit;
  assign source_tag[HAND_ACCUMULATOR] = accumulator_control_dropped_tag_q;
  assign source_amount[HAND_ACCUMULATOR] = dropped_drop_amount;
  assign source_hit[HAND_LIVE] = live_drop_hit;
  assign source_tag[HAND_LIVE] = livecorr_control_dropped_tag_q;
  assign source_amount[HAND_LIVE] = live_drop_amount;

  for (genvar h = 0; h < HANDS; h++) begin : g_hand
    logic [TAG_W-1:0] target;
    logic target_aborted;
    logic target_dropped;

    assign source_follow_ok[h] = follow_valid_q[source_tag[h]] ||
        (start_counts && last_start_valid_q && last_start_tag_q == source_tag[h]);
    assign source_follow_tag[h] = follow_valid_q[source_tag[h]] ?
        follow_tag_q[source_tag[h]] : resampler_control_start.tag;

    assign target = hand_tag_q[h];
    assign target_aborted = abort_hit && resampler_control_aborted.tag == target;
    assign target_dropped = allocated_q[target] && !target_aborted &&
        (dropped_q[target] || drop_select[target] || live_drop_select[target]);
    assign hand_lands[h] = hand_valid_q[h] && allocated_q[target] && !target_aborted &&
        !target_dropped;
    assign hand_forward_wanted[h] = hand_valid_q[h] && target_dropped &&
        (follow_valid_q[target] ||
         (start_counts && last_start_valid_q && last_start_tag_q == target));
    assign hand_forward[h] = hand_forward_wanted[h] && !source_hit[h];
    assign hand_forward_tag[h] = follow_valid_q[target] ?
        follow_tag_q[target] : resampler_control_start.tag;
    assign hand_back[h] = hand_valid_q[h] && !hand_lands[h] && !hand_forward[h];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hand_valid_q[h] <= 1'b0;
        hand_tag_q[h] <= '0;
        hand_amount_q[h] <= '0;
      end else begin
        hand_valid_q[h] <= (source_hit[h] && source_follow_ok[h]) || hand_forward[h];
        if (source_hit[h]) begin
          hand_tag_q[h] <= source_follow_tag[h];
          hand_amount_q[h] <= 17'd1 + 17'(source_amount[h]);
        end else if (hand_forward[h]) begin
          hand_tag_q[h] <= hand_forward_tag[h];
        end
      end
    end
  end

  // Two hands into one context add together, through the accumulator's hand
  assign hand_shared = hand_lands[HAND_ACCUMULATOR] && hand_lands[HAND_LIVE] &&
      hand_tag_q[HAND_ACCUMULATOR] == hand_tag_q[HAND_LIVE];
  assign hand_sum[HAND_ACCUMULATOR] =
      19'(status_q[hand_tag_q[HAND_ACCUMULATOR]].dropped_before) +
      19'(hand_amount_q[HAND_ACCUMULATOR]) + (hand_shared ? 19'(hand_amount_q[HAND_LIVE]) : '0);
  assign hand_sum[HAND_LIVE] = 19'(status_q[hand_tag_q[HAND_LIVE]].dropped_before) +
      19'(hand_amount_q[HAND_LIVE]);

  for (genvar h = 0; h < HANDS; h++) begin : g_hand_value
    assign hand_value[h] = (hand_sum[h] > 19'(COUNT16_MAX)) ? COUNT16_MAX : hand_sum[h][15:0];
  end

  // Hands that come back
  // The sum of both amounts comes from flops alone, so the abort port only picks the result.
  assign hand_both_amount = 18'(hand_amount_q[HAND_ACCUMULATOR]) + 18'(hand_amount_q[HAND_LIVE]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_back_q <= '0;
    end else begin
      if (hand_back == '1) begin
        hand_back_q <= hand_both_amount;
      end else if (hand_back[HAND_ACCUMULATOR]) begin
        hand_back_q <= 18'(hand_amount_q[HAND_ACCUMULATOR]);
      end else if (hand_back[HAND_LIVE]) begin
        hand_back_q <= 18'(hand_amount_q[HAND_LIVE]);
      end else begin
        hand_back_q <= '0;
      end
    end
  end

  // Allocation and release
  // A free request for a context that is not allocated is ignored, so a late mark can never
  // take away the context of a capture that started in the same cycle. A dropped capture that
  // has ended cools for COOL_CYCLES before its context is freed.
  always_comb begin
    allocate_mask = '0;
    free_mask = '0;
    dropped_set = '0;
    cool_start = '0;
    if (resampler_control_start.valid) begin
      allocate_mask[resampler_control_start.tag] = 1'b1;
    end
    if (readout_control_release.valid && allocated_q[readout_control_release.tag]) begin
      free_mask[readout_control_release.tag] = 1'b1;
    end
    if (accumulator_drop_hit) begin
      dropped_set[accumulator_control_dropped_tag_q] = 1'b1;
      if (accumulator_drop_ended) begin
        cool_start[accumulator_control_dropped_tag_q] = 1'b1;
      end
    end
    if (live_drop_hit) begin
      dropped_set[livecorr_control_dropped_tag_q] = 1'b1;
      if (live_drop_ended) begin
        cool_start[livecorr_control_dropped_tag_q] = 1'b1;
      end
    end
    if (resampler_control_end.valid && dropped_q[resampler_control_end.tag] &&
        !cooling_q[resampler_control_end.tag]) begin
      cool_start[resampler_control_end.tag] = 1'b1;
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      if (cooling_q[c] && cool_count_q[c] == COOL_W'(1)) begin
        free_mask[c] = 1'b1;
      end
    end
    if (abort_hit) begin
      free_mask[resampler_control_aborted.tag] = 1'b1;
    end
    allocated_next = (allocated_q | allocate_mask) & ~free_mask;
  end

  // Cooling of dropped captures
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cooling_q <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        cool_count_q[c] <= '0;
      end
    end else begin
      cooling_q <= (cooling_q | cool_start) & allocated_next;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (cool_start[c]) begin
          cool_count_q[c] <= COOL_W'(COOL_CYCLES);
        end else if (cooling_q[c]) begin
          cool_count_q[c] <= cool_count_q[c] - 1'b1;
        end
      end
    end
  end

  // Lowest free tag, offered from the cycle after a start
  always_comb begin
    offer_valid = 1'b0;
    offer_tag   = '0;
    for (int i = CONTEXTS - 1; i >= 0; i--) begin
      if (!allocated_next[i]) begin
        offer_valid = 1'b1;
        offer_tag   = TAG_W'(i);
      end
    end
  end

  // Capture running at the chip numberer
  always_comb begin
    running_valid_next = running_valid_q;
    running_tag_next   = running_tag_q;
    if (resampler_control_end.valid && resampler_control_end.tag == running_tag_q) begin
      running_valid_next = 1'b0;
    end
    if (resampler_control_aborted.valid && resampler_control_aborted.tag == running_tag_q) begin
      running_valid_next = 1'b0;
    end
    if (resampler_control_start.valid) begin
      running_valid_next = !abort_of_start;
      running_tag_next   = resampler_control_start.tag;
    end
  end

  // Drops since the last capture that took a context
  // A capture that ends without a record hands its own count on, so none is lost. The
  // numberer's drop mark is taken a cycle late, like the accumulator's, to keep the port out of
  // this sum. The numberer never drops a capture and starts the next one within two cycles, so
  // the late mark still counts toward the capture after it.
  // The counts that an aborted or dropped capture hands on are picked into registers and added a
  // cycle later, which keeps the abort port and the drop mark's context lookup out of the sum.
  // A drop with no follower yet is counted a cycle later too, so the sum starts from flops alone.
  // A start in the cycle of such a drop is its follower and takes a hand instead, and a start
  // never follows an abort within 32 cycles, so the counts reach the next capture.
  always_comb begin
    drops_now = 2'(resampler_control_dropped_valid_q) + 2'(accumulator_drop_hit) +
        2'(live_drop_hit);
    drops_late = 2'(resampler_control_dropped_valid_q) + 2'(accumulator_drop_q) + 2'(live_drop_q);
    dropped_drop_amount = '0;
    live_drop_amount = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      dropped_drop_amount |= drop_select[c] ? status_q[c].dropped_before : '0;
      live_drop_amount |= live_drop_select[c] ? status_q[c].dropped_before : '0;
    end
    dropped_sum = 20'(dropped_since_q) + 20'(drops_late) + 20'(drop_amount_q) +
        20'(abort_amount_q) + 20'(live_amount_q) + 20'(hand_back_q);
    dropped_pending = (dropped_sum > 20'(COUNT16_MAX)) ? COUNT16_MAX : dropped_sum[15:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_amount_q <= '0;
      drop_amount_q <= '0;
      accumulator_drop_q <= 1'b0;
      live_amount_q <= '0;
      live_drop_q <= 1'b0;
    end else begin
      accumulator_drop_q <= accumulator_drop_hit && !source_follow_ok[HAND_ACCUMULATOR];
      drop_amount_q <= source_follow_ok[HAND_ACCUMULATOR] ? '0 : dropped_drop_amount;
      live_drop_q <= live_drop_hit && !source_follow_ok[HAND_LIVE];
      live_amount_q <= source_follow_ok[HAND_LIVE] ? '0 : live_drop_amount;
      abort_amount_q <= abort_hands_on ? status_q[resampler_control_aborted.tag].dropped_before :
          '0;
    end
  end

  // Set of a start
  // The numberer decides a start two cycles before its first chip and we load the context two
  // cycles after it, so the set in force can switch at the end of the scrambler hold in between.
  // The start carries the epoch of the set it was decided under, and when that is not the epoch
  // in force we load the set from before the switch, record sizes included. Only the end of a
  // hold or a run load switches the set here, and both come at least 128 cycles apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_cfg_q <= '0;
      previous_beats_q <= '0;
      previous_scrambled_beats_q <= '0;
    end else if (regs_contexts_take_committed) begin
      previous_cfg_q <= control_capture_cfg;
      previous_beats_q <= regs_contexts_force_beats;
      previous_scrambled_beats_q <= regs_contexts_force_scrambled_beats;
    end
  end

  assign start_takes_previous =
      resampler_control_start.epoch != control_capture_cfg.scramble.epoch;
  assign start_cfg = start_takes_previous ? previous_cfg_q : control_capture_cfg;
  assign start_force_beats = start_takes_previous ? previous_beats_q : regs_contexts_force_beats;
  assign start_force_scrambled_beats = start_takes_previous ? previous_scrambled_beats_q :
      regs_contexts_force_scrambled_beats;

  always_comb begin
    start_uses_memory = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (CODE_COUNT_W'(s) < start_cfg.code_count &&
          regs_contexts_slot_kind[s] == SLOT_MEMORY) begin
        start_uses_memory = 1'b1;
      end
    end
  end

  // Status at a start, then the events of this cycle on top
  always_comb begin
    start_status = '0;
    start_status.sequence_number = captures_started;
    start_status.timestamp = resampler_control_start.timestamp;
    start_status.dropped_before = dropped_pending;
    start_status.kind = resampler_control_start.kind;
    if (resampler_control_start.kind == KIND_SCRAMBLED) begin
      start_status.ks_bit = resampler_control_start.position[KS_BIT_W-1:0];
    end
  end

  // One adder serves every start, because two starts are at least five cycles apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ks_pending_q <= 1'b0;
      ks_tag_q <= '0;
      ks_counter_q <= '0;
      ks_offset_q <= '0;
    end else begin
      ks_pending_q <= resampler_control_start.valid &&
          resampler_control_start.kind == KIND_SCRAMBLED;
      if (resampler_control_start.valid) begin
        ks_tag_q <= resampler_control_start.tag;
        ks_counter_q <= start_cfg.scramble.counter;
        ks_offset_q <= resampler_control_start.position[KS_POS_W-1:KS_BIT_W];
      end
    end
  end

  assign ks_block = ks_counter_q + KS_BLOCK_W'(ks_offset_q);
  assign start_beats = (resampler_control_start.kind == KIND_SCRAMBLED) ?
      start_force_scrambled_beats : start_force_beats;

  // Table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      dropped_q   <= '0;
    end else begin
      allocated_q <= allocated_next;
      dropped_q   <= (dropped_q | dropped_set) & allocated_next;
    end
  end

  // Each field is updated from the stored status, and a start replaces the stored one, so no
  // adder sits behind the start multiplexer.
  // The clip count adds in its low half only. The high part's increment and its all-ones test
  // are taken from the stored count into flops every cycle, and a carry into an all-ones high
  // part saturates the count. They are a cycle old, which is safe because an event adds at most
  // 31 clips, so no carry follows a start or another carry in the next cycle.
  for (genvar i = 0; i < CONTEXTS; i++) begin : g_context
    logic start_hit;
    logic live;
    logic end_hit;
    logic slip_hit;
    logic gap_hit;
    logic clip_hit;
    logic lock_hit;
    logic period_hit;
    logic block_hit;
    logic [HANDS-1:0] hand_hit;
    logic update;
    logic [CLIP_LOW_W:0] clip_low_sum;
    logic clip_carry;
    logic clip_saturate;
    logic [CLIP_HIGH_W-1:0] clip_high_next_q;
    logic clip_high_full_q;
    capture_status_t status_next;

    assign start_hit = allocate_mask[i];
    assign live = (allocated_q[i] && !dropped_q[i]) || start_hit;
    assign end_hit = live && resampler_control_end.valid && resampler_control_end.tag == TAG_W'(i);
    assign slip_hit = live && resampler_control_slip.valid &&
        resampler_control_slip.tag == TAG_W'(i);
    assign gap_hit = live && resampler_control_gap.valid && resampler_control_gap.tag == TAG_W'(i);
    assign clip_hit = live && resampler_control_clip_q.valid &&
        resampler_control_clip_q.tag == TAG_W'(i);
    assign clip_low_sum = (CLIP_LOW_W + 1)'(status_q[i].clip_count[CLIP_LOW_W-1:0]) +
        (CLIP_LOW_W + 1)'(resampler_control_clip_q.count);
    assign clip_carry = clip_low_sum[CLIP_LOW_W];
    assign clip_saturate = clip_carry && clip_high_full_q;

    // While the end request of a lost lock is out, the capture at the numberer and any capture
    // whose start is still on its way carry the flag
    assign lock_hit = live && sequencer_contexts_lock_lost &&
        (start_hit || (running_valid_q && running_tag_q == TAG_W'(i)));
    // A decision counts in a context that still takes events, ended or not, and never in the
    // start cycle of its next capture
    assign period_hit = live && !start_hit && acquisition_control_period_q.valid &&
        acquisition_control_period_q.in_capture &&
        acquisition_control_period_q.tag == TAG_W'(i);
    assign block_hit = ks_pending_q && ks_tag_q == TAG_W'(i) && allocated_q[i];
    for (genvar h = 0; h < HANDS; h++) begin : g_hand_hit
      assign hand_hit[h] = hand_lands[h] && hand_tag_q[h] == TAG_W'(i);
    end
    assign update = start_hit || end_hit || slip_hit || gap_hit || clip_hit || lock_hit ||
        period_hit || block_hit || (|hand_hit);

    always_comb begin
      status_next = start_hit ? start_status : status_q[i];
      if (end_hit) begin
        status_next.periods_done = resampler_control_end.periods_done;
        status_next.ended = 1'b1;
      end
      if (start_hit) begin
        status_next.slip_count = 16'(slip_hit);
      end else if (slip_hit && status_q[i].slip_count != COUNT16_MAX) begin
        status_next.slip_count = status_q[i].slip_count + 1'b1;
      end
      if (gap_hit) begin
        status_next.sample_gap = 1'b1;
      end
      if (block_hit) begin
        status_next.ks_block = ks_block;
      end
      if (hand_hit[HAND_ACCUMULATOR]) begin
        status_next.dropped_before = hand_value[HAND_ACCUMULATOR];
      end else if (hand_hit[HAND_LIVE]) begin
        status_next.dropped_before = hand_value[HAND_LIVE];
      end
      if (lock_hit) begin
        status_next.lock_lost = 1'b1;
      end
      if (period_hit) begin
        status_next.miss_run = acquisition_control_period_q.miss;
        if (acquisition_control_period_q.miss && status_q[i].missed_periods != MISSED_MAX) begin
          status_next.missed_periods = status_q[i].missed_periods + 1'b1;
        end
      end
      if (start_hit) begin
        status_next.clip_count = clip_hit ? 32'(resampler_control_clip_q.count) : '0;
      end else if (clip_hit) begin
        if (clip_saturate) begin
          status_next.clip_count = COUNT32_MAX;
        end else if (clip_carry) begin
          status_next.clip_count = {clip_high_next_q, clip_low_sum[CLIP_LOW_W-1:0]};
        end else begin
          status_next.clip_count[CLIP_LOW_W-1:0] = clip_low_sum[CLIP_LOW_W-1:0];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q[i] <= '0;
        record_beats_q[i] <= '0;
        counted_q[i] <= 1'b0;
        uses_memory_q[i] <= 1'b0;
        status_q[i] <= '0;
        clip_high_next_q <= CLIP_HIGH_W'(1);
        clip_high_full_q <= 1'b0;
      end else begin
        if (start_hit) begin
          cfg_q[i] <= start_cfg;
          record_beats_q[i] <= start_beats;
          counted_q[i] <= sequencer_contexts_counted;
          uses_memory_q[i] <= start_uses_memory;
        end
        if (update) begin
          status_q[i] <= status_next;
        end
        clip_high_next_q <= status_q[i].clip_count[31:CLIP_LOW_W] + 1'b1;
        clip_high_full_q <= &status_q[i].clip_count[31:CLIP_LOW_W];
      end
    end
  end

  // Largest record of the live contexts
  // A context counts from its start until it is freed. The maximum is a tree over the stored
  // sizes with a register after its first level, so it takes in a start three cycles late. The
  // size of a start is therefore held apart for the two cycles after it, which is enough because
  // two starts are at least five cycles apart.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      live_beats[c] = allocated_q[c] ? record_beats_q[c] : '0;
      ended[c] = status_q[c].ended;
    end
    for (int c = 0; c < CONTEXTS / 2; c++) begin
      pair_beats[c] = (live_beats[2*c] > live_beats[2*c+1]) ? live_beats[2*c] : live_beats[2*c+1];
    end
    for (int c = 0; c < CONTEXTS / 4; c++) begin
      quad_beats[c] = (pair_beats_q[2*c] > pair_beats_q[2*c+1]) ?
          pair_beats_q[2*c] : pair_beats_q[2*c+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_beats_q   <= '0;
      live_beats_q   <= '0;
      recent_beats_q <= '0;
      recent_hold_q  <= 1'b0;
    end else begin
      pair_beats_q <= pair_beats;
      live_beats_q <= (quad_beats[0] > quad_beats[1]) ? quad_beats[0] : quad_beats[1];
      if (resampler_control_start.valid) begin
        recent_beats_q <= start_beats;
      end else if (!recent_hold_q) begin
        recent_beats_q <= '0;
      end
      recent_hold_q <= resampler_control_start.valid;
    end
  end

  // Offer, running capture and abort mark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_resampler_tag <= '0;
      control_resampler_tag_valid <= 1'b0;
      running_valid_q <= 1'b0;
      running_tag_q <= '0;
      abort_q <= '0;
    end else begin
      control_resampler_tag <= offer_tag;
      control_resampler_tag_valid <= offer_valid;
      running_valid_q <= running_valid_next;
      running_tag_q <= running_tag_next;
      abort_q.valid <= abort_hit;
      abort_q.tag <= resampler_control_aborted.tag;
    end
  end

  // Counters
  // The 32-bit counters take their events a cycle late, which keeps the event ports out of the
  // adders. Two captures start at least five cycles apart, so a start still reads a sequence
  // number that includes every capture before it.
  tbs_control_counter #(
      .WIDTH(32)
  ) u_captures_started (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_step (count_start_q),
      .count_value(captures_started)
  );

  tbs_control_counter #(
      .WIDTH (32),
      .STEP_W(2)
  ) u_captures_dropped (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_step (count_drops_q),
      .count_value(captures_dropped)
  );

  tbs_control_counter #(
      .WIDTH(32)
  ) u_slip_total (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_step (count_slip_q),
      .count_value(slip_total)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_drop_q <= 1'b0;
      dropped_since_q <= '0;
      count_start_q <= 1'b0;
      count_drops_q <= '0;
      count_slip_q <= 1'b0;
      count_slip_period_q <= '0;
      count_slip_bin_q <= '0;
      slip_last_q <= '0;
    end else begin
      counted_drop_q <= (accumulator_drop_hit && counted_q[accumulator_control_dropped_tag_q]) ||
          (live_drop_hit && counted_q[livecorr_control_dropped_tag_q]);
      if (resampler_control_start.valid && !abort_of_start) begin
        dropped_since_q <= '0;
      end else begin
        dropped_since_q <= dropped_pending;
      end
      count_start_q <= resampler_control_start.valid || resampler_control_dropped_valid;
      count_drops_q <= drops_now;
      count_slip_q  <= resampler_control_slip.valid;
      if (resampler_control_slip.valid) begin
        count_slip_period_q <= resampler_control_slip.period;
        count_slip_bin_q <= resampler_control_slip.bin;
      end
      if (count_slip_q) begin
        slip_last_q <= {5'd0, count_slip_period_q, count_slip_bin_q};
      end
    end
  end

  assign control_ctx_cfg = cfg_q;
  assign control_ctx_status = status_q;
  assign control_accumulator_abort = abort_q;
  assign contexts_sequencer_running = running_valid_q;
  assign contexts_sequencer_counted_drop = counted_drop_q;
  // A record counts as in flight from the end of its capture. The readout shows a record as busy
  // only from the cycle after its first beat, which a RING_INIT must never meet.
  assign contexts_regs_busy = |(allocated_q & ~dropped_q & ended);
  assign contexts_regs_live_beats = live_beats_q;
  assign contexts_regs_recent_beats = recent_beats_q;
  assign contexts_regs_memory_live = |(allocated_q & ~cooling_q & uses_memory_q);
  assign contexts_regs_drop_event = (drops_now != 2'd0);
  assign contexts_regs_captures_started = captures_started;
  assign contexts_regs_captures_dropped = captures_dropped;
  assign contexts_regs_slip_total = slip_total;
  assign contexts_regs_slip_last = slip_last_q;

endmodule
