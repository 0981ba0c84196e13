// First-path intake: tap pairs in, snapshot writes out
//
// Every tap pair is squared exactly and compared against the code's running peak, the first
// tap of largest power. Each half-chip tap is then kept as 16 bits per rail, floor-shifted by a
// lower bound of the shift the final peak will need, and enters a sliding window of the last
// 154 taps. The code's snapshot takes the whole window on each new running peak and single taps
// after it, so that it ends up holding the taps around the final peak.
module tbs_firstpath_intake
  import tbs_pkg::*;
  import tbs_firstpath_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  capture_cfg_t    [             CONTEXTS-1:0] control_ctx_cfg,
    input  capture_status_t [             CONTEXTS-1:0] control_ctx_status,
    input  logic                                        postcorr_firstpath_valid,
    // Floor-removal marks do not change a code's estimate
    /* verilator lint_off UNUSEDSIGNAL */
    input  tap_pair_t                                   postcorr_firstpath_taps,
    /* verilator lint_on UNUSEDSIGNAL */
    // Snapshot allocation
    input  logic                                        snapshot_intake_free,
    input  logic            [ $clog2(FP_SNAPSHOTS)-1:0] snapshot_intake_index,
    output logic                                        intake_snapshot_start,
    output logic                                        intake_snapshot_write,
    output logic                                        intake_snapshot_end,
    output logic                                        intake_snapshot_abandon,
    output logic                                        intake_capture_end,
    output logic            [ $clog2(FP_SNAPSHOTS)-1:0] intake_snapshot_target,
    output logic            [ $clog2(FP_SNAPSHOTS)-1:0] intake_snapshot_abandon_target,
    // Result order: one entry for every code, as it ends or is cut off
    output logic                                        intake_order_valid,
    output order_entry_t                                intake_order_entry,
    output code_record_t                                intake_snapshot_record,
    output snap_write_t                                 intake_snapshot_lanes,
    output stored_tap_t     [SNAP_SLOTS-SNAP_AHEAD-1:0] intake_snapshot_window
);

  localparam int unsigned WINDOW_SLOTS = SNAP_SLOTS - SNAP_AHEAD;
  // Squares from five 7-bit parts of the ones' complement magnitude
  localparam int unsigned PART_W = 7;
  localparam int unsigned PARTS = 5;
  localparam int unsigned CROSSES = PARTS * (PARTS - 1) / 2;
  localparam int unsigned ONES_W = TAP_W - 1;
  localparam int unsigned PART_PROD_W = 2 * PART_W;
  localparam int unsigned SQUARE_W = POWER_IN_W - 1;
  localparam int unsigned SQUARE_BITS_W = $clog2(SQUARE_W + 1);
  localparam int unsigned SNAP_IDX_W = $clog2(FP_SNAPSHOTS);
  typedef struct packed {
    logic [BIN_IDX_W-1:0] index;
    logic upper_valid;
    logic [SLOT_IDX_W-1:0] code;
    logic code_last;
    logic capture_last;
    logic scrambled;
    logic [TAG_W-1:0] tag;
  } transfer_t;

  typedef struct packed {
    logic [POWER_IN_W-1:0] power;
    logic [1:0] lane;
    logic [TOP_BITS_W-1:0] top_bits;
  } peak_t;

  // Bit length of a square. A magnitude of b bits has a square of 2b-1 or 2b bits.
  function automatic logic [SQUARE_BITS_W-1:0] square_bits(input logic [SQUARE_W-1:0] value);
    square_bits = '0;
    for (int b = 0; b < int'(SQUARE_W); b++) begin
      if (value[b]) begin
        square_bits = SQUARE_BITS_W'(b + 1);
      end
    end
  endfunction

  function automatic logic [SHIFT_W-1:0] power_shift(input logic [POWER_IN_W-1:0] power);
    logic [7:0] bits;
    logic [7:0] half_bits;
    bits = '0;
    for (int b = 0; b < int'(POWER_IN_W); b++) begin
      if (power[b]) begin
        bits = 8'(b + 1);
      end
    end
    half_bits   = bits >> 1;
    power_shift = (half_bits > 8'(NORM_BITS)) ? SHIFT_W'(half_bits - 8'(NORM_BITS)) : '0;
  endfunction

  function automatic logic signed [VALUE_W-1:0] shifted(input logic signed [TAP_W-1:0] value,
                                                        input logic [SHIFT_W-1:0] shift);
    shifted = VALUE_W'(value >>> shift);
  endfunction

  // Input register, half-chip lanes in tap order
  // Each rail is also kept as its sign and its ones' complement magnitude, formed ahead of the
  // register, so that the sign's fan-out stays off the squares.
  logic valid_s1;
  tap_t [IN_LANES-1:0] lane_s1;
  transfer_t transfer_s1;
  tap_t [IN_LANES-1:0] lane_in;
  logic [IN_LANES-1:0][1:0] sign_s1;
  logic [IN_LANES-1:0][1:0][ONES_W-1:0] ones_s1;

  assign lane_in = {
    postcorr_firstpath_taps.midchip[1],
    postcorr_firstpath_taps.ontime[1],
    postcorr_firstpath_taps.midchip[0],
    postcorr_firstpath_taps.ontime[0]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= postcorr_firstpath_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (postcorr_firstpath_valid) begin
      lane_s1 <= lane_in;
      for (int l = 0; l < int'(IN_LANES); l++) begin
        for (int r = 0; r < 2; r++) begin
          logic [TAP_W-1:0] rail;
          rail = (r == 0) ? lane_in[l].i : lane_in[l].q;
          sign_s1[l][r] <= rail[TAP_W-1];
          ones_s1[l][r] <= rail[ONES_W-1:0] ^ {ONES_W{rail[TAP_W-1]}};
        end
      end
      transfer_s1 <= '{
          index: postcorr_firstpath_taps.index,
          upper_valid: postcorr_firstpath_taps.upper_valid,
          code: postcorr_firstpath_taps.code,
          code_last: postcorr_firstpath_taps.code_last,
          capture_last: postcorr_firstpath_taps.capture_last,
          scrambled: postcorr_firstpath_taps.scrambled,
          tag: postcorr_firstpath_taps.tag
      };
    end
  end

  // Partial squares
  // A rail x is squared as (c + s)^2 = c^2 + 2c + s, where s is its sign and c = x ^ s is its
  // ones' complement magnitude. c is cut into five unsigned 7-bit parts, so that every product
  // is a short unsigned one.
  logic valid_s2;
  transfer_t transfer_s2;
  tap_t [IN_LANES-1:0] lane_s2;
  logic [IN_LANES-1:0][1:0][PARTS-1:0][PART_PROD_W-1:0] part_square_s2;
  logic [IN_LANES-1:0][1:0][CROSSES-1:0][PART_PROD_W-1:0] part_cross_s2;
  logic [IN_LANES-1:0][1:0][TAP_W-1:0] correction_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      transfer_s2 <= transfer_s1;
      lane_s2 <= lane_s1;
      for (int l = 0; l < int'(IN_LANES); l++) begin
        for (int r = 0; r < 2; r++) begin
          logic sign;
          logic [ONES_W-1:0] ones;
          logic [PARTS-1:0][PART_W-1:0] part;
          int pair;
          sign = sign_s1[l][r];
          ones = ones_s1[l][r];
          part = (PARTS * PART_W)'(ones);
          pair = 0;
          for (int a = 0; a < int'(PARTS); a++) begin
            part_square_s2[l][r][a] <= part[a] * part[a];
            for (int b = a + 1; b < int'(PARTS); b++) begin
              part_cross_s2[l][r][pair] <= part[a] * part[b];
              pair++;
            end
          end
          correction_s2[l][r] <= sign ? {ones, 1'b1} : '0;
        end
      end
    end
  end

  // Rail squares
  // Part a times part b lies at 7(a+b), and a cross product counts twice, so one place higher.
  logic valid_s3;
  transfer_t transfer_s3;
  tap_t [IN_LANES-1:0] lane_s3;
  logic [IN_LANES-1:0][1:0][SQUARE_W-1:0] square_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      transfer_s3 <= transfer_s2;
      lane_s3 <= lane_s2;
      for (int l = 0; l < int'(IN_LANES); l++) begin
        for (int r = 0; r < 2; r++) begin
          logic [SQUARE_W-1:0] square;
          int pair;
          square = SQUARE_W'(part_square_s2[l][r]) + SQUARE_W'(correction_s2[l][r]);
          pair   = 0;
          for (int a = 0; a < int'(PARTS); a++) begin
            for (int b = a + 1; b < int'(PARTS); b++) begin
              square = square + (SQUARE_W'(part_cross_s2[l][r][pair]) << (PART_W * (a + b) + 1));
              pair++;
            end
          end
          square_s3[l][r] <= square;
        end
      end
    end
  end

  // Tap powers and bit lengths; the upper lanes of an odd code's last pair never win
  logic valid_s4;
  transfer_t transfer_s4;
  tap_t [IN_LANES-1:0] lane_s4;
  logic [IN_LANES-1:0][TOP_BITS_W-1:0] top_bits_s4;
  logic [IN_LANES-1:0][POWER_IN_W-1:0] power_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      transfer_s4 <= transfer_s3;
      lane_s4 <= lane_s3;
      for (int l = 0; l < int'(IN_LANES); l++) begin
        logic [SQUARE_BITS_W-1:0] bits;
        bits = square_bits(square_s3[l][0] | square_s3[l][1]);
        top_bits_s4[l] <= TOP_BITS_W'((SQUARE_BITS_W'(bits) + 1'b1) >> 1);
        power_s4[l] <= (l >= 2 && !transfer_s3.upper_valid) ? '0
            : POWER_IN_W'(square_s3[l][0]) + POWER_IN_W'(square_s3[l][1]);
      end
    end
  end

  // Local maximum, earliest lane on a tie
  logic valid_s5;
  transfer_t transfer_s5;
  tap_t [IN_LANES-1:0] lane_s5;
  peak_t [1:0] pair_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      transfer_s5 <= transfer_s4;
      lane_s5 <= lane_s4;
      for (int p = 0; p < 2; p++) begin
        if (power_s4[2*p+1] > power_s4[2*p]) begin
          pair_s5[p] <= '{
              power: power_s4[2*p+1],
              lane: 2'(2 * p + 1),
              top_bits: top_bits_s4[2*p+1]
          };
        end else begin
          pair_s5[p] <= '{power: power_s4[2*p], lane: 2'(2 * p), top_bits: top_bits_s4[2*p]};
        end
      end
    end
  end

  logic valid_s6;
  transfer_t transfer_s6;
  tap_t [IN_LANES-1:0] lane_s6;
  peak_t local_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      transfer_s6 <= transfer_s5;
      lane_s6 <= lane_s5;
      local_s6 <= (pair_s5[1].power > pair_s5[0].power) ? pair_s5[1] : pair_s5[0];
    end
  end

  // Running peak of the code; the first pair of a code always starts it
  logic valid_s7;
  transfer_t transfer_s7;
  tap_t [IN_LANES-1:0] lane_s7;
  logic new_peak_s7;
  peak_t run_s7;
  logic [BIN_IDX_W-1:0] run_index_s7;
  logic new_peak;

  assign new_peak = (transfer_s6.index == '0) || (local_s6.power > run_s7.power);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      transfer_s7 <= transfer_s6;
      lane_s7 <= lane_s6;
      new_peak_s7 <= new_peak;
      if (new_peak) begin
        run_s7 <= local_s6;
        run_index_s7 <= transfer_s6.index;
      end
    end
  end

  // Stored taps at the running shift
  logic valid_s8;
  transfer_t transfer_s8;
  logic line_first_s8;
  logic new_peak_s8;
  logic [1:0] run_lane_s8;
  logic [TOP_BITS_W-1:0] run_top_bits_s8;
  logic [BIN_IDX_W-1:0] run_index_s8;
  stored_tap_t [IN_LANES-1:0] stored_s8;
  logic [SHIFT_W-1:0] run_shift;

  assign run_shift = power_shift(run_s7.power);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
    end else begin
      valid_s8 <= valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      transfer_s8 <= transfer_s7;
      line_first_s8 <= transfer_s7.scrambled && (transfer_s7.index == '0);
      new_peak_s8 <= new_peak_s7;
      run_lane_s8 <= run_s7.lane;
      run_top_bits_s8 <= run_s7.top_bits;
      run_index_s8 <= run_index_s7;
      for (int l = 0; l < int'(IN_LANES); l++) begin
        stored_s8[l] <= '{
            shift: run_shift,
            q: shifted(lane_s7[l].q, run_shift),
            i: shifted(lane_s7[l].i, run_shift)
        };
      end
    end
  end

  // Sliding window of the latest taps, newest in slot 0
  // A scrambled window has no taps before its first one, so its first pair clears the older
  // taps and the snapshot reads zeros there.
  stored_tap_t [WINDOW_SLOTS-1:0] window_q;
  stored_tap_t [WINDOW_SLOTS-1:0] window_next;

  always_comb begin
    for (int s = 0; s < int'(WINDOW_SLOTS); s++) begin
      window_next[s] = (s < int'(IN_LANES)) ? stored_s8[int'(IN_LANES)-1-s]
          : window_q[s-int'(IN_LANES)];
      if (s >= int'(IN_LANES) && line_first_s8) begin
        window_next[s] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      window_q <= window_next;
    end
  end

  // Code tracking and snapshot ownership
  logic first_s8;
  logic code_open_q;
  logic code_kept_q;
  logic [SNAP_IDX_W-1:0] code_snapshot_q;
  logic [CODE_LEN_W-1:0] length_s8;
  logic [6:0] window_cfg_s8;
  logic [WINDOW_W-1:0] window_chips;
  logic computable;
  logic keep_new;

  assign first_s8 = valid_s8 && (transfer_s8.index == '0);
  assign length_s8 = transfer_s8.scrambled ? CODE_LEN_W'(LIVE_LANES)
      : control_ctx_cfg[transfer_s8.tag].code_length;
  assign window_cfg_s8 = control_ctx_cfg[transfer_s8.tag].fp_window;
  assign window_chips = (window_cfg_s8 > 7'(WINDOW_MAX)) ? 7'(WINDOW_MAX) : window_cfg_s8;
  assign computable = length_s8 >= CODE_LEN_W'(CODE_MIN);
  assign keep_new = first_s8 && computable && snapshot_intake_free;

  logic [TAG_W-1:0] code_tag_q;
  logic [SLOT_IDX_W-1:0] code_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_open_q <= 1'b0;
      code_kept_q <= 1'b0;
      code_snapshot_q <= '0;
    end else if (first_s8) begin
      code_open_q <= !transfer_s8.code_last;
      code_kept_q <= keep_new;
      code_snapshot_q <= snapshot_intake_index;
    end else if (valid_s8 && transfer_s8.code_last) begin
      code_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (first_s8) begin
      code_tag_q  <= transfer_s8.tag;
      code_slot_q <= transfer_s8.code;
    end
  end

  // A code that ends without its last pair (a new code starts first) gives its snapshot back
  // and gets a result that says so
  logic cut_off;

  assign cut_off = first_s8 && code_open_q;
  assign intake_snapshot_abandon = cut_off && code_kept_q;
  assign intake_order_valid = cut_off || (valid_s8 && transfer_s8.code_last && (first_s8 || code_open_q));
  assign intake_order_entry = cut_off ?
      '{tag: code_tag_q, code: code_slot_q, kept: 1'b0}
      : '{tag: transfer_s8.tag, code: transfer_s8.code, kept: first_s8 ? keep_new : code_kept_q};
  assign intake_snapshot_start = keep_new;
  assign intake_capture_end = valid_s8 && transfer_s8.capture_last;
  assign intake_snapshot_write = valid_s8 && (first_s8 ? keep_new : code_kept_q);
  assign intake_snapshot_end = intake_snapshot_write && transfer_s8.code_last;
  assign intake_snapshot_target = first_s8 ? snapshot_intake_index : code_snapshot_q;
  assign intake_snapshot_abandon_target = code_snapshot_q;

  assign intake_snapshot_lanes = '{
          lane_valid: {{2{transfer_s8.upper_valid}}, 2'b11},
          lane: stored_s8,
          base: HALF_IDX_W'({transfer_s8.index, 1'b0}),
          new_peak: new_peak_s8
      };

  assign intake_snapshot_window = window_q;

  always_comb begin
    intake_snapshot_record = '0;
    intake_snapshot_record.tag = transfer_s8.tag;
    intake_snapshot_record.code = transfer_s8.code;
    intake_snapshot_record.size = transfer_s8.scrambled ? SIZE_W'(LINE_SIZE) : {length_s8, 1'b0};
    intake_snapshot_record.line = transfer_s8.scrambled;
    intake_snapshot_record.window_start = control_ctx_cfg[transfer_s8.tag].scramble.window_start;
    intake_snapshot_record.window = window_chips;
    intake_snapshot_record.factor = control_ctx_cfg[transfer_s8.tag].fp_threshold;
    intake_snapshot_record.timestamp = control_ctx_status[transfer_s8.tag].timestamp;
    intake_snapshot_record.peak = HALF_IDX_W'({run_index_s8, 1'b0}) + HALF_IDX_W'(run_lane_s8);
    intake_snapshot_record.peak_lane = run_lane_s8;
    intake_snapshot_record.shift = (run_top_bits_s8 > TOP_BITS_W'(NORM_BITS))
        ? SHIFT_W'(run_top_bits_s8 - TOP_BITS_W'(NORM_BITS)) : '0;
  end

endmodule
