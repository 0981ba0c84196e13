// First-path search back, shared by the engine contexts
//
// The scan shifts a context's snapshot out eight slots a cycle, from the latest tap down to the
// reach (2W, or less in a scrambled window) + 22 half-chips before the peak, and takes each
// tap's power with the strongest path removed.
// A tap in the window is a candidate when its power is over the threshold and over the sidelobe
// mask of the 14 taps after it. Later chunks hold earlier taps, so each chunk with a candidate
// replaces the result, which is its earliest candidate moved to the top of its lobe and the 45
// taps around that.
module tbs_firstpath_scan
  import tbs_pkg::*;
  import tbs_firstpath_pkg::*;
  import tbs_firstpath_table_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    // Requests
    input  logic        [ FP_CONTEXTS-1:0]                           context_scan_valid,
    input  logic        [ FP_CONTEXTS-1:0][$clog2(FP_SNAPSHOTS)-1:0] context_scan_snapshot,
    input  logic        [ FP_CONTEXTS-1:0][             SHIFT_W-1:0] context_scan_shift,
    input  logic        [ FP_CONTEXTS-1:0][                     1:0] context_scan_lane,
    input  logic        [ FP_CONTEXTS-1:0][      SEARCH_REACH_W-1:0] context_scan_reach,
    input  logic        [ FP_CONTEXTS-1:0][              SIZE_W-1:0] context_scan_size,
    input  logic        [ FP_CONTEXTS-1:0][                    15:0] context_scan_factor,
    input  logic        [ FP_CONTEXTS-1:0][             2*TAP_W-1:0] context_scan_noise,
    input  norm_tap_t   [ FP_CONTEXTS-1:0]                           context_scan_peak,
    input  other_tap_t  [ FP_CONTEXTS-1:0][            WIN_TAPS-1:0] context_scan_residual,
    input  logic                                                     engine_scan_older,
    output logic        [ FP_CONTEXTS-1:0]                           scan_context_grant,
    // Snapshots
    input  stored_tap_t [FP_SNAPSHOTS-1:0][          SCAN_LANES-1:0] snapshot_scan_slots,
    output logic        [FP_SNAPSHOTS-1:0]                           scan_snapshot_shift,
    // Result
    output logic                                                     scan_context_done,
    output logic                                                     scan_context_ctx,
    output logic                                                     scan_context_found,
    output logic        [      DIST_W-1:0]                           scan_context_dist,
    output norm_tap_t   [    WIN_TAPS-1:0]                           scan_context_window
);

  localparam int unsigned SNAP_IDX_W = $clog2(FP_SNAPSHOTS);
  localparam int unsigned CHUNK_W = 5;
  localparam int unsigned DEPTH = 5;
  localparam int unsigned LINE_TAPS = 56;
  localparam int unsigned MASK_FIRST = 3;
  localparam int unsigned MASK_LAST = 16;
  localparam int unsigned HISTORY = 2 * SCAN_LANES;
  localparam int unsigned NOISE_SPLIT = 18;
  localparam int unsigned NOISE_CHUNKS = 4;
  localparam int unsigned NOISE_HALF = NOISE_SPLIT / 2;
  localparam int unsigned FACTOR_HALF = 8;
  localparam int unsigned LIMIT_W = 2 * TAP_W + 16;
  localparam int unsigned COARSE_W = POWER_W + 6;
  localparam int unsigned REL_W = 9;
  localparam int unsigned SQUARE_SPLIT = 10;

  // Ownership
  logic busy_q;
  logic ctx_q;
  logic [SNAP_IDX_W-1:0] snapshot_q;
  logic [SHIFT_W-1:0] shift_q;
  logic signed [REL_W-1:0] lead_rel_q;
  logic [SEARCH_REACH_W-1:0] reach_q;
  logic [SIZE_W-1:0] size_q;
  logic [CHUNK_W-1:0] chunks_q;
  logic [CHUNK_W-1:0] read_q;
  logic [CHUNK_W+2:0] age_q;
  logic grant_ctx;
  logic grant;

  always_comb begin
    grant = !busy_q && (|context_scan_valid);
    grant_ctx = (&context_scan_valid) ? engine_scan_older : context_scan_valid[1];
    scan_context_grant = '0;
    scan_context_grant[grant_ctx] = grant;
  end

  // Chunks from slot 0 to the earliest tap the window can need, reach + 22 before the peak
  logic reading;
  logic finishing;

  assign reading   = busy_q && (read_q < chunks_q);
  assign finishing = busy_q && (age_q == 8'(chunks_q) + 8'(DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      ctx_q <= 1'b0;
      snapshot_q <= '0;
      read_q <= '0;
      age_q <= '0;
    end else if (grant) begin
      busy_q <= 1'b1;
      ctx_q <= grant_ctx;
      snapshot_q <= context_scan_snapshot[grant_ctx];
      read_q <= '0;
      age_q <= '0;
    end else if (busy_q) begin
      if (reading) begin
        read_q <= read_q + 1'b1;
      end
      age_q <= age_q + 1'b1;
      if (finishing) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      logic [CHUNK_W+3:0] taps;
      shift_q <= context_scan_shift[grant_ctx];
      lead_rel_q <= REL_W'(SNAP_LEAD) - REL_W'(context_scan_lane[grant_ctx]);
      reach_q <= context_scan_reach[grant_ctx];
      size_q <= context_scan_size[grant_ctx];
      taps = 9'(context_scan_reach[grant_ctx]) + 9'(SNAP_LEAD + WIN_CENTRE + 1)
          - 9'(context_scan_lane[grant_ctx]);
      chunks_q <= CHUNK_W'((taps + 9'(SCAN_LANES - 1)) >> 3);
    end
  end

  always_comb begin
    scan_snapshot_shift = '0;
    scan_snapshot_shift[snapshot_q] = reading;
  end

  // Threshold: max(F * noise >> (2s + 8), peak power >> 12), kept as the capped limit and the
  // floor, which stage 5 compares apart. The limit is ready six cycles after the grant. Taps of
  // chunks 0 to 2 lie at most one half-chip before the peak, so they are never candidates, and
  // the threshold is first compared for chunk 3, seven cycles after the grant.
  logic [15:0] factor_q;
  logic [2*TAP_W-1:0] noise_q;
  norm_tap_t peak_tap_q;
  logic [NOISE_CHUNKS-1:0][1:0][1:0][NOISE_HALF+FACTOR_HALF-1:0] limit_piece_q;
  logic [NOISE_CHUNKS-1:0][1:0][NOISE_HALF+15:0] limit_pair_q;
  logic [NOISE_CHUNKS-1:0][NOISE_SPLIT+15:0] limit_part_q;
  logic [POWER_W-1:0] floor_q;
  logic [LIMIT_W-1:0] limit_q;
  logic [COARSE_W-1:0] limit_coarse_q;
  logic limit_over_q;
  logic [POWER_W-1:0] capped_q;

  always_ff @(posedge clk) begin
    if (grant) begin
      factor_q <= context_scan_factor[grant_ctx];
      noise_q <= context_scan_noise[grant_ctx];
      peak_tap_q <= context_scan_peak[grant_ctx];
    end
  end

  // The peak's power is squared here, beside the limit's products, rather than in the context
  // ahead of the grant
  logic [POWER_W-1:0] peak_power;

  always_comb begin
    logic signed [POWER_W-1:0] peak_i;
    logic signed [POWER_W-1:0] peak_q;
    peak_i = POWER_W'(peak_tap_q.i);
    peak_q = POWER_W'(peak_tap_q.q);
    peak_power = POWER_W'(peak_i * peak_i + peak_q * peak_q);
  end

  // Products of the bytes of F with 9-bit pieces of the noise, joined in pairs over the next
  // two stages, because synthesis builds their final adds as ripples and a 16 x 18 or 16 x 9
  // product in one stage misses the clock
  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(NOISE_CHUNKS); c++) begin
      for (int h = 0; h < 2; h++) begin
        for (int f = 0; f < 2; f++) begin
          limit_piece_q[c][h][f] <= factor_q[f*FACTOR_HALF+:FACTOR_HALF]
              * noise_q[c*NOISE_SPLIT+h*NOISE_HALF+:NOISE_HALF];
        end
      end
    end
    floor_q <= peak_power >> 12;
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(NOISE_CHUNKS); c++) begin
      for (int h = 0; h < 2; h++) begin
        limit_pair_q[c][h] <= (NOISE_HALF + 16)'(limit_piece_q[c][h][0]) +
            ((NOISE_HALF + 16)'(limit_piece_q[c][h][1]) << FACTOR_HALF);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(NOISE_CHUNKS); c++) begin
      limit_part_q[c] <= (NOISE_SPLIT + 16)'(limit_pair_q[c][0]) +
          ((NOISE_SPLIT + 16)'(limit_pair_q[c][1]) << NOISE_HALF);
    end
  end

  always_ff @(posedge clk) begin
    logic [LIMIT_W-1:0] total;
    total = '0;
    for (int c = 0; c < int'(NOISE_CHUNKS); c++) begin
      total = total + (LIMIT_W'(limit_part_q[c]) << (c * NOISE_SPLIT));
    end
    limit_q <= total;
  end

  // The shift by 2s + 8 takes two stages, whole bytes and then the last 0 to 6 bits with the
  // cap, because one 88-bit shift and cap miss the clock
  always_ff @(posedge clk) begin
    logic [LIMIT_W-1:0] coarse;
    coarse = (limit_q >> 8) >> {shift_q[SHIFT_W-1:2], 3'b000};
    limit_coarse_q <= coarse[COARSE_W-1:0];
    limit_over_q   <= |coarse[LIMIT_W-1:COARSE_W];
  end

  always_ff @(posedge clk) begin
    logic [COARSE_W-1:0] fine;
    fine = limit_coarse_q >> {shift_q[1:0], 1'b0};
    capped_q <= (limit_over_q || (|fine[COARSE_W-1:POWER_W])) ? '1 : fine[POWER_W-1:0];
  end

  // Position of the chunk's first slot on the CIR, modulo 2N, for windows that wrap
  logic [SIZE_W-1:0] circle_q;
  logic [  SIZE_W:0] circle_next;

  assign circle_next = {1'b0, circle_q} + (SIZE_W + 1)'(SCAN_LANES);

  always_ff @(posedge clk) begin
    if (grant || reading) begin
      circle_q <= grant ? '0
          : (circle_next >= {1'b0, size_q}) ? SIZE_W'(circle_next - {1'b0, size_q})
          : SIZE_W'(circle_next);
    end
  end

  // Stage 1: raw slots of the chunk and their places on the CIR
  logic [CHUNK_W-1:0] p1_chunk_q;
  logic [SIZE_W-1:0] p1_circle_q;
  logic [SCAN_LANES-1:0][SIZE_W-1:0] p1_position_q;
  stored_tap_t [SCAN_LANES-1:0] p1_raw_q;

  always_ff @(posedge clk) begin
    p1_chunk_q  <= read_q;
    p1_circle_q <= circle_q;
    p1_raw_q    <= snapshot_scan_slots[snapshot_q];
    for (int i = 0; i < int'(SCAN_LANES); i++) begin
      logic [SIZE_W:0] position;
      position = {1'b0, circle_q} + (SIZE_W + 1)'(i);
      p1_position_q[i] <= (position >= {1'b0, size_q}) ? SIZE_W'(position - {1'b0, size_q})
          : SIZE_W'(position);
    end
  end

  // Stage 2: normalized taps, and the residual in place of the taps of the strongest path
  logic [CHUNK_W-1:0] p2_chunk_q;
  logic [SIZE_W-1:0] p2_circle_q;
  norm_tap_t [SCAN_LANES-1:0] p2_tap_q;
  other_tap_t [SCAN_LANES-1:0] p2_residual_q;
  localparam int unsigned VIEW_TAPS = 64;

  // The residual padded with zero taps, so that any 6-bit lane reads a defined value
  other_tap_t [VIEW_TAPS-1:0] residual;

  always_comb begin
    residual = '0;
    residual[WIN_TAPS-1:0] = context_scan_residual[ctx_q];
  end

  always_ff @(posedge clk) begin
    p2_chunk_q  <= p1_chunk_q;
    p2_circle_q <= p1_circle_q;
    for (int i = 0; i < int'(SCAN_LANES); i++) begin
      logic [SHIFT_W-1:0] move;
      norm_tap_t tap;
      int lane;
      move  = shift_q - p1_raw_q[i].shift;
      tap.i = p1_raw_q[i].i >>> move;
      tap.q = p1_raw_q[i].q >>> move;
      p2_tap_q[i] <= tap;
      lane = int'(lead_rel_q) + int'(WIN_CENTRE) - int'(p1_position_q[i]);
      if (lane >= int'(WIN_TAPS)) begin
        lane = lane - int'(size_q);
      end else if (lane < 0) begin
        lane = lane + int'(size_q);
      end
      if (lane >= 0 && lane < int'(WIN_TAPS)) begin
        p2_residual_q[i] <= residual[lane[5:0]];
      end else begin
        p2_residual_q[i] <= '{q: OTHER_W'(tap.q), i: OTHER_W'(tap.i)};
      end
    end
  end

  // Place of the chunk's first slot behind the lead, modulo 2N, for the distances of stage 5
  logic [SIZE_W-1:0] p2_base;

  always_comb begin
    logic signed [SIZE_W+1:0] base;
    base = $signed({2'b00, p2_circle_q}) - (SIZE_W + 2)'(lead_rel_q);
    if (base < 0) begin
      base = base + $signed({2'b00, size_q});
    end
    p2_base = SIZE_W'(base);
  end

  // Stage 3: partial squares, rail = high * 2^10 + low with a signed high part
  logic [CHUNK_W-1:0] p3_chunk_q;
  logic [SIZE_W-1:0] p3_base_q;
  logic [SCAN_LANES-1:0][1:0][2*SQUARE_SPLIT-1:0] p3_high_q;
  logic [SCAN_LANES-1:0][1:0][2*SQUARE_SPLIT:0] p3_cross_q;
  logic [SCAN_LANES-1:0][1:0][2*SQUARE_SPLIT-1:0] p3_low_q;

  always_ff @(posedge clk) begin
    p3_chunk_q <= p2_chunk_q;
    p3_base_q  <= p2_base;
    for (int i = 0; i < int'(SCAN_LANES); i++) begin
      for (int r = 0; r < 2; r++) begin
        logic signed [OTHER_W-1:0] rail;
        logic signed [2*SQUARE_SPLIT-1:0] high;
        logic signed [2*SQUARE_SPLIT:0] low;
        rail = (r == 0) ? p2_residual_q[i].i : p2_residual_q[i].q;
        high = (2 * SQUARE_SPLIT)'($signed(rail[OTHER_W-1:SQUARE_SPLIT]));
        low  = (2 * SQUARE_SPLIT + 1)'($signed({1'b0, rail[SQUARE_SPLIT-1:0]}));
        p3_high_q[i][r]  <= (2 * SQUARE_SPLIT)'(high * high);
        p3_cross_q[i][r] <= (2 * SQUARE_SPLIT + 1)'(high * low);
        p3_low_q[i][r]   <= (2 * SQUARE_SPLIT)'(low * low);
      end
    end
  end

  // Stage 4: powers, with the two chunks before (later taps) as history, and the distances of
  // the chunk's candidates before their wrap. One distance serves every lane and climb with the
  // same lane minus climb.
  localparam int unsigned CLIMBS = 4;
  localparam int unsigned OFFSETS = SCAN_LANES + CLIMBS - 1;

  logic [CHUNK_W-1:0] p4_chunk_q;
  logic [OFFSETS-1:0][SIZE_W+1:0] p4_distance_q;
  logic [SCAN_LANES-1:0][POWER_W-1:0] p4_power_q;
  logic [HISTORY-1:0][POWER_W-1:0] history_q;

  always_ff @(posedge clk) begin
    p4_chunk_q <= p3_chunk_q;
    for (int d = 0; d < int'(OFFSETS); d++) begin
      p4_distance_q[d] <= (SIZE_W + 2)'(int'(p3_base_q) + d - int'(CLIMBS - 1));
    end
    history_q <= {history_q[SCAN_LANES-1:0], p4_power_q};
    for (int i = 0; i < int'(SCAN_LANES); i++) begin
      logic signed [POWER_W:0] sum;
      sum = '0;
      for (int r = 0; r < 2; r++) begin
        sum = sum + ((POWER_W + 1)'($signed({1'b0, p3_high_q[i][r]})) <<< (2 * SQUARE_SPLIT)) +
            ((POWER_W + 1)'($signed(p3_cross_q[i][r])) <<< (SQUARE_SPLIT + 1)) +
            (POWER_W + 1)'($signed({1'b0, p3_low_q[i][r]}));
      end
      p4_power_q[i] <= sum[POWER_W-1:0];
    end
  end

  // Stage 5: candidates and how far each climbs
  logic [SCAN_LANES-1:0] p5_accept_q;
  logic [SCAN_LANES-1:0][1:0] p5_climb_q;

  // Distance back from the peak of each lane's candidate for every climb, modulo 2N, which a
  // window longer than the code needs. It is worked out beside the climbs, which saves stage 6
  // the wrapping adds. The lead is taken off two stages earlier, so that stage 5 wraps only once.
  // The size and lead are those of the scan, which holds them from its grant.
  logic [SCAN_LANES-1:0][CLIMBS-1:0][DIST_W-1:0] p5_dist_q;
  logic [OFFSETS-1:0][DIST_W-1:0] distance_wrapped;

  always_comb begin
    for (int d = 0; d < int'(OFFSETS); d++) begin
      logic signed [SIZE_W+1:0] position;
      logic signed [SIZE_W+1:0] over;
      position = $signed(p4_distance_q[d]);
      over = position - $signed({2'b00, size_q});
      if (position < 0) begin
        distance_wrapped[d] = DIST_W'(position + $signed({2'b00, size_q}));
      end else if (over >= 0) begin
        distance_wrapped[d] = DIST_W'(over);
      end else begin
        distance_wrapped[d] = DIST_W'(position);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < int'(SCAN_LANES); i++) begin
      for (int climb = 0; climb < int'(CLIMBS); climb++) begin
        p5_dist_q[i][climb] <= distance_wrapped[i-climb+int'(CLIMBS-1)];
      end
    end
  end

  function automatic logic [POWER_W-1:0] later_power(
      input logic [SCAN_LANES-1:0][POWER_W-1:0] current,
      input logic [HISTORY-1:0][POWER_W-1:0] previous, input int lane, input int distance);
    int position;
    position = lane - distance;
    if (position >= 0) begin
      later_power = current[position];
    end else if (position >= -int'(SCAN_LANES)) begin
      later_power = previous[position+int'(SCAN_LANES)];
    end else begin
      later_power = previous[position+3*int'(SCAN_LANES)];
    end
  endfunction

  always_ff @(posedge clk) begin
    for (int i = 0; i < int'(SCAN_LANES); i++) begin
      logic signed [REL_W+1:0] rel;
      logic [POWER_W-1:0] power;
      logic accept;
      logic [2:0] rises;
      power = p4_power_q[i];
      rel = (REL_W + 2)'(lead_rel_q) - (REL_W + 2)'(p4_chunk_q) * (REL_W + 2)'(SCAN_LANES)
          - (REL_W + 2)'(i);
      accept = (rel <= -2) && (rel >= -$signed({3'b0, reach_q})) && (power > capped_q) &&
          (power > floor_q);
      for (int j = int'(MASK_FIRST); j <= int'(MASK_LAST); j++) begin
        logic [POWER_W+18:0] scaled;
        scaled = (POWER_W + 19)'(power) << MASK_EXP[j-int'(MASK_FIRST)];
        accept = accept && (scaled >= (POWER_W + 19)'(later_power(p4_power_q, history_q, i, j)));
      end
      rises[0] = (rel < -2) && (later_power(p4_power_q, history_q, i, 1) > power);
      rises[1] = (rel < -3) &&
          (later_power(p4_power_q, history_q, i, 2) > later_power(p4_power_q, history_q, i, 1));
      rises[2] = (rel < -4) &&
          (later_power(p4_power_q, history_q, i, 3) > later_power(p4_power_q, history_q, i, 2));
      p5_accept_q[i] <= accept;
      p5_climb_q[i]  <= !rises[0] ? 2'd0 : !rises[1] ? 2'd1 : !rises[2] ? 2'd2 : 2'd3;
    end
  end

  // Line of normalized taps. When stage 6 takes chunk c, stage 3 holds chunk c + 3 and the line
  // chunks c + 2 down to c - 4; line[e] is then the tap e half-chips after the earliest of c + 3
  norm_tap_t [LINE_TAPS-1:0] line_q;
  norm_tap_t [LINE_TAPS+SCAN_LANES-1:0] line;

  always_ff @(posedge clk) begin
    line_q <= {line_q[LINE_TAPS-SCAN_LANES-1:0], p2_tap_q};
  end

  always_comb begin
    for (int e = 0; e < int'(LINE_TAPS + SCAN_LANES); e++) begin
      int chunk_back;
      int lane;
      chunk_back = e / int'(SCAN_LANES);
      lane = int'(SCAN_LANES) - 1 - (e % int'(SCAN_LANES));
      line[e] = (chunk_back == 0) ? p2_tap_q[lane] : line_q[(chunk_back-1)*int'(SCAN_LANES)+lane];
    end
  end

  // Stage 6: earliest candidate of the chunk and its window
  logic found_q;
  logic [DIST_W-1:0] dist_q;
  norm_tap_t [WIN_TAPS-1:0] window_taps_q;
  logic done_q;
  logic done_ctx_q;
  logic p5_live;

  assign p5_live = busy_q && (age_q >= 8'(DEPTH)) && (age_q < 8'(chunks_q) + 8'(DEPTH));

  logic [SCAN_LANES-1:0][DIST_W-1:0] lane_dist;

  always_comb begin
    for (int i = 0; i < int'(SCAN_LANES); i++) begin
      lane_dist[i] = p5_dist_q[i][p5_climb_q[i]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
      done_q <= 1'b0;
      done_ctx_q <= 1'b0;
    end else begin
      done_q <= finishing;
      done_ctx_q <= ctx_q;
      if (grant) begin
        found_q <= 1'b0;
      end else if (p5_live && (|p5_accept_q)) begin
        found_q <= 1'b1;
      end
    end
  end

  // The window starts 9 - pick + climb taps into the line. Both choices compare against every
  // value of their index, so that each read of the line has a constant index. A computed start
  // of 2 to 12 gave the equivalence reference reads past the line's end for starts of 13 to 15,
  // which never occur.
  localparam int unsigned PICK_W = $clog2(SCAN_LANES);
  localparam int unsigned PICKED_TAPS = WIN_TAPS + CLIMBS - 1;

  always_ff @(posedge clk) begin
    if (p5_live && (|p5_accept_q)) begin
      logic [PICK_W-1:0] pick;
      logic [1:0] climb;
      norm_tap_t [PICKED_TAPS-1:0] picked;
      pick = '0;
      for (int i = 0; i < int'(SCAN_LANES); i++) begin
        if (p5_accept_q[i]) begin
          pick = PICK_W'(i);
        end
      end
      dist_q <= lane_dist[pick];
      climb  = p5_climb_q[pick];

      picked = '0;
      for (int p = 0; p < int'(SCAN_LANES); p++) begin
        if (pick == PICK_W'(p)) begin
          for (int k = 0; k < int'(PICKED_TAPS); k++) begin
            picked[k] = line[k+9-p];
          end
        end
      end

      for (int k = 0; k < int'(WIN_TAPS); k++) begin
        for (int c = 0; c < int'(CLIMBS); c++) begin
          if (climb == 2'(c)) begin
            window_taps_q[k] <= picked[k+c];
          end
        end
      end
    end
  end

  assign scan_context_done = done_q;
  assign scan_context_ctx = done_ctx_q;
  assign scan_context_found = found_q;
  assign scan_context_dist = dist_q;
  assign scan_context_window = window_taps_q;

endmodule
