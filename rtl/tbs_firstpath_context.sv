// First-path engine context: one code from its snapshot to its time of arrival
//
// A context holds the windows around the strongest path (S) and the earliest path (E) and runs
// the estimator's steps on the shared array: locate S, remove it, search back for E, locate E,
// then four rounds of locating each path with the other removed. Each location is a bisection
// on the pulse-matched slope that settles two levels a round, from three slopes, and takes the
// five correlations for the final pick in its last round.
module tbs_firstpath_context
  import tbs_pkg::*;
  import tbs_firstpath_pkg::*;
  import tbs_firstpath_table_pkg::*;
#(
    parameter bit CTX_ID = 1'b0
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // Snapshot
    input  logic                                                   engine_take,
    input  logic         [$clog2(FP_SNAPSHOTS)-1:0]                engine_snapshot,
    input  code_record_t                                           snapshot_record,
    input  stored_tap_t  [          WIN_SLOT_TOP:0]                snapshot_slots,
    input  logic                                                   snapshot_noise_valid,
    input  logic                                                   snapshot_noise_late,
    input  logic         [             2*TAP_W-1:0]                snapshot_noise,
    output logic                                                   context_idle,
    output logic         [$clog2(FP_SNAPSHOTS)-1:0]                context_snapshot,
    output logic                                                   context_release,
    // Array
    output logic                                                   context_array_valid,
    output op_info_t                                               context_array_info,
    output logic         [            AMP_TAPS-1:0][OPERAND_W-1:0] context_array_operand,
    output logic         [                     1:0][   COEF_W-1:0] context_array_reference,
    input  logic                                                   array_context_grant,
    input  logic                                                   array_sum_valid,
    input  op_tag_t                                                array_sum_tag,
    input  logic         [           EVAL_TAPS-1:0][      Y_W-1:0] array_sum_y,
    input  logic         [                     1:0][   EVAL_W-1:0] array_sum_eval,
    input  logic                                                   array_rem_valid,
    input  op_tag_t                                                array_rem_tag,
    input  logic         [            WIN_TAPS-1:0][    REM_W-1:0] array_rem_value,
    input  logic                                                   array_amp_valid,
    input  op_tag_t                                                array_amp_tag,
    input  logic         [               AMP_W-1:0]                array_amp_value,
    input  logic                                                   array_amp_overflow,
    // Search back
    output logic                                                   context_scan_valid,
    output logic         [             SHIFT_W-1:0]                context_scan_shift,
    output logic         [                     1:0]                context_scan_lane,
    output logic         [      SEARCH_REACH_W-1:0]                context_scan_reach,
    output logic         [              SIZE_W-1:0]                context_scan_size,
    output logic         [                    15:0]                context_scan_factor,
    output logic         [             2*TAP_W-1:0]                context_scan_noise,
    output norm_tap_t                                              context_scan_peak,
    output other_tap_t   [            WIN_TAPS-1:0]                context_scan_residual,
    input  logic                                                   scan_context_grant,
    input  logic                                                   scan_context_done,
    input  logic                                                   scan_context_ctx,
    input  logic                                                   scan_context_found,
    input  logic         [              DIST_W-1:0]                scan_context_dist,
    input  norm_tap_t    [            WIN_TAPS-1:0]                scan_context_window,
    // Result
    output logic                                                   context_result_valid,
    output toa_result_t                                            context_result,
    input  logic                                                   engine_result_taken
);

  typedef enum logic [3:0] {
    CX_IDLE = 4'd0,
    CX_LOAD = 4'd1,
    CX_REM = 4'd2,
    CX_Y = 4'd3,
    CX_ROUND = 4'd4,
    CX_PICK = 4'd5,
    CX_AMP = 4'd6,
    CX_SCAN = 4'd7,
    CX_SCAN_WAIT = 4'd8,
    CX_FINISH = 4'd9,
    CX_RESULT = 4'd10,
    CX_ALIGN = 4'd11
  } context_state_e;

  localparam int unsigned STEP_W = 4;
  localparam int unsigned LAST_STEP = 10;
  localparam int unsigned ROUNDS = 3;
  localparam int signed HALF = 32;

  context_state_e state_q;
  logic [STEP_W-1:0] step_q;
  logic holds_q;
  logic [$clog2(FP_SNAPSHOTS)-1:0] snapshot_q;
  code_record_t record_q;
  logic found_q;
  logic [DIST_W-1:0] dist_q;

  norm_tap_t [WIN_TAPS-1:0] strong_q;
  norm_tap_t [WIN_TAPS-1:0] early_q;
  other_tap_t [WIN_TAPS-1:0] other_q;
  logic [EVAL_TAPS-1:0][Y_W-1:0] y_q;
  // Delays in 1/64 chip from the centre tap of the path's window
  logic signed [DELTA_W-1:0] delta_strong_q;
  logic signed [DELTA_W-1:0] delta_early_q;
  amp_t amp_strong_q;
  amp_t amp_early_q;

  logic [1:0] round_q;
  logic [BISECT_W-1:0] low_q;
  logic [2:0] issued_q;
  logic [2:0] returned_q;
  logic [2:0] slope_negative_q;
  logic [4:0][EVAL_W-1:0] corr_q;
  logic [1:0] parts_q;

  logic [TIME_W-1:0] toa_q;
  logic computed_q;

  // Step plan: S located at step 0, the scan at 1, E at 2, then S on odd and E on even steps
  logic path_early;
  logic source_early;
  logic target_early;

  assign path_early   = (step_q == 4'd2) || (step_q >= 4'd4 && !step_q[0]);
  assign source_early = (step_q >= 4'd3) && step_q[0];
  assign target_early = path_early;

  logic signed [DELTA_W-1:0] delta_path;
  amp_t amp_path;
  logic signed [DELTA_W-1:0] delta_source;
  amp_t amp_source;

  assign delta_path = path_early ? delta_early_q : delta_strong_q;
  assign amp_path = path_early ? amp_early_q : amp_strong_q;
  assign delta_source = source_early ? delta_early_q : delta_strong_q;
  assign amp_source = source_early ? amp_early_q : amp_strong_q;

  // Removal alignment: window lane of the removal's first lane, registered in CX_ALIGN to keep it
  // off the array's request path. On a short code the CIR repeats every 2N half-chips, so a
  // removal can reach a window through up to three images, and we apply each one in turn.
  localparam int unsigned REACH_W = SIZE_W + 3;
  localparam int unsigned IMAGES = REM_IMAGES;

  logic signed [REACH_W-1:0] align_wide;
  logic [IMAGES-1:0][ALIGN_W-1:0] image_align;
  logic [IMAGES-1:0] image_hits;
  logic [IMAGES-1:0][ALIGN_W-1:0] image_align_q;
  logic [IMAGES-1:0] image_pending_q;
  logic image_first_q;
  logic [IMAGES-1:0] image_now;
  logic signed [ALIGN_W-1:0] image_lane;
  logic image_any;

  always_comb begin
    align_wide = REACH_W'(delta_source >>> 5) + REACH_W'(5);
    if (source_early && !target_early) begin
      align_wide = align_wide - REACH_W'(dist_q);
    end else if (!source_early && target_early) begin
      align_wide = align_wide + REACH_W'(dist_q);
    end
    for (int m = 0; m < int'(IMAGES); m++) begin
      logic signed [REACH_W-1:0] lane;
      lane = align_wide + REACH_W'(m - int'(IMAGES) / 2) * $signed({3'b000, record_q.size});
      image_hits[m] = (lane >= REACH_W'(ALIGN_MIN)) && (lane <= REACH_W'(ALIGN_MAX));
      image_align[m] = ALIGN_W'(lane);
    end
  end

  // The lowest pending image goes next
  always_comb begin
    image_now  = '0;
    image_lane = '0;
    for (int m = int'(IMAGES) - 1; m >= 0; m--) begin
      if (image_pending_q[m]) begin
        image_now = '0;
        image_now[m] = 1'b1;
        image_lane = image_align_q[m];
      end
    end
  end

  assign image_any = |image_pending_q;

  // Delay search geometry: centre tap and the offset v = 32 centre - start
  logic signed [DELTA_W-1:0] centre;
  logic signed [DELTA_W-1:0] centre_offset;

  assign centre = (delta_path + DELTA_W'(HALF / 2)) >>> 5;
  assign centre_offset = (centre <<< 5) - delta_path;

  // Table offset of a candidate, less the candidate. It is registered every cycle, since the
  // path's delay holds still from before CX_Y to the end of the rounds.
  logic [6:0] offset_base_q;

  always_ff @(posedge clk) begin
    offset_base_q <= 7'(int'(centre_offset) + HALF - EVAL_OFFSET_MIN);
  end

  // Phase reference: the path's own tap on its first location, its amplitude afterwards
  logic signed [COEF_W-1:0] reference_i;
  logic signed [COEF_W-1:0] reference_q;

  assign reference_i = (step_q <= 4'd2) ? other_q[WIN_CENTRE].i : COEF_W'(amp_path.i);
  assign reference_q = (step_q <= 4'd2) ? other_q[WIN_CENTRE].q : COEF_W'(amp_path.q);

  // Bisection round: two levels from three slopes, plus the five correlations in the last round
  logic round_complete_q;
  logic round_complete_next;
  logic round_last;
  logic [2:0] returned_count;
  logic [2:0] round_ops_next;
  logic [1:0] level_pick;
  logic [1:0] round_next;
  logic [BISECT_W-1:0] low_next;
  logic [2:0] slope_next;
  logic [BISECT_W-1:0] next_low_q;
  logic [1:0] eff_round;
  logic [BISECT_W-1:0] eff_low;
  logic [2:0] eff_issued;

  function automatic logic [2:0] ops_of(input logic [1:0] round);
    ops_of = (round == 2'd2) ? 3'd4 : 3'd2;
  endfunction

  function automatic logic [BISECT_W-1:0] step_of(input logic [1:0] round);
    step_of = (round == 2'd0) ? BISECT_W'(16) : (round == 2'd1) ? BISECT_W'(4) : BISECT_W'(1);
  endfunction

  function automatic logic [1:0] level_of(input logic [2:0] slope_negative);
    level_of = slope_negative[1] ? (slope_negative[2] ? 2'd3 : 2'd2)
        : (slope_negative[0] ? 2'd1 : 2'd0);
  endfunction

  assign level_pick = level_of(slope_negative_q);
  assign eff_round = round_complete_q ? round_q + 2'd1 : round_q;
  assign eff_low = round_complete_q ? next_low_q : low_q;
  assign eff_issued = round_complete_q ? 3'd0 : issued_q;

  // One micro-op of a round: which two evaluations, at which candidates
  op_info_t round_info;

  always_comb begin
    logic [BISECT_W-1:0] unit;
    eval_slot_e [1:0] slot;
    logic [1:0][BISECT_W-1:0] candidate;
    unit = step_of(eff_round);
    slot[0] = EV_S1;
    slot[1] = EV_S2;
    candidate[0] = eff_low + unit;
    candidate[1] = eff_low + 2 * unit;
    round_info = '0;
    round_info.kind = OP_EVAL;
    round_info.eval_valid = 2'b11;
    unique case (eff_issued)
      3'd0: begin
        slot[0] = EV_S1;
        slot[1] = EV_S2;
        candidate[0] = eff_low + unit;
        candidate[1] = eff_low + 2 * unit;
      end
      3'd1: begin
        slot[0] = EV_S3;
        slot[1] = EV_C0;
        candidate[0] = eff_low + 3 * unit;
        candidate[1] = eff_low;
        round_info.eval_valid = (eff_round == 2'd2) ? 2'b11 : 2'b01;
      end
      3'd2: begin
        slot[0] = EV_C1;
        slot[1] = EV_C2;
        candidate[0] = eff_low + 1;
        candidate[1] = eff_low + 2;
      end
      default: begin
        slot[0] = EV_C3;
        slot[1] = EV_C4;
        candidate[0] = eff_low + 3;
        candidate[1] = eff_low + 4;
      end
    endcase
    for (int e = 0; e < 2; e++) begin
      round_info.eval_slot[e]   = slot[e];
      round_info.eval_pulse[e]  = (slot[e] >= EV_C0);
      round_info.eval_offset[e] = offset_base_q - 7'(candidate[e]);
    end
  end

  // Requests to the array. A search starts within four taps of the window's centre and a path
  // stays within five, so the taps are picked from nine and eleven positions.
  localparam int signed CENTRE_REACH = 4;
  localparam int signed AMP_REACH = 5;

  logic wants_array;

  always_comb begin
    logic signed [DELTA_W-1:0] amp_base;
    other_tap_t tap;
    tap = '0;
    wants_array = 1'b0;
    context_array_info = '0;
    context_array_operand = '0;
    context_array_reference[0] = reference_i;
    context_array_reference[1] = reference_q;
    amp_base = delta_path >>> 5;
    unique case (state_q)
      CX_Y: begin
        wants_array = (issued_q == 3'd0);
        context_array_info.kind = OP_Y;
        for (int c = -CENTRE_REACH; c <= CENTRE_REACH; c++) begin
          if (centre == DELTA_W'(c)) begin
            for (int k = 0; k < int'(EVAL_TAPS); k++) begin
              tap = other_q[int'(WIN_CENTRE)-8+c+k];
              context_array_operand[k] = OPERAND_W'(tap.i);
              context_array_operand[k+int'(EVAL_TAPS)] = OPERAND_W'(tap.q);
            end
          end
        end
      end
      CX_ROUND: begin
        wants_array = !round_last && (eff_issued < ops_of(eff_round));
        context_array_info = round_info;
        for (int k = 0; k < int'(EVAL_TAPS); k++) begin
          context_array_operand[k] = y_q[k];
          context_array_operand[k+int'(EVAL_TAPS)] = y_q[k];
        end
      end
      CX_AMP: begin
        wants_array = (issued_q < 3'd2);
        context_array_info.kind = OP_AMP;
        context_array_info.part = issued_q[0];
        context_array_info.amp_offset = delta_path[4:0];
        for (int f = -AMP_REACH; f <= AMP_REACH; f++) begin
          if (amp_base == DELTA_W'(f)) begin
            for (int i = 0; i < int'(AMP_TAPS); i++) begin
              tap = other_q[int'(WIN_CENTRE)-17+f+i];
              context_array_operand[i] = issued_q[0] ? OPERAND_W'(tap.q) : OPERAND_W'(tap.i);
            end
          end
        end
      end
      CX_REM: begin
        wants_array = image_any && (issued_q < 3'd2);
        context_array_info.kind = OP_REM;
        context_array_info.part = issued_q[0];
        context_array_info.amp_offset = delta_source[4:0];
        context_array_info.align = image_lane;
        for (int i = 0; i < int'(AMP_TAPS); i++) begin
          context_array_operand[i] = issued_q[0] ? OPERAND_W'(amp_source.q)
              : OPERAND_W'(amp_source.i);
        end
      end
      default: begin
      end
    endcase
  end

  assign context_array_valid = wants_array;

  // Results addressed to this context
  logic sum_here;
  logic rem_here;
  logic amp_here;
  logic scan_here;

  assign sum_here  = array_sum_valid && (array_sum_tag.ctx == CTX_ID);
  assign rem_here  = array_rem_valid && (array_rem_tag.ctx == CTX_ID);
  assign amp_here  = array_amp_valid && (array_amp_tag.ctx == CTX_ID);
  assign scan_here = scan_context_done && (scan_context_ctx == CTX_ID);

  // Time of arrival of the final path: capture time + (32 c + delta) mod 64N
  // The tap, the delay and the capture time's upper part plus and minus one are registered every
  // cycle, and CX_FINISH only adds the delay to the lower part. Their inputs settle at least two
  // cycles before CX_FINISH (the last pick comes before the amplitudes, and a scan that finds
  // nothing leaves found_q clear), so the registers hold the final values there. The increment
  // takes two cycles, a half in each, which is safe because the capture time is loaded at the
  // take. The delay lies in [0, 64N) after one wrap, since the delta is within eight chips of the
  // path's tap. A scrambled window does not wrap: its tap c counts from 2 D0, and the delay is
  // negative for a path a little before the window's first tap.
  localparam int unsigned DELAY_W = HALF_IDX_W + 8;
  localparam int unsigned UP_LOW_W = (TIME_W - DELAY_W) / 2;
  localparam int unsigned UP_HIGH_W = TIME_W - DELAY_W - UP_LOW_W;

  logic signed [HALF_IDX_W+1:0] path_tap;
  logic signed [HALF_IDX_W+1:0] path_tap_q;
  logic signed [DELAY_W-1:0] delay;
  logic signed [DELAY_W-1:0] delay_q;
  logic [UP_LOW_W:0] timestamp_up_low_q;
  logic [UP_HIGH_W-1:0] timestamp_up_high_q;
  logic [TIME_W-DELAY_W-1:0] timestamp_up;
  logic [UP_LOW_W:0] timestamp_down_low_q;
  logic [UP_HIGH_W-1:0] timestamp_down_high_q;
  logic [TIME_W-DELAY_W-1:0] timestamp_down;
  logic [DELAY_W:0] toa_low;
  logic [TIME_W-DELAY_W-1:0] toa_high;
  logic [TIME_W-1:0] toa_next;

  always_comb begin
    path_tap = $signed({2'b00, record_q.peak});
    if (found_q) begin
      path_tap = path_tap - (HALF_IDX_W + 2)'(dist_q);
      if (path_tap < 0 && !record_q.line) begin
        path_tap = path_tap + $signed({2'b00, record_q.size});
      end
    end
    if (record_q.line) begin
      path_tap = path_tap + $signed({3'b000, record_q.window_start, 1'b0});
    end
  end

  always_comb begin
    logic signed [DELAY_W-1:0] span;
    span  = $signed({3'b000, record_q.size, 5'd0});
    delay = (DELAY_W'(path_tap_q) <<< 5) + DELAY_W'(found_q ? delta_early_q : delta_strong_q);
    if (!record_q.line) begin
      if (delay < 0) begin
        delay = delay + span;
      end else if (delay >= span) begin
        delay = delay - span;
      end
    end
  end

  always_ff @(posedge clk) begin
    path_tap_q <= path_tap;
    delay_q <= delay;
    timestamp_up_low_q <= {1'b0, record_q.timestamp[DELAY_W+:UP_LOW_W]} + 1'b1;
    timestamp_up_high_q <= record_q.timestamp[TIME_W-1-:UP_HIGH_W]
        + UP_HIGH_W'(timestamp_up_low_q[UP_LOW_W]);
    timestamp_down_low_q <= {1'b0, record_q.timestamp[DELAY_W+:UP_LOW_W]} - 1'b1;
    timestamp_down_high_q <= record_q.timestamp[TIME_W-1-:UP_HIGH_W]
        - UP_HIGH_W'(timestamp_down_low_q[UP_LOW_W]);
  end

  assign timestamp_up = {timestamp_up_high_q, timestamp_up_low_q[UP_LOW_W-1:0]};
  assign timestamp_down = {timestamp_down_high_q, timestamp_down_low_q[UP_LOW_W-1:0]};

  // A negative delay adds all ones above its own bits, so a carry out of the lower part leaves
  // the upper part as it is and no carry takes one from it
  assign toa_low = {1'b0, record_q.timestamp[DELAY_W-1:0]} + {1'b0, delay_q};
  always_comb begin
    if (delay_q < 0) begin
      toa_high = toa_low[DELAY_W] ? record_q.timestamp[TIME_W-1:DELAY_W] : timestamp_down;
    end else begin
      toa_high = toa_low[DELAY_W] ? timestamp_up : record_q.timestamp[TIME_W-1:DELAY_W];
    end
  end
  assign toa_next = {toa_high, toa_low[DELAY_W-1:0]};

  // Sequencer
  logic fail;
  logic amp_last;
  logic rem_last;
  logic arrived_part;

  assign arrived_part = amp_here ? array_amp_tag.info.part : array_rem_tag.info.part;

  assign amp_last = amp_here && parts_q[array_amp_tag.info.part?0 : 1];
  assign rem_last = rem_here && parts_q[array_rem_tag.info.part?0 : 1];
  assign fail = (amp_here && array_amp_overflow)
      || (state_q == CX_SCAN && !snapshot_noise_valid && snapshot_noise_late);

  // The end of a round is registered from the next state, count and round, so that a request
  // starts from a flop rather than from the count compare
  assign round_ops_next = ops_of(eff_round);
  assign round_last = round_complete_q && round_q == 2'(ROUNDS - 1);
  assign returned_count = (round_complete_q ? 3'd0 : returned_q) + 3'(sum_here);
  assign round_complete_next = !fail && (state_q == CX_ROUND) && !round_last
      && (returned_count == round_ops_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_complete_q <= 1'b0;
    end else begin
      round_complete_q <= round_complete_next;
    end
  end

  // Low bound and round of the next cycle, and the slopes that arrive in this one
  always_comb begin
    low_next   = low_q;
    round_next = round_q;
    if (!fail && state_q == CX_Y && sum_here) begin
      low_next   = '0;
      round_next = '0;
    end else if (!fail && state_q == CX_ROUND && !round_last) begin
      low_next   = eff_low;
      round_next = eff_round;
    end
  end

  always_comb begin
    slope_next = slope_negative_q;
    if (sum_here && array_sum_tag.info.kind == OP_EVAL) begin
      for (int e = 0; e < 2; e++) begin
        if (array_sum_tag.info.eval_valid[e]) begin
          case (array_sum_tag.info.eval_slot[e])
            EV_S1:   slope_next[0] = array_sum_eval[e][EVAL_W-1];
            EV_S2:   slope_next[1] = array_sum_eval[e][EVAL_W-1];
            EV_S3:   slope_next[2] = array_sum_eval[e][EVAL_W-1];
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= '0;
      low_q   <= '0;
    end else begin
      round_q <= round_next;
      low_q   <= low_next;
    end
  end

  // The next round's low bound is registered from the next cycle's low bound, slopes and round,
  // so that the candidates of a round's first micro-op start from a flop rather than from the
  // slope decode and its add
  always_ff @(posedge clk) begin
    slope_negative_q <= slope_next;
    next_low_q <= low_next + BISECT_W'(level_of(slope_next)) * step_of(round_next);
  end

  // Next state
  context_state_e state_next;
  logic [STEP_W-1:0] step_next;
  logic holds_next;
  logic [$clog2(FP_SNAPSHOTS)-1:0] snapshot_next;
  logic [2:0] issued_next;
  logic [2:0] returned_next;
  logic [1:0] parts_next;
  logic found_next;

  always_comb begin
    state_next = state_q;
    step_next = step_q;
    holds_next = holds_q;
    snapshot_next = snapshot_q;
    issued_next = issued_q;
    returned_next = returned_q;
    parts_next = parts_q;
    found_next = found_q;
    if (fail) begin
      state_next = CX_RESULT;
      holds_next = 1'b0;
    end else begin
      unique case (state_q)
        CX_IDLE: begin
          if (engine_take) begin
            state_next = CX_LOAD;
            holds_next = 1'b1;
            snapshot_next = engine_snapshot;
          end
        end
        CX_LOAD: begin
          state_next  = CX_Y;
          step_next   = '0;
          found_next  = 1'b0;
          issued_next = '0;
        end
        CX_ALIGN: begin
          state_next = CX_REM;
        end
        CX_REM: begin
          if (!image_any) begin
            state_next  = (step_q == 4'd1) ? CX_SCAN : CX_Y;
            issued_next = '0;
          end else begin
            if (array_context_grant) begin
              issued_next = issued_q + 1'b1;
            end
            if (rem_last) begin
              issued_next = '0;
              if (image_pending_q == image_now) begin
                state_next = (step_q == 4'd1) ? CX_SCAN : CX_Y;
              end
            end
          end
        end
        CX_Y: begin
          if (array_context_grant) begin
            issued_next = 3'd1;
          end
          if (sum_here) begin
            state_next = CX_ROUND;
            issued_next = '0;
            returned_next = '0;
          end
        end
        CX_ROUND: begin
          if (round_last) begin
            state_next = CX_PICK;
          end else begin
            issued_next   = eff_issued + 3'(array_context_grant);
            returned_next = returned_count;
          end
        end
        CX_PICK: begin
          state_next  = CX_AMP;
          issued_next = '0;
        end
        CX_AMP: begin
          if (array_context_grant) begin
            issued_next = issued_q + 1'b1;
          end
          if (amp_last) begin
            issued_next = '0;
            if (step_q == 4'(LAST_STEP)) begin
              state_next = CX_FINISH;
            end else begin
              state_next = CX_ALIGN;
              step_next  = step_q + 1'b1;
            end
          end
        end
        CX_SCAN: begin
          if (scan_context_grant) begin
            state_next = CX_SCAN_WAIT;
          end
        end
        CX_SCAN_WAIT: begin
          if (scan_here) begin
            holds_next = 1'b0;
            found_next = scan_context_found;
            if (scan_context_found) begin
              state_next = CX_ALIGN;
              step_next  = 4'd2;
            end else begin
              state_next = CX_FINISH;
            end
          end
        end
        CX_FINISH: begin
          state_next = CX_RESULT;
        end
        CX_RESULT: begin
          if (engine_result_taken) begin
            state_next = CX_IDLE;
          end
        end
        default: state_next = CX_IDLE;
      endcase

      // Both parts of an amplitude or a removal must come back
      if ((state_q == CX_AMP && amp_last) || (state_q == CX_REM && rem_last)) begin
        parts_next = '0;
      end else if (amp_here || rem_here) begin
        parts_next[arrived_part] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CX_IDLE;
      step_q <= '0;
      holds_q <= 1'b0;
      snapshot_q <= '0;
      issued_q <= '0;
      returned_q <= '0;
      parts_q <= '0;
      found_q <= 1'b0;
    end else begin
      state_q <= state_next;
      step_q <= step_next;
      holds_q <= holds_next;
      snapshot_q <= snapshot_next;
      issued_q <= issued_next;
      returned_q <= returned_next;
      parts_q <= parts_next;
      found_q <= found_next;
    end
  end

  // Removal images still to apply, and whether the next one starts from the clean window
  logic image_load;
  logic image_done;

  assign image_load = (state_q == CX_ALIGN);
  assign image_done = (state_q == CX_REM) && rem_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_pending_q <= '0;
      image_first_q   <= 1'b0;
    end else begin
      if (fail || image_load || image_done) begin
        image_pending_q <= fail ? '0 : image_load ? image_hits : image_pending_q & ~image_now;
      end
      if (!fail && (image_load || image_done)) begin
        image_first_q <= image_load;
      end
    end
  end

  // Snapshot release once the scan has taken the taps, or on a failure while it is held
  assign context_release = holds_q && ((state_q == CX_SCAN_WAIT && scan_here) || fail);

  // Windows and working taps
  always_ff @(posedge clk) begin
    if (state_q == CX_IDLE && engine_take) begin
      record_q <= snapshot_record;
    end

    if (state_q == CX_LOAD) begin
      for (int k = 0; k < int'(WIN_TAPS); k++) begin
        stored_tap_t slot;
        norm_tap_t tap;
        logic [SHIFT_W-1:0] move;
        slot  = snapshot_slots[int'(WIN_SLOT_TOP)-int'(record_q.peak_lane)-k];
        move  = record_q.shift - slot.shift;
        tap.i = slot.i >>> move;
        tap.q = slot.q >>> move;
        strong_q[k] <= tap;
        other_q[k]  <= '{q: OTHER_W'(tap.q), i: OTHER_W'(tap.i)};
      end
      delta_strong_q <= '0;
    end

    if (state_q == CX_ALIGN) begin
      image_align_q <= image_align;
    end

    if (state_q == CX_REM && !image_any) begin
      for (int k = 0; k < int'(WIN_TAPS); k++) begin
        norm_tap_t tap;
        tap = target_early ? early_q[k] : strong_q[k];
        other_q[k] <= '{q: OTHER_W'(tap.q), i: OTHER_W'(tap.i)};
      end
    end else if (rem_here) begin
      for (int k = 0; k < int'(WIN_TAPS); k++) begin
        norm_tap_t  tap;
        other_tap_t base;
        tap  = target_early ? early_q[k] : strong_q[k];
        base = image_first_q ? '{q: OTHER_W'(tap.q), i: OTHER_W'(tap.i)} : other_q[k];
        if (array_rem_tag.info.part) begin
          other_q[k].q <= base.q - OTHER_W'($signed(array_rem_value[k]));
        end else begin
          other_q[k].i <= base.i - OTHER_W'($signed(array_rem_value[k]));
        end
      end
    end

    if (sum_here && array_sum_tag.info.kind == OP_Y) begin
      y_q <= array_sum_y;
    end

    if (sum_here && array_sum_tag.info.kind == OP_EVAL) begin
      for (int e = 0; e < 2; e++) begin
        if (array_sum_tag.info.eval_valid[e]) begin
          case (array_sum_tag.info.eval_slot[e])
            EV_C0:   corr_q[0] <= array_sum_eval[e];
            EV_C1:   corr_q[1] <= array_sum_eval[e];
            EV_C2:   corr_q[2] <= array_sum_eval[e];
            EV_C3:   corr_q[3] <= array_sum_eval[e];
            EV_C4:   corr_q[4] <= array_sum_eval[e];
            default: ;
          endcase
        end
      end
    end

    if (state_q == CX_PICK) begin
      logic [BISECT_W-1:0] pick;
      logic signed [EVAL_W-1:0] left;
      logic signed [EVAL_W-1:0] right;
      left  = $signed(corr_q[level_pick]);
      right = $signed(corr_q[level_pick+1]);
      pick  = low_q + BISECT_W'(level_pick) + BISECT_W'(left < right);
      if (path_early) begin
        delta_early_q <= delta_early_q + DELTA_W'(pick) - DELTA_W'(HALF);
      end else begin
        delta_strong_q <= delta_strong_q + DELTA_W'(pick) - DELTA_W'(HALF);
      end
    end

    if (amp_here) begin
      if (path_early) begin
        if (array_amp_tag.info.part) begin
          amp_early_q.q <= array_amp_value;
        end else begin
          amp_early_q.i <= array_amp_value;
        end
      end else begin
        if (array_amp_tag.info.part) begin
          amp_strong_q.q <= array_amp_value;
        end else begin
          amp_strong_q.i <= array_amp_value;
        end
      end
    end

    if (state_q == CX_SCAN_WAIT && scan_here && scan_context_found) begin
      early_q <= scan_context_window;
      dist_q <= scan_context_dist;
      delta_early_q <= '0;
    end

    // A code that overflows or never gets its noise mean leaves without a TOA
    if (fail) begin
      computed_q <= 1'b0;
      toa_q <= '0;
    end else if (state_q == CX_FINISH) begin
      computed_q <= 1'b1;
      toa_q <= toa_next;
    end
  end

  // Search back request
  assign context_scan_valid = (state_q == CX_SCAN) && snapshot_noise_valid;
  assign context_scan_shift = record_q.shift;
  assign context_scan_lane  = record_q.peak_lane;
  // A scrambled window's search stops at its first tap
  logic [SEARCH_REACH_W-1:0] reach_full;

  assign reach_full = {record_q.window, 1'b0};
  assign context_scan_reach = (record_q.line && (HALF_IDX_W'(reach_full) > record_q.peak))
      ? SEARCH_REACH_W'(record_q.peak) : reach_full;
  assign context_scan_size = record_q.size;
  assign context_scan_factor = record_q.factor;
  assign context_scan_noise = snapshot_noise;

  assign context_scan_peak = strong_q[WIN_CENTRE];

  assign context_scan_residual = other_q;

  assign context_idle = (state_q == CX_IDLE);
  assign context_snapshot = snapshot_q;
  assign context_result_valid = (state_q == CX_RESULT);
  assign context_result = '{
          tag: record_q.tag,
          code: record_q.code,
          computed: computed_q,
          toa: toa_q
      };

endmodule
