// Commit and ring-stride checks of the configuration sets
//
// The checks run all the time, so COMMIT and RING_INIT only sample them. The record size of the
// shadow set takes two flop stages. That is safe because the bus front end serves one write at a
// time, at least three cycles apart, so a shadow write has always reached record_beats_q before a
// COMMIT that follows it is served. We keep the record size of the committed set and of the
// capture set in force, which is the one a capture start loads, and check a new ring stride
// against both and against the largest record of the live capture contexts. A set with a pattern
// can also produce a scrambled record, so each set's size is the larger of its two records. The
// shadow set's size is checked against the stride apart from its fields, because a RING_INIT that
// travels with a COMMIT must hold it whether or not the fields pass.
module tbs_control_commit
  import tbs_pkg::*;
  import tbs_control_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  run_regs_t                         regs_commit_run_shadow,
    input  logic          [ CODE_COUNT_W-1:0] regs_commit_code_count,
    input  logic          [     PERIOD_W-1:0] regs_commit_periods,
    input  logic          [              1:0] regs_commit_format,
    input  tap_spacing_e                      regs_commit_tap_spacing,
    input  logic                              regs_commit_scramble_enable,
    input  run_regs_t                         regs_commit_run_committed,
    input  logic          [ CODE_COUNT_W-1:0] regs_commit_committed_code_count,
    input  logic          [             23:4] regs_commit_stride,
    input  logic          [             23:4] regs_commit_ring_stride,
    input  logic                              regs_commit_accept,
    input  logic                              regs_commit_force_take_shadow,
    input  logic                              regs_commit_force_take_committed,
    input  logic                              regs_commit_start_valid,
    input  capture_kind_e                     regs_commit_start_kind,
    input  logic          [RECORD_SIZE_W-1:0] contexts_commit_live_beats,
    input  logic          [RECORD_SIZE_W-1:0] contexts_commit_recent_beats,
    output logic                              commit_regs_shadow_valid,
    output logic                              commit_regs_shadow_fits,
    output logic                              commit_regs_record_fits,
    output logic                              commit_regs_live_fits,
    output logic                              commit_regs_run_differs,
    output logic                              commit_regs_has_memory,
    output logic          [RECORD_SIZE_W-1:0] commit_contexts_force_beats,
    output logic          [RECORD_SIZE_W-1:0] commit_contexts_force_scrambled_beats
);

  localparam logic [34:0] TIMING_STEP_NOMINAL = {3'd2, 32'd0};
  localparam int unsigned TAPS_W = CODE_LEN_W + 1;
  localparam int unsigned CODE_BEATS_W = 12;

  // Record size of a set, for the reset values only
  function automatic logic [RECORD_SIZE_W-1:0] record_size(
      input logic [CODE_LEN_W-1:0] code_length, input logic [CODE_COUNT_W-1:0] code_count,
      input logic [1:0] format, input tap_spacing_e spacing);
    int unsigned taps;
    int unsigned code_beats;
    taps = (spacing == SPACING_HALF) ? 2 * int'(code_length) : int'(code_length);
    unique case (format_e'(format))
      FORMAT_TAP_FLOAT: code_beats = (taps + 3) / 4;
      FORMAT_BLOCK_FLOAT: code_beats = 4 * ((taps + 15) / 16);
      default: code_beats = 9 * ((taps + 15) / 16);
    endcase
    return RECORD_SIZE_W'(HEADER_FIXED_BEATS + int'(code_count) * (1 + code_beats));
  endfunction

  localparam logic [RECORD_SIZE_W-1:0] RESET_RECORD_BEATS = record_size(
      RUN_REGS_RESET.code_length,
      CAPTURE_REGS_RESET.code_count,
      CAPTURE_REGS_RESET.format,
      CAPTURE_REGS_RESET.tap_spacing
  );

  logic [TAPS_W-1:0] taps;
  logic [TAPS_W-1:0] tap_groups;
  logic [TAPS_W-1:0] tap_quads;
  logic [CODE_BEATS_W-1:0] beats_per_code_q;
  logic [RECORD_SIZE_W-1:0] record_beats_q;
  logic [RECORD_SIZE_W-1:0] scrambled_beats_q;
  logic [RECORD_SIZE_W-1:0] largest_beats;
  logic [RECORD_SIZE_W-1:0] committed_beats_q;
  logic [RECORD_SIZE_W-1:0] committed_scrambled_q;
  logic [RECORD_SIZE_W-1:0] committed_largest;
  logic committed_seen_q;
  logic [RECORD_SIZE_W-1:0] force_beats_q;
  logic [RECORD_SIZE_W-1:0] force_scrambled_q;
  logic [RECORD_SIZE_W-1:0] start_beats;
  logic [RECORD_SIZE_W-1:0] code_beats;
  logic run_differs_q;
  logic slots_ok;
  logic tracking_ok;

  // Taps of a code, and its 16-tap groups and 4-tap beats
  assign taps = (regs_commit_tap_spacing == SPACING_HALF) ?
      {regs_commit_run_shadow.code_length, 1'b0} : TAPS_W'(regs_commit_run_shadow.code_length);
  assign tap_groups = (taps + TAPS_W'(15)) >> 4;
  assign tap_quads = (taps + TAPS_W'(3)) >> 2;

  // Record size of the shadow set, in 16-byte beats
  always_comb begin
    code_beats = '0;
    for (int b = 0; b < CODE_COUNT_W; b++) begin
      if (regs_commit_code_count[b]) begin
        code_beats = code_beats + (RECORD_SIZE_W'(beats_per_code_q) << b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_per_code_q <= '0;
      record_beats_q <= '0;
      scrambled_beats_q <= '0;
      run_differs_q <= 1'b0;
    end else begin
      if (!regs_commit_scramble_enable) begin
        scrambled_beats_q <= '0;
      end else if (format_e'(regs_commit_format) == FORMAT_RAW) begin
        scrambled_beats_q <= (regs_commit_tap_spacing == SPACING_HALF) ?
            RECORD_SIZE_W'(SCRAMBLED_RAW_HALF_BEATS) : RECORD_SIZE_W'(SCRAMBLED_RAW_BEATS);
      end else begin
        scrambled_beats_q <= (regs_commit_tap_spacing == SPACING_HALF) ?
            RECORD_SIZE_W'(SCRAMBLED_FLOAT_HALF_BEATS) : RECORD_SIZE_W'(SCRAMBLED_FLOAT_BEATS);
      end
      unique case (format_e'(regs_commit_format))
        FORMAT_TAP_FLOAT: beats_per_code_q <= CODE_BEATS_W'(tap_quads);
        FORMAT_BLOCK_FLOAT: beats_per_code_q <= CODE_BEATS_W'(tap_groups) << 2;
        default: beats_per_code_q <= (CODE_BEATS_W'(tap_groups) << 3) + CODE_BEATS_W'(tap_groups);
      endcase
      record_beats_q <= RECORD_SIZE_W'(HEADER_FIXED_BEATS) +
          RECORD_SIZE_W'(regs_commit_code_count) + code_beats;
      run_differs_q <= (regs_commit_run_shadow != regs_commit_run_committed);
    end
  end

  // Record sizes of the committed set and of the capture set in force
  // The committed size counts only from the first accepted COMMIT, so a ring set up before any
  // commit is not checked against the reset configuration. The size in force follows every load
  // of the capture set in force in the same cycle, so a capture start always finds the size of
  // the set it loads.
  assign largest_beats = (scrambled_beats_q > record_beats_q) ? scrambled_beats_q : record_beats_q;
  assign committed_largest = (committed_scrambled_q > committed_beats_q) ?
      committed_scrambled_q : committed_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_beats_q <= RESET_RECORD_BEATS;
      committed_scrambled_q <= '0;
      committed_seen_q <= 1'b0;
      force_beats_q <= RESET_RECORD_BEATS;
      force_scrambled_q <= '0;
    end else begin
      if (regs_commit_accept) begin
        committed_beats_q <= record_beats_q;
        committed_scrambled_q <= scrambled_beats_q;
        committed_seen_q <= 1'b1;
      end
      if (regs_commit_force_take_shadow) begin
        force_beats_q <= record_beats_q;
        force_scrambled_q <= scrambled_beats_q;
      end else if (regs_commit_force_take_committed) begin
        force_beats_q <= committed_beats_q;
        force_scrambled_q <= committed_scrambled_q;
      end
    end
  end

  assign commit_contexts_force_beats = force_beats_q;
  assign commit_contexts_force_scrambled_beats = force_scrambled_q;
  assign commit_regs_record_fits = !committed_seen_q ||
      20'(committed_largest) <= regs_commit_ring_stride;

  // Records that a new ring stride must hold besides the committed one
  // A start in this cycle loads the set in force. The starts of the two cycles before are held
  // apart from the maximum over the live contexts, which covers every earlier one.
  assign start_beats = (regs_commit_start_kind == KIND_SCRAMBLED) ? force_scrambled_q : force_beats_q;
  assign commit_regs_live_fits = 20'(contexts_commit_live_beats) <= regs_commit_ring_stride &&
      20'(contexts_commit_recent_beats) <= regs_commit_ring_stride &&
      !(regs_commit_start_valid && 20'(start_beats) > regs_commit_ring_stride);

  // Tracking runs need a step of exactly 2.0 samples and the tracked bin inside the code
  assign tracking_ok = regs_commit_run_shadow.mode != MODE_TRACKING ||
      (regs_commit_run_shadow.timing_step == TIMING_STEP_NOMINAL &&
       CODE_LEN_W'(regs_commit_run_shadow.bin_offset) < regs_commit_run_shadow.code_length);

  // Checks of the shadow set
  always_comb begin
    slots_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (CODE_COUNT_W'(s) < regs_commit_code_count) begin
        unique case (regs_commit_run_shadow.slot[s].kind)
          SLOT_MSEQ: begin
            if (regs_commit_run_shadow.slot[s].lfsr_a.degree < 4'(LFSR_DEGREE_MIN) ||
                regs_commit_run_shadow.slot[s].lfsr_a.degree > 4'(LFSR_W)) begin
              slots_ok = 1'b0;
            end
          end
          SLOT_GOLD: begin
            if (regs_commit_run_shadow.slot[s].lfsr_a.degree < 4'(LFSR_DEGREE_MIN) ||
                regs_commit_run_shadow.slot[s].lfsr_a.degree > 4'(LFSR_W) ||
                regs_commit_run_shadow.slot[s].lfsr_b.degree < 4'(LFSR_DEGREE_MIN) ||
                regs_commit_run_shadow.slot[s].lfsr_b.degree > 4'(LFSR_W)) begin
              slots_ok = 1'b0;
            end
          end
          SLOT_MEMORY: ;
          default: slots_ok = 1'b0;
        endcase
      end
    end
    commit_regs_shadow_valid = slots_ok && tracking_ok &&
        regs_commit_run_shadow.code_length >= CODE_LEN_W'(CODE_LEN_MIN) &&
        regs_commit_run_shadow.code_length <= CODE_LEN_W'(CODE_LEN_MAX) &&
        regs_commit_code_count >= CODE_COUNT_W'(1) &&
        regs_commit_code_count <= CODE_COUNT_W'(SLOTS) &&
        regs_commit_periods >= PERIOD_W'(1) &&
        regs_commit_periods <= PERIOD_W'(PERIODS_MAX) &&
        regs_commit_format != 2'(FORMAT_RESERVED);
  end

  assign commit_regs_shadow_fits = 20'(largest_beats) <= regs_commit_stride;

  always_comb begin
    commit_regs_has_memory = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (CODE_COUNT_W'(s) < regs_commit_committed_code_count &&
          regs_commit_run_committed.slot[s].kind == SLOT_MEMORY) begin
        commit_regs_has_memory = 1'b1;
      end
    end
  end

  assign commit_regs_run_differs = run_differs_q;

endmodule
