// Run period and miss-run reports
//
// A period decision carries only the low bits of its run period. We rebuild the full count from
// the numberer's current run period, which is never more than a few periods ahead, and track the
// run of consecutive misses. A run is reported when a decision hits or when a loss ends the
// decisions, and RUN_PERIOD and MISS_RUN_START latch their high words on a low-word read.
module tbs_control_missrun
  import tbs_pkg::*;
  import tbs_control_pkg::*;
#(
    // Cycles from a loss to the last decision it ends, with margin
    parameter int unsigned LOSS_DELAY = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        acquisition_missrun_valid,
    input  logic                        acquisition_missrun_miss,
    input  logic [RUN_PERIOD_LOW_W-1:0] acquisition_missrun_period_low,
    input  logic [    RUN_PERIOD_W-1:0] resampler_control_run_period,
    input  logic                        sequencer_missrun_run_start,
    input  logic                        sequencer_missrun_loss,
    input  logic                        regs_missrun_read_valid,
    input  logic [     AXIL_ADDR_W-1:2] regs_missrun_read_addr,
    output logic [                31:0] missrun_regs_run_period_lo,
    output logic [                31:0] missrun_regs_run_period_hi,
    output logic [                31:0] missrun_regs_start_lo,
    output logic [                31:0] missrun_regs_start_hi,
    output logic [                31:0] missrun_regs_length,
    output logic                        missrun_regs_report
);

  localparam int unsigned HIGH_W = RUN_PERIOD_W - 32;
  localparam logic [MISS_LENGTH_W-1:0] LENGTH_MAX = '1;

  logic [RUN_PERIOD_W-1:0] run_period_q;
  logic [RUN_PERIOD_W-1:0] decided_period_q;
  logic decided_valid_q;
  logic decided_miss_q;
  logic [RUN_PERIOD_LOW_W-1:0] behind;
  logic [LOSS_DELAY-1:0] loss_q;

  logic in_run_q;
  logic [RUN_PERIOD_W-1:0] run_first_q;
  logic [MISS_LENGTH_W-1:0] run_length_q;
  logic [RUN_PERIOD_W-1:0] report_first_q;
  logic [MISS_LENGTH_W-1:0] report_length_q;
  logic [MISS_COUNT_W-1:0] report_count_q;
  logic report_q;
  logic [HIGH_W-1:0] run_period_hi_q;
  logic [HIGH_W-1:0] start_hi_q;

  logic in_run_next;
  logic [RUN_PERIOD_W-1:0] run_first_next;
  logic [MISS_LENGTH_W-1:0] run_length_next;
  logic report;
  logic [AXIL_ADDR_W-1:0] read_word_addr;

  // Full run period of each decision
  // The decided period is at most 255 periods behind the numberer's, so the distance is the
  // difference of the low bits modulo 256.
  assign behind = run_period_q[RUN_PERIOD_LOW_W-1:0] - acquisition_missrun_period_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_period_q <= '0;
      decided_period_q <= '0;
      decided_valid_q <= 1'b0;
      decided_miss_q <= 1'b0;
      loss_q <= '0;
    end else begin
      run_period_q <= resampler_control_run_period;
      decided_valid_q <= acquisition_missrun_valid;
      if (acquisition_missrun_valid) begin
        decided_period_q <= run_period_q - RUN_PERIOD_W'(behind);
        decided_miss_q   <= acquisition_missrun_miss;
      end
      loss_q <= {loss_q[LOSS_DELAY-2:0], sequencer_missrun_loss};
    end
  end

  // Runs of misses
  // A decision in the cycle of the delayed loss still joins the run before the loss reports it.
  always_comb begin
    in_run_next = in_run_q;
    run_first_next = run_first_q;
    run_length_next = run_length_q;
    report = 1'b0;
    if (decided_valid_q && decided_miss_q) begin
      in_run_next = 1'b1;
      if (!in_run_q) begin
        run_first_next  = decided_period_q;
        run_length_next = MISS_LENGTH_W'(1);
      end else if (run_length_q != LENGTH_MAX) begin
        run_length_next = run_length_q + 1'b1;
      end
    end
    if (decided_valid_q && !decided_miss_q && in_run_q) begin
      report = 1'b1;
      in_run_next = 1'b0;
    end
    if (loss_q[LOSS_DELAY-1] && in_run_next) begin
      report = 1'b1;
      in_run_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run_q <= 1'b0;
      run_first_q <= '0;
      run_length_q <= '0;
      report_first_q <= '0;
      report_length_q <= '0;
      report_count_q <= '0;
      report_q <= 1'b0;
    end else begin
      in_run_q <= in_run_next && !sequencer_missrun_run_start;
      run_first_q <= run_first_next;
      run_length_q <= run_length_next;
      report_q <= report && !sequencer_missrun_run_start;
      if (report && !sequencer_missrun_run_start) begin
        report_first_q  <= run_first_next;
        report_length_q <= run_length_next;
      end
      if (sequencer_missrun_run_start) begin
        report_count_q <= '0;
      end else if (report) begin
        report_count_q <= report_count_q + 1'b1;
      end
    end
  end

  // High words latched by a low-word read
  assign read_word_addr = {regs_missrun_read_addr, 2'b00};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_period_hi_q <= '0;
      start_hi_q <= '0;
    end else begin
      if (regs_missrun_read_valid && read_word_addr == ADDR_RUN_PERIOD_LO) begin
        run_period_hi_q <= run_period_q[RUN_PERIOD_W-1:32];
      end
      if (regs_missrun_read_valid && read_word_addr == ADDR_MISS_RUN_START_LO) begin
        start_hi_q <= report_first_q[RUN_PERIOD_W-1:32];
      end
    end
  end

  assign missrun_regs_run_period_lo = run_period_q[31:0];
  assign missrun_regs_run_period_hi = 32'(run_period_hi_q);
  assign missrun_regs_start_lo = report_first_q[31:0];
  assign missrun_regs_start_hi = 32'(start_hi_q);
  assign missrun_regs_length = {report_count_q, report_length_q};
  assign missrun_regs_report = report_q;

endmodule
