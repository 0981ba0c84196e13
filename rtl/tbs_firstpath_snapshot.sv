// First-path snapshot: the taps around one code's peak, its record and its noise mean
//
// Slot q holds half-chip tap (lead - q) mod 2N. A new running peak loads the intake's window
// into slots 22 and up, and every later tap goes to its own slot, the code's last taps included,
// which belong below tap 0. A peak among the last taps also needs the code's first 24 taps, which
// we keep and replay into their slots after the code's last pair. A scrambled window is a line,
// so the replay writes zeros past its last tap instead.
module tbs_firstpath_snapshot
  import tbs_pkg::*;
  import tbs_firstpath_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Intake
    input  logic                                      intake_start,
    input  logic                                      intake_write,
    input  logic                                      intake_end,
    input  logic                                      intake_abandon,
    input  code_record_t                              intake_record,
    input  snap_write_t                               intake_lanes,
    input  stored_tap_t   [SNAP_SLOTS-SNAP_AHEAD-1:0] intake_window,
    // Noise mean of the code's on-time taps
    input  logic                                      compressor_firstpath_noise_valid,
    input  noise_result_t                             compressor_firstpath_noise,
    // Engine
    input  logic                                      engine_take,
    input  logic                                      engine_release,
    input  logic                                      engine_scan_shift,
    output logic                                      snapshot_free,
    output logic                                      snapshot_ready,
    output code_record_t                              snapshot_record,
    output logic                                      snapshot_noise_valid,
    output logic                                      snapshot_noise_late,
    output logic          [              2*TAP_W-1:0] snapshot_noise,
    output stored_tap_t   [           WIN_SLOT_TOP:0] snapshot_slots
);

  typedef enum logic [2:0] {
    SNAP_FREE   = 3'd0,
    SNAP_STREAM = 3'd1,
    SNAP_REPLAY = 3'd2,
    SNAP_READY  = 3'd3,
    SNAP_OWNED  = 3'd4,
    SNAP_FOLD   = 3'd5
  } snap_state_e;

  localparam int unsigned STEP_W = $clog2(REPLAY_STEPS + 1);
  localparam int unsigned WAIT_W = 8;

  snap_state_e state_q;
  logic [STEP_W-1:0] replay_step_q;
  logic fold_step_q;
  logic [HALF_IDX_W-1:0] lead_q;
  code_record_t record_q;
  logic noise_valid_q;
  logic [2*TAP_W-1:0] noise_q;
  logic [WAIT_W-1:0] wait_q;
  stored_tap_t [SNAP_SLOTS-1:0] slot_q;
  stored_tap_t [HEAD_SLOTS-1:0] head_q;

  logic streaming;
  logic bulk;
  logic replaying;
  logic wraps_late;
  logic folds;
  logic folding;

  assign streaming = intake_write && (state_q == SNAP_STREAM || intake_start);
  assign bulk = streaming && intake_lanes.new_peak;
  assign replaying = (state_q == SNAP_REPLAY);
  assign folding = (state_q == SNAP_FOLD);

  // A code of fewer than 24 chips repeats inside the working windows' slots, which we fill from
  // the slots one period nearer once every tap has landed
  logic [SIZE_W-1:0] extent;

  assign extent = record_q.line ? SIZE_W'(LINE_HALF_TAPS) : record_q.size;
  assign folds = (record_q.size <= SIZE_W'(WIN_SLOT_TOP));
  assign wraps_late = intake_lanes.new_peak
      ? (intake_lanes.base + HALF_IDX_W'(SNAP_LEAD) >= extent) : (lead_q >= extent);

  // Ownership
  logic stream_end;

  assign stream_end = (state_q == SNAP_STREAM) && !intake_abandon && intake_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SNAP_FREE;
    end else begin
      unique case (state_q)
        SNAP_FREE: begin
          if (intake_start) begin
            state_q <= SNAP_STREAM;
          end
        end
        SNAP_STREAM: begin
          if (intake_abandon) begin
            state_q <= SNAP_FREE;
          end else if (intake_end) begin
            state_q <= wraps_late ? SNAP_REPLAY : folds ? SNAP_FOLD : SNAP_READY;
          end
        end
        SNAP_REPLAY: begin
          if (replay_step_q == STEP_W'(REPLAY_STEPS - 1)) begin
            state_q <= folds ? SNAP_FOLD : SNAP_READY;
          end
        end
        // Two cycles, because the last tap writes land one cycle late
        SNAP_FOLD: begin
          if (fold_step_q) begin
            state_q <= SNAP_READY;
          end
        end
        SNAP_READY: begin
          if (engine_take) begin
            state_q <= SNAP_OWNED;
          end
        end
        SNAP_OWNED: begin
          if (engine_release) begin
            state_q <= SNAP_FREE;
          end
        end
        default: state_q <= SNAP_FREE;
      endcase
    end
  end

  // Replay and fold steps, cleared as the code's taps end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_step_q <= '0;
      fold_step_q   <= 1'b0;
    end else begin
      if (stream_end || replaying) begin
        replay_step_q <= replaying ? replay_step_q + 1'b1 : '0;
      end
      if (stream_end || folding) begin
        fold_step_q <= folding;
      end
    end
  end

  // The intake's first write of a code can come with its start, in the free state
  always_ff @(posedge clk) begin
    if (intake_start) begin
      record_q <= intake_record;
    end else if (intake_end && state_q == SNAP_STREAM) begin
      record_q.peak <= intake_record.peak;
      record_q.peak_lane <= intake_record.peak_lane;
      record_q.shift <= intake_record.shift;
    end
  end

  always_ff @(posedge clk) begin
    if (bulk) begin
      lead_q <= intake_lanes.base + HALF_IDX_W'(SNAP_LEAD);
    end
  end

  // Noise mean, and how long after the code's end it has been missing
  // The mean comes aligned to the intake, so it is taken only after the code's last tap write.
  logic noise_match;
  logic noise_open;

  assign noise_open = (state_q == SNAP_REPLAY || state_q == SNAP_FOLD || state_q == SNAP_READY
      || state_q == SNAP_OWNED);
  assign noise_match = compressor_firstpath_noise_valid
      && (compressor_firstpath_noise.tag == record_q.tag)
      && (compressor_firstpath_noise.code == record_q.code);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_valid_q <= 1'b0;
      wait_q <= '0;
    end else if (intake_start) begin
      noise_valid_q <= 1'b0;
      wait_q <= '0;
    end else begin
      if (noise_open && noise_match) begin
        noise_valid_q <= 1'b1;
      end
      if (noise_open && !noise_valid_q && wait_q != WAIT_W'(NOISE_WAIT)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (noise_open && noise_match && !noise_valid_q) begin
      noise_q <= compressor_firstpath_noise.mean;
    end
  end

  // Head of the code for a late peak
  always_ff @(posedge clk) begin
    for (int l = 0; l < int'(IN_LANES); l++) begin
      if (streaming && intake_lanes.base < HALF_IDX_W'(HEAD_SLOTS)) begin
        head_q[int'(intake_lanes.base)+l] <= intake_lanes.lane[l];
      end
    end
  end

  // Slot of each incoming tap
  stored_tap_t [IN_LANES-1:0] lane_data;
  logic [IN_LANES-1:0] lane_write;
  logic [IN_LANES-1:0][SNAP_POS_W-1:0] lane_pos;

  always_comb begin
    for (int l = 0; l < int'(IN_LANES); l++) begin
      logic [HALF_IDX_W-1:0] index;
      logic signed [HALF_IDX_W+1:0] distance;
      if (replaying) begin
        index = HALF_IDX_W'(replay_step_q) * HALF_IDX_W'(IN_LANES) + HALF_IDX_W'(l);
        lane_data[l] = '0;
        if (record_q.line) begin
          index = index + HALF_IDX_W'(LINE_HALF_TAPS);
        end else begin
          for (int r = 0; r < int'(REPLAY_STEPS); r++) begin
            if (replay_step_q == STEP_W'(r)) begin
              lane_data[l] = head_q[r*int'(IN_LANES)+l];
            end
          end
        end
      end else begin
        index = intake_lanes.base + HALF_IDX_W'(l);
        lane_data[l] = intake_lanes.lane[l];
      end
      distance = $signed({2'b00, lead_q}) - $signed({2'b00, index});
      if (distance < 0) begin
        distance = distance + $signed({2'b00, record_q.size});
      end else if (distance >= $signed({2'b00, record_q.size})) begin
        distance = distance - $signed({2'b00, record_q.size});
      end
      lane_pos[l] = SNAP_POS_W'(distance);
      lane_write[l] = (replaying || (streaming && !bulk && intake_lanes.lane_valid[l]))
          && (distance < $signed((HALF_IDX_W + 2)'(SNAP_SLOTS)));
    end
  end

  // Slot writes land a cycle later, when the intake's window register holds the window that
  // goes with a new peak
  logic bulk_q;
  logic [IN_LANES-1:0] lane_write_q;
  logic [IN_LANES-1:0][SNAP_POS_W-1:0] lane_pos_q;
  stored_tap_t [IN_LANES-1:0] lane_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_q <= 1'b0;
      lane_write_q <= '0;
    end else begin
      bulk_q <= bulk;
      lane_write_q <= lane_write;
    end
  end

  always_ff @(posedge clk) begin
    lane_pos_q  <= lane_pos;
    lane_data_q <= lane_data;
  end

  // The scan shift turns the slots below 2N round like the CIR, so that a window longer than the
  // code reads the same taps again.
  localparam int unsigned WRAP_SLOT_MIN = 2 * CODE_MIN - SCAN_LANES;
  localparam int unsigned FOLD_SLOT_MIN = 2 * CODE_MIN;

  stored_tap_t [SNAP_SLOTS-1:0] slot_shifted;

  always_comb begin
    for (int q = 0; q < int'(SNAP_SLOTS); q++) begin
      slot_shifted[q] = (q + int'(SCAN_LANES) < int'(SNAP_SLOTS)) ? slot_q[q+int'(SCAN_LANES)]
          : slot_q[q];
      if (q >= int'(WRAP_SLOT_MIN)) begin
        for (int l = 0; l < int'(SCAN_LANES); l++) begin
          if ({1'b0, record_q.size} == (SIZE_W + 1)'(q + int'(SCAN_LANES) - l)) begin
            slot_shifted[q] = slot_q[l];
          end
        end
      end
    end
  end

  // Slots: scan shift, window load on a new peak, or the lane that maps to the slot
  always_ff @(posedge clk) begin
    if (engine_scan_shift) begin
      slot_q <= slot_shifted;
    end else if (bulk_q) begin
      slot_q[SNAP_SLOTS-1:SNAP_AHEAD] <= intake_window;
    end else begin
      for (int l = 0; l < int'(IN_LANES); l++) begin
        if (lane_write_q[l]) begin
          slot_q[lane_pos_q[l]] <= lane_data_q[l];
        end
      end
      if (folding) begin
        for (int q = int'(FOLD_SLOT_MIN); q <= int'(WIN_SLOT_TOP); q++) begin
          for (int period = int'(FOLD_SLOT_MIN); period <= q; period += 2) begin
            if (record_q.size == SIZE_W'(period)) begin
              slot_q[q] <= slot_q[q-period];
            end
          end
        end
      end
    end
  end

  assign snapshot_free = (state_q == SNAP_FREE);
  assign snapshot_ready = (state_q == SNAP_READY);
  assign snapshot_record = record_q;
  assign snapshot_noise_valid = noise_valid_q;
  assign snapshot_noise_late = (wait_q == WAIT_W'(NOISE_WAIT));
  assign snapshot_noise = noise_q;
  assign snapshot_slots = slot_q[WIN_SLOT_TOP:0];

endmodule
