// Synchronous accumulator with two buffers and buffer ownership
//
// Chips are registered in s0, where the ownership logic decides which capture and buffer each
// belongs to, and then run through the read-modify-write pipelines into four banks per buffer
// (on-time and mid-chip, even and odd bins) or into the wrap register for bin N-1 of an odd N.
// The post-correlator reads a buffer it owns and may ask for each pair to be zeroed behind the
// read.
module tbs_accumulator
  import tbs_pkg::*;
#(
    parameter int unsigned PAIRS = 512,
    parameter int unsigned ROW_WORDS = 128,
    localparam int unsigned WORD_W = (PAIRS > 1) ? $clog2(PAIRS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Control
    input  capture_cfg_t  [CONTEXTS-1:0] control_ctx_cfg,
    input  capture_mark_t                control_accumulator_abort,
    output logic                         accumulator_control_ready,
    output logic                         accumulator_control_clean,
    output logic                         accumulator_control_correlating,
    output capture_mark_t                accumulator_control_dropped,

    // Chips
    input chip_t [1:0] resampler_accumulator_chip,
    input logic  [1:0] resampler_accumulator_valid,

    // Post-correlator
    output logic                  accumulator_postcorr_job_valid,
    input  logic                  postcorr_accumulator_job_ready,
    output logic                  accumulator_postcorr_job_buffer,
    output logic [     TAG_W-1:0] accumulator_postcorr_job_tag,
    output logic                  accumulator_postcorr_job_clear_only,
    input  logic                  postcorr_accumulator_read_valid,
    input  logic                  postcorr_accumulator_read_buffer,
    input  logic [PAIR_IDX_W-1:0] postcorr_accumulator_read_pair,
    input  logic                  postcorr_accumulator_read_clear,
    output logic                  accumulator_postcorr_read_valid,
    output bin_t [           1:0] accumulator_postcorr_read_ontime,
    output bin_t [           1:0] accumulator_postcorr_read_midchip,
    input  logic                  postcorr_accumulator_release_valid,
    input  logic                  postcorr_accumulator_release_buffer
);

  localparam int unsigned LANE_EVEN = 0;
  localparam int unsigned LANE_ODD = 1;

  // Input stage
  chip_t         [1:0]                 chip_s0;
  logic          [1:0]                 chip_valid_s0;
  logic          [1:0]                 chip_wrap_s0;
  logic          [1:0][CODE_LEN_W-1:0] chip_code_length_s0;
  capture_mark_t                       abort_s0;

  for (genvar c = 0; c < 2; c++) begin : g_input

    logic [CODE_LEN_W-1:0] code_length;
    logic                  wrap;

    assign code_length = control_ctx_cfg[resampler_accumulator_chip[c].tag].code_length;
    assign wrap = code_length[0]
        && ((CODE_LEN_W'(resampler_accumulator_chip[c].bin) + CODE_LEN_W'(1)) == code_length);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chip_valid_s0[c] <= 1'b0;
      end else begin
        chip_valid_s0[c] <= resampler_accumulator_valid[c];
      end
    end

    always_ff @(posedge clk) begin
      if (resampler_accumulator_valid[c]) begin
        chip_s0[c]             <= resampler_accumulator_chip[c];
        chip_wrap_s0[c]        <= wrap;
        chip_code_length_s0[c] <= code_length;
      end
    end

  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_s0 <= '0;
    end else begin
      abort_s0 <= control_accumulator_abort;
    end
  end

  // Reset-time clear of every word of both buffers
  logic              clear_done_q;
  logic [WORD_W-1:0] clear_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_done_q <= 1'b0;
      clear_word_q <= '0;
    end else if (!clear_done_q) begin
      clear_word_q <= clear_word_q + WORD_W'(1);
      if (clear_word_q == WORD_W'(PAIRS - 1)) begin
        clear_done_q <= 1'b1;
      end
    end
  end

  assign accumulator_control_ready = clear_done_q;

  // Read port, s1 addresses the banks
  logic              read_valid_s1;
  logic              read_buffer_s1;
  logic [WORD_W-1:0] read_pair_s1;
  logic              read_clear_s1;
  logic              read_wrap_hit_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= postcorr_accumulator_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (postcorr_accumulator_read_valid) begin
      read_buffer_s1 <= postcorr_accumulator_read_buffer;
      read_pair_s1   <= postcorr_accumulator_read_pair[WORD_W-1:0];
      read_clear_s1  <= postcorr_accumulator_read_clear;
    end
  end

  // Ownership
  logic [        1:0]             chip_accept_s0;
  logic [        1:0]             chip_buffer_s0;
  logic [BUFFERS-1:0]             read_clear_inflight;
  // Buffer state is only read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUFFERS-1:0]             buffer_correlate;
  logic [BUFFERS-1:0]             buffer_job_pending;
  logic [BUFFERS-1:0]             buffer_clean;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BUFFERS-1:0]             buffer_wrap_enable;
  logic [BUFFERS-1:0][WORD_W-1:0] buffer_wrap_pair;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_clear_inflight
    assign read_clear_inflight[b] = read_valid_s1 && read_clear_s1 && (read_buffer_s1 == 1'(b));
  end

  tbs_accumulator_ownership #(
      .PAIRS(PAIRS)
  ) u_ownership (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .chip_s0                            (chip_s0),
      .chip_valid_s0                      (chip_valid_s0),
      .chip_code_length_s0                (chip_code_length_s0),
      .abort_s0                           (abort_s0),
      .chip_accept_s0                     (chip_accept_s0),
      .chip_buffer_s0                     (chip_buffer_s0),
      .clear_done                         (clear_done_q),
      .buffer_correlate                   (buffer_correlate),
      .buffer_job_pending                 (buffer_job_pending),
      .buffer_clean                       (buffer_clean),
      .buffer_wrap_enable                 (buffer_wrap_enable),
      .buffer_wrap_pair                   (buffer_wrap_pair),
      .accumulator_postcorr_job_valid     (accumulator_postcorr_job_valid),
      .postcorr_accumulator_job_ready     (postcorr_accumulator_job_ready),
      .accumulator_postcorr_job_buffer    (accumulator_postcorr_job_buffer),
      .accumulator_postcorr_job_tag       (accumulator_postcorr_job_tag),
      .accumulator_postcorr_job_clear_only(accumulator_postcorr_job_clear_only),
      .postcorr_accumulator_release_valid (postcorr_accumulator_release_valid),
      .postcorr_accumulator_release_buffer(postcorr_accumulator_release_buffer),
      .accumulator_control_clean          (accumulator_control_clean),
      .accumulator_control_correlating    (accumulator_control_correlating),
      .accumulator_control_dropped        (accumulator_control_dropped)
  );

  assign read_wrap_hit_s1 = buffer_wrap_enable[read_buffer_s1]
      && (read_pair_s1 == buffer_wrap_pair[read_buffer_s1]);

  // Read-modify-write pipelines
  logic [        1:0]             rmw_bank_read_valid_s0;
  logic [        1:0]             rmw_bank_read_buffer_s0;
  logic [        1:0][WORD_W-1:0] rmw_bank_read_word_s0;
  // The lanes' reads of s1 are only read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        1:0]             rmw_bank_read_valid;
  logic [        1:0]             rmw_bank_read_buffer;
  logic [        1:0][WORD_W-1:0] rmw_bank_read_word;
  /* verilator lint_on UNUSEDSIGNAL */
  bin_t [BUFFERS-1:0][       1:0] bank_read_ontime;
  bin_t [BUFFERS-1:0][       1:0] bank_read_midchip;
  logic [        1:0]             rmw_bank_write_valid;
  logic [        1:0]             rmw_bank_write_buffer;
  logic [        1:0][WORD_W-1:0] rmw_bank_write_word;
  bin_t [        1:0]             rmw_bank_write_ontime;
  bin_t [        1:0]             rmw_bank_write_midchip;
  logic                           rmw_wrap_valid;
  logic                           rmw_wrap_buffer;
  bin_t                           rmw_wrap_add_ontime;
  bin_t                           rmw_wrap_add_midchip;

  tbs_accumulator_rmw #(
      .PAIRS(PAIRS)
  ) u_rmw (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .chip_s0                (chip_s0),
      .chip_valid_s0          (chip_valid_s0),
      .chip_wrap_s0           (chip_wrap_s0),
      .chip_accept_s0         (chip_accept_s0),
      .chip_buffer_s0         (chip_buffer_s0),
      .rmw_bank_read_valid_s0 (rmw_bank_read_valid_s0),
      .rmw_bank_read_buffer_s0(rmw_bank_read_buffer_s0),
      .rmw_bank_read_word_s0  (rmw_bank_read_word_s0),
      .rmw_bank_read_valid    (rmw_bank_read_valid),
      .rmw_bank_read_buffer   (rmw_bank_read_buffer),
      .rmw_bank_read_word     (rmw_bank_read_word),
      .bank_rmw_read_ontime   (bank_read_ontime),
      .bank_rmw_read_midchip  (bank_read_midchip),
      .rmw_bank_write_valid   (rmw_bank_write_valid),
      .rmw_bank_write_buffer  (rmw_bank_write_buffer),
      .rmw_bank_write_word    (rmw_bank_write_word),
      .rmw_bank_write_ontime  (rmw_bank_write_ontime),
      .rmw_bank_write_midchip (rmw_bank_write_midchip),
      .rmw_wrap_valid         (rmw_wrap_valid),
      .rmw_wrap_buffer        (rmw_wrap_buffer),
      .rmw_wrap_add_ontime    (rmw_wrap_add_ontime),
      .rmw_wrap_add_midchip   (rmw_wrap_add_midchip)
  );

  // Banks
  // Write priority is reset clear, then accumulation, then the post-correlator's clear. Only a
  // broken ownership protocol lets two of them meet on one bank, and the checker flags that.
  // Reads are requested in s0, a cycle ahead, and every bank registers its own copy of the
  // request.
  bin_t [BUFFERS-1:0]                       wrap_ontime_q;
  bin_t [BUFFERS-1:0]                       wrap_midchip_q;
  // The registered read request of every bank is only read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUFFERS-1:0][1:0][1:0]             bank_read_enable_s1;
  logic [BUFFERS-1:0][1:0][1:0][WORD_W-1:0] bank_read_addr_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane

      logic              rmw_write;
      logic              rmw_read_s0;
      logic              read_here_s0;
      logic              write_enable;
      logic [WORD_W-1:0] write_word;
      bin_t              write_ontime;
      bin_t              write_midchip;
      logic              read_enable_s0;
      logic              read_load_s0;
      logic [WORD_W-1:0] read_word_s0;

      assign rmw_write = rmw_bank_write_valid[lane] && (rmw_bank_write_buffer[lane] == 1'(b));
      assign rmw_read_s0 = rmw_bank_read_valid_s0[lane] && (rmw_bank_read_buffer_s0[lane] == 1'(b));
      assign read_here_s0 = postcorr_accumulator_read_valid
          && (postcorr_accumulator_read_buffer == 1'(b));

      always_comb begin
        write_enable  = 1'b1;
        write_word    = read_pair_s1;
        write_ontime  = '0;
        write_midchip = '0;
        if (!clear_done_q) begin
          write_word = clear_word_q;
        end else if (rmw_write) begin
          write_word    = rmw_bank_write_word[lane];
          write_ontime  = rmw_bank_write_ontime[lane];
          write_midchip = rmw_bank_write_midchip[lane];
        end else begin
          write_enable = read_clear_inflight[b];
        end
      end

      // Read request for the banks' registers
      // The post-correlator's request picks the address and any chip in s0 loads it, so the
      // late ownership walk reaches only the read enables. This is safe because an accumulation
      // read never meets a post-correlator read of the same buffer, which the checker and the
      // ownership proof both assert.
      assign read_enable_s0 = rmw_read_s0 || read_here_s0;
      assign read_load_s0 = read_here_s0 || (|chip_valid_s0);
      assign read_word_s0 = read_here_s0 ? postcorr_accumulator_read_pair[WORD_W-1:0]
          : rmw_bank_read_word_s0[lane];

      tbs_accumulator_bank #(
          .WORDS    (PAIRS),
          .ROW_WORDS(ROW_WORDS)
      ) u_ontime (
          .clk              (clk),
          .rst_n            (rst_n),
          .write_enable     (write_enable),
          .write_addr       (write_word),
          .write_data       (write_ontime),
          .read_enable_s0   (read_enable_s0),
          .read_addr_load_s0(read_load_s0),
          .read_addr_s0     (read_word_s0),
          .read_enable_s1   (bank_read_enable_s1[b][lane][0]),
          .read_addr_s1     (bank_read_addr_s1[b][lane][0]),
          .read_data        (bank_read_ontime[b][lane])
      );

      tbs_accumulator_bank #(
          .WORDS    (PAIRS),
          .ROW_WORDS(ROW_WORDS)
      ) u_midchip (
          .clk              (clk),
          .rst_n            (rst_n),
          .write_enable     (write_enable),
          .write_addr       (write_word),
          .write_data       (write_midchip),
          .read_enable_s0   (read_enable_s0),
          .read_addr_load_s0(read_load_s0),
          .read_addr_s0     (read_word_s0),
          .read_enable_s1   (bank_read_enable_s1[b][lane][1]),
          .read_addr_s1     (bank_read_addr_s1[b][lane][1]),
          .read_data        (bank_read_midchip[b][lane])
      );

    end

    // Wrap register, bin N-1 of an odd N
    logic wrap_add;
    logic wrap_clear;

    assign wrap_add   = rmw_wrap_valid && (rmw_wrap_buffer == 1'(b));
    assign wrap_clear = read_clear_inflight[b] && read_wrap_hit_s1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wrap_ontime_q[b]  <= '0;
        wrap_midchip_q[b] <= '0;
      end else if (wrap_add) begin
        wrap_ontime_q[b].i  <= wrap_ontime_q[b].i + rmw_wrap_add_ontime.i;
        wrap_ontime_q[b].q  <= wrap_ontime_q[b].q + rmw_wrap_add_ontime.q;
        wrap_midchip_q[b].i <= wrap_midchip_q[b].i + rmw_wrap_add_midchip.i;
        wrap_midchip_q[b].q <= wrap_midchip_q[b].q + rmw_wrap_add_midchip.q;
      end else if (wrap_clear) begin
        wrap_ontime_q[b]  <= '0;
        wrap_midchip_q[b] <= '0;
      end
    end

  end

  // Read port, s2 has the RAM words
  logic read_valid_s2;
  logic read_buffer_s2;
  logic read_wrap_hit_s2;
  bin_t read_wrap_ontime_s2;
  bin_t read_wrap_midchip_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s2 <= 1'b0;
    end else begin
      read_valid_s2 <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      read_buffer_s2       <= read_buffer_s1;
      read_wrap_hit_s2     <= read_wrap_hit_s1;
      read_wrap_ontime_s2  <= wrap_ontime_q[read_buffer_s1];
      read_wrap_midchip_s2 <= wrap_midchip_q[read_buffer_s1];
    end
  end

  // Read port, output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_postcorr_read_valid <= 1'b0;
    end else begin
      accumulator_postcorr_read_valid <= read_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s2) begin
      if (read_wrap_hit_s2) begin
        accumulator_postcorr_read_ontime[0]  <= read_wrap_ontime_s2;
        accumulator_postcorr_read_midchip[0] <= read_wrap_midchip_s2;
        accumulator_postcorr_read_ontime[1]  <= '0;
        accumulator_postcorr_read_midchip[1] <= '0;
      end else begin
        accumulator_postcorr_read_ontime[0]  <= bank_read_ontime[read_buffer_s2][LANE_EVEN];
        accumulator_postcorr_read_midchip[0] <= bank_read_midchip[read_buffer_s2][LANE_EVEN];
        accumulator_postcorr_read_ontime[1]  <= bank_read_ontime[read_buffer_s2][LANE_ODD];
        accumulator_postcorr_read_midchip[1] <= bank_read_midchip[read_buffer_s2][LANE_ODD];
      end
    end
  end

endmodule
