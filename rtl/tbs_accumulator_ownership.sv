// Capture tracking and buffer ownership of the accumulator
//
// Every cycle we take the abort and then the two chips in s0 in stream order. A capture start
// takes the first clean buffer or is dropped, and an end mark or an abort hands the buffer to
// the post-correlator as soon as the chip enters the pipeline. Jobs are offered in hand-over
// order from the next cycle, while the capture's last writes may still be in flight, and a
// released buffer is clean already in the cycle of its release.
module tbs_accumulator_ownership
  import tbs_pkg::*;
#(
    parameter  int unsigned PAIRS  = 512,
    localparam int unsigned WORD_W = (PAIRS > 1) ? $clog2(PAIRS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Chips and abort in s0
    input  chip_t         [1:0]                 chip_s0,
    input  logic          [1:0]                 chip_valid_s0,
    input  logic          [1:0][CODE_LEN_W-1:0] chip_code_length_s0,
    input  capture_mark_t                       abort_s0,
    output logic          [1:0]                 chip_accept_s0,
    output logic          [1:0]                 chip_buffer_s0,

    // Storage status
    input logic clear_done,

    // Buffer state
    output logic [BUFFERS-1:0]             buffer_correlate,
    output logic [BUFFERS-1:0]             buffer_job_pending,
    output logic [BUFFERS-1:0]             buffer_clean,
    output logic [BUFFERS-1:0]             buffer_wrap_enable,
    output logic [BUFFERS-1:0][WORD_W-1:0] buffer_wrap_pair,

    // Post-correlator
    output logic             accumulator_postcorr_job_valid,
    input  logic             postcorr_accumulator_job_ready,
    output logic             accumulator_postcorr_job_buffer,
    output logic [TAG_W-1:0] accumulator_postcorr_job_tag,
    output logic             accumulator_postcorr_job_clear_only,
    input  logic             postcorr_accumulator_release_valid,
    input  logic             postcorr_accumulator_release_buffer,

    // Control
    output logic          accumulator_control_clean,
    output logic          accumulator_control_correlating,
    output capture_mark_t accumulator_control_dropped
);

  typedef enum logic {
    BUFFER_ACCUMULATE = 1'b0,
    BUFFER_CORRELATE  = 1'b1
  } buffer_state_e;

  // Hand-over slots in walk order: abort, then start and end of each chip
  localparam int unsigned HANDOVERS = 5;
  localparam int unsigned SLOT_ABORT = 0;

  typedef struct packed {
    logic             valid;
    logic             buffer;
    logic [TAG_W-1:0] tag;
    logic             clear_only;
  } handover_t;

  buffer_state_e [  BUFFERS-1:0]             state_q;
  buffer_state_e [  BUFFERS-1:0]             state_d;
  logic          [  BUFFERS-1:0]             wrap_enable_q;
  logic          [  BUFFERS-1:0]             wrap_enable_d;
  logic          [  BUFFERS-1:0][WORD_W-1:0] wrap_pair_q;
  logic          [  BUFFERS-1:0][WORD_W-1:0] wrap_pair_d;

  logic                                      open_q;
  logic                                      open_d;
  logic                                      accepted_q;
  logic                                      accepted_d;
  logic          [    TAG_W-1:0]             tag_q;
  logic          [    TAG_W-1:0]             tag_d;
  logic                                      buffer_q;
  logic                                      buffer_d;
  logic          [ CONTEXTS-1:0]             abort_pending_q;
  logic          [ CONTEXTS-1:0]             abort_pending_d;

  logic          [  BUFFERS-1:0]             job_pending_q;
  logic          [  BUFFERS-1:0]             job_pending_d;
  logic          [  BUFFERS-1:0][ TAG_W-1:0] job_tag_q;
  logic          [  BUFFERS-1:0][ TAG_W-1:0] job_tag_d;
  logic          [  BUFFERS-1:0]             job_clear_only_q;
  logic          [  BUFFERS-1:0]             job_clear_only_d;
  logic                                      job_head_q;
  logic                                      job_head_d;

  capture_mark_t                             dropped_q;
  capture_mark_t                             dropped_d;
  capture_mark_t                             dropped_hold_q;
  capture_mark_t                             dropped_hold_d;

  logic          [  BUFFERS-1:0]             clean;
  logic                                      job_valid;
  logic                                      job_take;
  logic                                      release_take;
  logic          [  BUFFERS-1:0]             released;
  handover_t     [HANDOVERS-1:0]             handover;
  capture_mark_t [          1:0]             drop;

  // Job offer and release
  // The post-correlator reads a job's buffer no earlier than two cycles after it takes the job.
  // Its first read reaches the banks a cycle later, when the capture's last write, three
  // cycles behind the chip, has landed, so the job need not wait for the pipeline to drain.
  assign job_valid = job_pending_q[job_head_q];
  assign job_take = job_valid && postcorr_accumulator_job_ready;
  assign release_take = postcorr_accumulator_release_valid
      && (state_q[postcorr_accumulator_release_buffer] == BUFFER_CORRELATE)
      && !job_pending_q[postcorr_accumulator_release_buffer];

  // Clean buffers, a released one already in its release cycle
  // The last clearing read comes at least a cycle before the release and clears its word in
  // the cycle after the request, so by the end of the release cycle. A chip taken now reads its
  // word a cycle later, so it finds the word cleared and never meets that read on the bank port.
  for (genvar b = 0; b < BUFFERS; b++) begin : g_clean
    assign released[b] = release_take && (postcorr_accumulator_release_buffer == 1'(b));
    assign clean[b] = clear_done
        && ((state_q[b] == BUFFER_ACCUMULATE) || released[b])
        && !(accepted_q && (buffer_q == 1'(b)));
  end

  // Walk of the abort and the chips
  always_comb begin
    logic [BUFFERS-1:0] allocatable;
    logic               chosen;

    open_d          = open_q;
    accepted_d      = accepted_q;
    tag_d           = tag_q;
    buffer_d        = buffer_q;
    abort_pending_d = abort_pending_q;
    wrap_enable_d   = wrap_enable_q;
    wrap_pair_d     = wrap_pair_q;
    allocatable     = clean;
    chosen          = 1'b0;
    handover        = '0;
    drop            = '0;
    chip_accept_s0  = '0;
    chip_buffer_s0  = '0;

    // Abort of the open capture, or of one whose start is still on its way
    if (abort_s0.valid) begin
      if (open_d && (tag_d == abort_s0.tag)) begin
        handover[SLOT_ABORT] = '{
            valid: accepted_d,
            buffer: buffer_d,
            tag: tag_d,
            clear_only: 1'b1
        };
        open_d = 1'b0;
        accepted_d = 1'b0;
      end else begin
        abort_pending_d[abort_s0.tag] = 1'b1;
      end
    end

    for (int c = 0; c < 2; c++) begin
      if (chip_valid_s0[c]) begin

        // Capture start
        if (chip_s0[c].capture_start) begin
          // A start without an end mark before it closes the open capture
          handover[1+2*c] = '{
              valid: open_d && accepted_d,
              buffer: buffer_d,
              tag: tag_d,
              clear_only: 1'b0
          };
          open_d = 1'b1;
          accepted_d = 1'b0;
          tag_d = chip_s0[c].tag;
          if (abort_pending_d[chip_s0[c].tag]) begin
            abort_pending_d[chip_s0[c].tag] = 1'b0;
          end else if (|allocatable) begin
            chosen = !allocatable[0];
            allocatable[chosen] = 1'b0;
            accepted_d = 1'b1;
            buffer_d = chosen;
            wrap_enable_d[chosen] = chip_code_length_s0[c][0];
            wrap_pair_d[chosen] = WORD_W'((chip_code_length_s0[c] - CODE_LEN_W'(1)) >> 1);
          end else begin
            drop[c] = '{valid: 1'b1, tag: chip_s0[c].tag};
          end
        end

        // Accumulate
        if (open_d && accepted_d && (chip_s0[c].tag == tag_d)) begin
          chip_accept_s0[c] = 1'b1;
        end
        chip_buffer_s0[c] = buffer_d;

        // Capture end, the chip itself still accumulated
        if (chip_s0[c].capture_end && open_d && (chip_s0[c].tag == tag_d)) begin
          handover[2+2*c] = '{
              valid: accepted_d,
              buffer: buffer_d,
              tag: tag_d,
              clear_only: 1'b0
          };
          open_d = 1'b0;
          accepted_d = 1'b0;
        end

      end
    end
  end

  // Buffer states and the job queue
  always_comb begin
    state_d          = state_q;
    job_pending_d    = job_pending_q;
    job_tag_d        = job_tag_q;
    job_clear_only_d = job_clear_only_q;
    job_head_d       = job_head_q;

    if (job_take) begin
      job_pending_d[job_head_q] = 1'b0;
      job_head_d = !job_head_q;
    end

    if (release_take) begin
      state_d[postcorr_accumulator_release_buffer] = BUFFER_ACCUMULATE;
    end

    for (int slot = 0; slot < HANDOVERS; slot++) begin
      if (handover[slot].valid) begin
        state_d[handover[slot].buffer] = BUFFER_CORRELATE;
        job_pending_d[handover[slot].buffer] = 1'b1;
        job_tag_d[handover[slot].buffer] = handover[slot].tag;
        job_clear_only_d[handover[slot].buffer] = handover[slot].clear_only;
        if (!job_pending_d[!handover[slot].buffer]) begin
          job_head_d = handover[slot].buffer;
        end
      end
    end
  end

  // Drop reports
  // Two drops in one cycle need a capture of a single chip, so one holding register is enough.
  always_comb begin
    dropped_d      = '0;
    dropped_hold_d = '0;
    if (dropped_hold_q.valid) begin
      dropped_d = dropped_hold_q;
      dropped_hold_d = drop[0].valid ? drop[0] : drop[1];
    end else if (drop[0].valid) begin
      dropped_d = drop[0];
      dropped_hold_d = drop[1];
    end else begin
      dropped_d = drop[1];
    end
  end

  // State registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= {BUFFERS{BUFFER_ACCUMULATE}};
      wrap_enable_q    <= '0;
      wrap_pair_q      <= '0;
      open_q           <= 1'b0;
      accepted_q       <= 1'b0;
      tag_q            <= '0;
      buffer_q         <= 1'b0;
      abort_pending_q  <= '0;
      job_pending_q    <= '0;
      job_tag_q        <= '0;
      job_clear_only_q <= '0;
      job_head_q       <= 1'b0;
      dropped_q        <= '0;
      dropped_hold_q   <= '0;
    end else begin
      state_q          <= state_d;
      wrap_enable_q    <= wrap_enable_d;
      wrap_pair_q      <= wrap_pair_d;
      open_q           <= open_d;
      accepted_q       <= accepted_d;
      tag_q            <= tag_d;
      buffer_q         <= buffer_d;
      abort_pending_q  <= abort_pending_d;
      job_pending_q    <= job_pending_d;
      job_tag_q        <= job_tag_d;
      job_clear_only_q <= job_clear_only_d;
      job_head_q       <= job_head_d;
      dropped_q        <= dropped_d;
      dropped_hold_q   <= dropped_hold_d;
    end
  end

  // Outputs
  for (genvar b = 0; b < BUFFERS; b++) begin : g_state_out
    assign buffer_correlate[b] = (state_q[b] == BUFFER_CORRELATE);
  end

  assign buffer_job_pending                  = job_pending_q;
  assign buffer_clean                        = clean;
  assign buffer_wrap_enable                  = wrap_enable_q;
  assign buffer_wrap_pair                    = wrap_pair_q;

  assign accumulator_postcorr_job_valid      = job_valid;
  assign accumulator_postcorr_job_buffer     = job_head_q;
  assign accumulator_postcorr_job_tag        = job_tag_q[job_head_q];
  assign accumulator_postcorr_job_clear_only = job_clear_only_q[job_head_q];

  assign accumulator_control_clean           = |clean;
  assign accumulator_control_correlating     = |buffer_correlate;
  assign accumulator_control_dropped         = dropped_q;

endmodule
