// Commit checks of the shadow configuration set
//
// The checks of the specification are evaluated all the time, so COMMIT only has to sample them.
// The record size behind the stride check takes two flop stages, which is safe because the bus
// front end serves one write at a time, at least three cycles apart, so a shadow write has always
// reached record_beats_q before a COMMIT that follows it is served.
module tbs_control_commit
  import tbs_pkg::*;
  import tbs_control_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  run_regs_t                    run_shadow,
    input  logic      [CODE_COUNT_W-1:0] shadow_code_count,
    input  logic      [    PERIOD_W-1:0] shadow_periods,
    input  logic      [             1:0] shadow_format,
    input  run_regs_t                    run_committed,
    input  logic      [CODE_COUNT_W-1:0] committed_code_count,
    input  logic      [            23:4] ring_stride,
    output logic                         shadow_valid,
    output logic                         run_differs,
    output logic                         committed_has_memory
);

  localparam int unsigned RECORD_BEATS_W = 14;

  logic [10:0] beats_per_code_q;
  logic [RECORD_BEATS_W-1:0] record_beats_q;
  logic [RECORD_BEATS_W-1:0] code_beats;
  logic run_differs_q;
  logic slots_ok;

  // Record size of the shadow set, in 16-byte beats
  always_comb begin
    code_beats = '0;
    for (int b = 0; b < CODE_COUNT_W; b++) begin
      if (shadow_code_count[b]) begin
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
      unique case (format_e'(shadow_format))
        FORMAT_TAP_FLOAT: beats_per_code_q <= 11'((12'(run_shadow.code_length) + 12'd3) >> 2);
        FORMAT_BLOCK_FLOAT:
        beats_per_code_q <= 11'(((12'(run_shadow.code_length) + 12'd15) >> 4) << 2);
        default: begin
          beats_per_code_q <= 11'((((12'(run_shadow.code_length) + 12'd15) >> 4) << 3) +
                                  ((12'(run_shadow.code_length) + 12'd15) >> 4));
        end
      endcase
      record_beats_q <= RECORD_BEATS_W'(HEADER_FIXED_BEATS) +
          RECORD_BEATS_W'(shadow_code_count) + code_beats;
      run_differs_q <= (run_shadow != run_committed);
    end
  end

  // Checks of the shadow set
  always_comb begin
    slots_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (CODE_COUNT_W'(s) < shadow_code_count) begin
        unique case (run_shadow.slot[s].kind)
          SLOT_MSEQ: begin
            if (run_shadow.slot[s].lfsr_a.degree < 4'(LFSR_DEGREE_MIN) ||
                run_shadow.slot[s].lfsr_a.degree > 4'(LFSR_W)) begin
              slots_ok = 1'b0;
            end
          end
          SLOT_GOLD: begin
            if (run_shadow.slot[s].lfsr_a.degree < 4'(LFSR_DEGREE_MIN) ||
                run_shadow.slot[s].lfsr_a.degree > 4'(LFSR_W) ||
                run_shadow.slot[s].lfsr_b.degree < 4'(LFSR_DEGREE_MIN) ||
                run_shadow.slot[s].lfsr_b.degree > 4'(LFSR_W)) begin
              slots_ok = 1'b0;
            end
          end
          SLOT_MEMORY: ;
          default: slots_ok = 1'b0;
        endcase
      end
    end
    shadow_valid = slots_ok &&
        run_shadow.code_length >= CODE_LEN_W'(CODE_LEN_MIN) &&
        run_shadow.code_length <= CODE_LEN_W'(CODE_LEN_MAX) &&
        shadow_code_count >= CODE_COUNT_W'(1) &&
        shadow_code_count <= CODE_COUNT_W'(SLOTS) &&
        shadow_periods >= PERIOD_W'(1) &&
        shadow_periods <= PERIOD_W'(PERIODS_MAX) &&
        shadow_format != 2'(FORMAT_RESERVED) &&
        20'(record_beats_q) <= ring_stride;
  end

  always_comb begin
    committed_has_memory = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (CODE_COUNT_W'(s) < committed_code_count &&
          run_committed.slot[s].kind == SLOT_MEMORY) begin
        committed_has_memory = 1'b1;
      end
    end
  end

  assign run_differs = run_differs_q;

endmodule
