// Formal harness of the accumulator at four pairs a bank
//
// Chips, aborts, code lengths and the post-correlator's choices are free inputs. The bound
// property module keeps the post-correlator to its side of the protocol.
module tbs_accumulator_ownership_formal
  import tbs_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input capture_cfg_t  [  CONTEXTS-1:0] control_ctx_cfg,
    input capture_mark_t                  control_accumulator_abort,
    input chip_t         [           1:0] resampler_accumulator_chip,
    input logic          [           1:0] resampler_accumulator_valid,
    input logic                           postcorr_accumulator_job_ready,
    input logic                           postcorr_accumulator_read_valid,
    input logic                           postcorr_accumulator_read_buffer,
    input logic          [PAIR_IDX_W-1:0] postcorr_accumulator_read_pair,
    input logic                           postcorr_accumulator_read_clear,
    input logic                           postcorr_accumulator_release_valid,
    input logic                           postcorr_accumulator_release_buffer
);

  localparam int unsigned PAIRS = 4;

  logic                      accumulator_control_ready;
  logic                      accumulator_control_clean;
  logic                      accumulator_control_correlating;
  capture_mark_t             accumulator_control_dropped;
  logic                      accumulator_postcorr_job_valid;
  logic                      accumulator_postcorr_job_buffer;
  logic          [TAG_W-1:0] accumulator_postcorr_job_tag;
  logic                      accumulator_postcorr_job_clear_only;
  logic                      accumulator_postcorr_read_valid;
  bin_t          [      1:0] accumulator_postcorr_read_ontime;
  bin_t          [      1:0] accumulator_postcorr_read_midchip;

  // Reset in the first cycle, free afterwards
  logic                      started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  tbs_accumulator #(
      .PAIRS    (PAIRS),
      .ROW_WORDS(PAIRS)
  ) u_accumulator (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .control_ctx_cfg                    (control_ctx_cfg),
      .control_accumulator_abort          (control_accumulator_abort),
      .accumulator_control_ready          (accumulator_control_ready),
      .accumulator_control_clean          (accumulator_control_clean),
      .accumulator_control_correlating    (accumulator_control_correlating),
      .accumulator_control_dropped        (accumulator_control_dropped),
      .resampler_accumulator_chip         (resampler_accumulator_chip),
      .resampler_accumulator_valid        (resampler_accumulator_valid),
      .accumulator_postcorr_job_valid     (accumulator_postcorr_job_valid),
      .postcorr_accumulator_job_ready     (postcorr_accumulator_job_ready),
      .accumulator_postcorr_job_buffer    (accumulator_postcorr_job_buffer),
      .accumulator_postcorr_job_tag       (accumulator_postcorr_job_tag),
      .accumulator_postcorr_job_clear_only(accumulator_postcorr_job_clear_only),
      .postcorr_accumulator_read_valid    (postcorr_accumulator_read_valid),
      .postcorr_accumulator_read_buffer   (postcorr_accumulator_read_buffer),
      .postcorr_accumulator_read_pair     (postcorr_accumulator_read_pair),
      .postcorr_accumulator_read_clear    (postcorr_accumulator_read_clear),
      .accumulator_postcorr_read_valid    (accumulator_postcorr_read_valid),
      .accumulator_postcorr_read_ontime   (accumulator_postcorr_read_ontime),
      .accumulator_postcorr_read_midchip  (accumulator_postcorr_read_midchip),
      .postcorr_accumulator_release_valid (postcorr_accumulator_release_valid),
      .postcorr_accumulator_release_buffer(postcorr_accumulator_release_buffer)
  );

endmodule
