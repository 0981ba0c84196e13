// Harness around tbs_accumulator that packs the ports into a few vectors for the testbench
module tbs_accumulator_tb
  import tbs_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [CONTEXTS*CODE_LEN_W-1:0] code_length,
    input  logic [    2*$bits(chip_t)+1:0] chips,
    input  logic [                   18:0] requests,
    output logic [                   13:0] status,
    output logic [     2*$bits(bin_t)-1:0] data_ontime,
    output logic [     2*$bits(bin_t)-1:0] data_midchip
);

  capture_cfg_t  [  CONTEXTS-1:0] ctx_cfg;
  chip_t         [           1:0] chip;
  logic          [           1:0] chip_valid;
  capture_mark_t                  abort;
  capture_mark_t                  dropped;
  logic                           job_ready;
  logic                           read_valid;
  logic                           read_buffer;
  logic          [PAIR_IDX_W-1:0] read_pair;
  logic                           read_clear;
  logic                           release_valid;
  logic                           release_buffer;
  logic                           ready;
  logic                           clean;
  logic                           correlating;
  logic                           job_valid;
  logic                           job_buffer;
  logic          [     TAG_W-1:0] job_tag;
  logic                           job_clear_only;
  logic                           data_valid;
  bin_t          [           1:0] ontime;
  bin_t          [           1:0] midchip;

  always_comb begin
    ctx_cfg = '0;
    for (int tag = 0; tag < CONTEXTS; tag++) begin
      ctx_cfg[tag].code_length = code_length[tag*CODE_LEN_W+:CODE_LEN_W];
    end
  end

  // Stimulus: chips with their valid bits on top, then the request word
  assign {chip_valid, chip} = chips;
  assign {release_buffer, release_valid, read_clear, read_pair, read_buffer, read_valid, job_ready,
          abort.tag, abort.valid} = requests;

  // Responses
  assign status = {
    data_valid,
    job_clear_only,
    job_tag,
    job_buffer,
    job_valid,
    dropped.tag,
    dropped.valid,
    correlating,
    clean,
    ready
  };
  assign data_ontime = ontime;
  assign data_midchip = midchip;

  tbs_accumulator u_accumulator (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .control_ctx_cfg                    (ctx_cfg),
      .control_accumulator_abort          (abort),
      .accumulator_control_ready          (ready),
      .accumulator_control_clean          (clean),
      .accumulator_control_correlating    (correlating),
      .accumulator_control_dropped        (dropped),
      .resampler_accumulator_chip         (chip),
      .resampler_accumulator_valid        (chip_valid),
      .accumulator_postcorr_job_valid     (job_valid),
      .postcorr_accumulator_job_ready     (job_ready),
      .accumulator_postcorr_job_buffer    (job_buffer),
      .accumulator_postcorr_job_tag       (job_tag),
      .accumulator_postcorr_job_clear_only(job_clear_only),
      .postcorr_accumulator_read_valid    (read_valid),
      .postcorr_accumulator_read_buffer   (read_buffer),
      .postcorr_accumulator_read_pair     (read_pair),
      .postcorr_accumulator_read_clear    (read_clear),
      .accumulator_postcorr_read_valid    (data_valid),
      .accumulator_postcorr_read_ontime   (ontime),
      .accumulator_postcorr_read_midchip  (midchip),
      .postcorr_accumulator_release_valid (release_valid),
      .postcorr_accumulator_release_buffer(release_buffer)
  );

endmodule
