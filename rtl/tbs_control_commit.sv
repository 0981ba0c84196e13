// Commit checks of the shadow configuration set
//
// The checks run all the time, so COMMIT only samples them. The record size takes two flop
// stages behind the shadow set. That is safe because the bus front end serves one write at a
// time, at least three cycles apart, so a shadow write has always reached record_beats_q before
// a COMMIT that follows it is served. An accepted COMMIT keeps its record size for the stride
// check of later RING_INIT writes.
module tbs_control_commit
  import tbs_pkg::*;
  import tbs_control_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  run_regs_t                    regs_commit_run_shadow,
    input  logic      [CODE_COUNT_W-1:0] regs_commit_code_count,
    input  logic      [    PERIOD_W-1:0] regs_commit_periods,
    input  logic      [             1:0] regs_commit_format,
    input  run_regs_t                    regs_commit_run_committed,
    input  logic      [CODE_COUNT_W-1:0] regs_commit_committed_code_count,
    input  logic      [            23:4] regs_commit_stride,
    input  logic      [            23:4] regs_commit_ring_stride,
    input  logic                         regs_commit_accept,
    output logic                         commit_regs_shadow_valid,
    output logic                         commit_regs_record_fits,
    output logic                         commit_regs_run_differs,
    output logic                         commit_regs_has_memory
);

  localparam int unsigned RECORD_BEATS_W = 14;
  localparam logic [34:0] TIMING_STEP_NOMINAL = {3'd2, 32'd0};

  logic [10:0] beats_per_code_q;
  logic [RECORD_BEATS_W-1:0] record_beats_q;
  logic [RECORD_BEATS_W-1:0] committed_beats_q;
  logic [RECORD_BEATS_W-1:0] code_beats;
  logic run_differs_q;
  logic slots_ok;
  logic tracking_ok;

  // Record size of the shadow set, in 16-byte beats
  always_comb begin
    code_beats = '0;
    for (int b = 0; b < CODE_COUNT_W; b++) begin
      if (regs_commit_code_count[b]) begin
        code_beats = code_beats + (RECORD_BEATS_W'(beats_per_code_q) << b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_per_code_q <= '0;
      record_beats_q <= '0;
      run_differs_q <= 1'b0;
    end else begin
      unique case (format_e'(regs_commit_format))
        FORMAT_TAP_FLOAT:
        beats_per_code_q <= 11'((12'(regs_commit_run_shadow.code_length) + 12'd3) >> 2);
        FORMAT_BLOCK_FLOAT:
        beats_per_code_q <= 11'(((12'(regs_commit_run_shadow.code_length) + 12'd15) >> 4) << 2);
        default: begin
          beats_per_code_q <= 11'((((12'(regs_commit_run_shadow.code_length) + 12'd15) >> 4) << 3) +
                                  ((12'(regs_commit_run_shadow.code_length) + 12'd15) >> 4));
        end
      endcase
      record_beats_q <= RECORD_BEATS_W'(HEADER_FIXED_BEATS) +
          RECORD_BEATS_W'(regs_commit_code_count) + code_beats;
      run_differs_q <= (regs_commit_run_shadow != regs_commit_run_committed);
    end
  end

  // Record size of the committed set
  // It is zero until the first accepted COMMIT, so a ring set up before any commit is not
  // checked against the reset configuration.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_beats_q <= '0;
    end else if (regs_commit_accept) begin
      committed_beats_q <= record_beats_q;
    end
  end

  assign commit_regs_record_fits = 20'(committed_beats_q) <= regs_commit_ring_stride;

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
        regs_commit_format != 2'(FORMAT_RESERVED) &&
        20'(record_beats_q) <= regs_commit_stride;
  end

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
