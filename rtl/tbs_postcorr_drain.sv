// Post-correlator drain of the live correlator's result bank
//
// A scrambled capture's job moves the live correlator's result bank onto the tap stream as one
// code of 64 taps, two on-time and two mid-chip taps a cycle, through a small queue of its own.
// The scrambled capture claims its place in the job order while its job is pending, and from
// then until the bank is released no accumulator job is taken, so jobs leave in the order their
// captures ended. The reads wait until the taps of every correlation job taken before have left
// the tap stream.
module tbs_postcorr_drain
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            livecorr_postcorr_job_pending,
    input  logic                            livecorr_postcorr_job_valid,
    output logic                            postcorr_livecorr_job_ready,
    input  logic      [          TAG_W-1:0] livecorr_postcorr_job_tag,
    output logic                            postcorr_livecorr_read_valid,
    output logic      [LIVE_PAIR_IDX_W-1:0] postcorr_livecorr_read_pair,
    input  tap_t      [                1:0] livecorr_postcorr_read_ontime,
    input  tap_t      [                1:0] livecorr_postcorr_read_midchip,
    output logic                            postcorr_livecorr_release,
    input  logic                            accumulator_postcorr_job_valid,
    output logic                            postcorr_accumulator_job_ready,
    input  logic                            accumulator_postcorr_job_clear_only,
    output logic                            drain_sequencer_job_valid,
    input  logic                            sequencer_drain_job_ready,
    input  logic                            holding_drain_valid,
    output logic                            drain_holding_ready,
    input  tap_pair_t                       holding_drain_taps,
    output logic                            postcorr_compressor_valid,
    input  logic                            compressor_postcorr_ready,
    output tap_pair_t                       postcorr_compressor_taps
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned TAP_PAIR_W = $bits(tap_pair_t);
  localparam int unsigned JOBS_W = 3;
  localparam logic [LIVE_PAIR_IDX_W-1:0] PAIR_LAST = LIVE_PAIR_IDX_W'(LIVE_PAIRS - 1);

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_WAIT,
    DRAIN_READ,
    DRAIN_RELEASE
  } drain_state_e;

  drain_state_e                       state_q;
  logic                               active_q;
  logic         [          TAG_W-1:0] tag_q;
  logic         [         JOBS_W-1:0] jobs_ahead_q;
  logic                               job_take;
  logic                               live_waiting;
  logic                               claim_q;
  logic                               claimed;
  logic                               periodic_take;
  logic                               periodic_done;
  logic                               issue;
  logic         [LIVE_PAIR_IDX_W-1:0] pair_q;
  logic                               read_valid_q;
  logic         [LIVE_PAIR_IDX_W-1:0] read_pair_q;
  logic                               data_valid_q;
  logic         [LIVE_PAIR_IDX_W-1:0] data_pair_q;
  logic                               release_q;
  tap_pair_t                          push_taps;
  // Reads are paced by the count, so the queue always has room; the checker watches this
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               queue_valid;
  tap_pair_t                          queue_taps;
  logic         [  QUEUE_COUNT_W-1:0] queue_count;

  // Out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Job order
  // Pending rises a cycle after the scrambled capture's last chip. By then every accumulator job
  // of an earlier capture is on offer, or queued behind the one on offer and offered in the cycle
  // after its take, and the next capture's job is at least seven cycles away. We let those jobs
  // go first and claim the order in the first cycle with no accumulator offer. A dropped capture
  // lowers pending without a job, and its claim lapses with it.
  assign live_waiting = livecorr_postcorr_job_pending || livecorr_postcorr_job_valid;
  assign claimed = claim_q && live_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_q <= 1'b0;
    end else begin
      claim_q <= live_waiting && !job_take && (claim_q || !accumulator_postcorr_job_valid);
    end
  end

  assign postcorr_livecorr_job_ready = active_q && (state_q == DRAIN_IDLE)
      && (claimed || !accumulator_postcorr_job_valid);
  assign job_take = livecorr_postcorr_job_valid && postcorr_livecorr_job_ready;

  assign drain_sequencer_job_valid = accumulator_postcorr_job_valid && (state_q == DRAIN_IDLE)
      && !claimed;
  assign postcorr_accumulator_job_ready = sequencer_drain_job_ready && (state_q == DRAIN_IDLE)
      && !claimed;

  // Correlation jobs whose taps have not all left
  assign periodic_take = drain_sequencer_job_valid && sequencer_drain_job_ready
      && !accumulator_postcorr_job_clear_only;
  assign periodic_done = holding_drain_valid && drain_holding_ready
      && holding_drain_taps.capture_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_ahead_q <= '0;
    end else if (periodic_take != periodic_done) begin
      jobs_ahead_q <= periodic_take ? jobs_ahead_q + 1'b1 : jobs_ahead_q - 1'b1;
    end
  end

  // Drain sequence
  assign issue = (state_q == DRAIN_READ) && ((queue_count + QUEUE_COUNT_W'(read_valid_q)
      + QUEUE_COUNT_W'(data_valid_q)) < QUEUE_COUNT_W'(QUEUE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DRAIN_IDLE;
    end else begin
      unique case (state_q)
        DRAIN_IDLE: begin
          if (job_take) begin
            state_q <= DRAIN_WAIT;
          end
        end
        DRAIN_WAIT: begin
          if (jobs_ahead_q == '0) begin
            state_q <= DRAIN_READ;
          end
        end
        DRAIN_READ: begin
          if (issue && (pair_q == PAIR_LAST)) begin
            state_q <= DRAIN_RELEASE;
          end
        end
        default: begin
          if (release_q) begin
            state_q <= DRAIN_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (job_take) begin
      tag_q <= livecorr_postcorr_job_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= '0;
    end else if (issue) begin
      pair_q <= pair_q + 1'b1;
    end
  end

  // Read request and data stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_pair_q  <= '0;
      data_valid_q <= 1'b0;
      data_pair_q  <= '0;
      release_q    <= 1'b0;
    end else begin
      read_valid_q <= issue;
      if (issue) begin
        read_pair_q <= pair_q;
      end
      data_valid_q <= read_valid_q;
      if (read_valid_q) begin
        data_pair_q <= read_pair_q;
      end
      release_q <= read_valid_q && (read_pair_q == PAIR_LAST);
    end
  end

  assign postcorr_livecorr_read_valid = read_valid_q;
  assign postcorr_livecorr_read_pair = read_pair_q;
  assign postcorr_livecorr_release = release_q;

  // Tap pair of the bank
  always_comb begin
    push_taps.ontime = livecorr_postcorr_read_ontime;
    push_taps.midchip = livecorr_postcorr_read_midchip;
    push_taps.index = BIN_IDX_W'({data_pair_q, 1'b0});
    push_taps.upper_valid = 1'b1;
    push_taps.code = '0;
    push_taps.code_last = (data_pair_q == PAIR_LAST);
    push_taps.capture_last = (data_pair_q == PAIR_LAST);
    push_taps.floor_applied = 1'b0;
    push_taps.scrambled = 1'b1;
    push_taps.tag = tag_q;
  end

  tbs_fifo #(
      .WIDTH(TAP_PAIR_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_valid_q),
      .push_ready(queue_push_ready),
      .push_data (push_taps),
      .pop_valid (queue_valid),
      .pop_ready (compressor_postcorr_ready),
      .pop_data  (queue_taps),
      .count     (queue_count)
  );

  // Tap stream
  // The drain queue is never refilled while the holding bank offers a pair, so a pair on offer
  // never changes source before it is taken.
  assign postcorr_compressor_valid = queue_valid || holding_drain_valid;
  assign postcorr_compressor_taps = queue_valid ? queue_taps : holding_drain_taps;
  assign drain_holding_ready = compressor_postcorr_ready && !queue_valid;

endmodule
