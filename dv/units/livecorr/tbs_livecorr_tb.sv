// Harness around tbs_livecorr that packs the ports into a few vectors for the testbench
module tbs_livecorr_tb
  import tbs_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [         2*$bits(chip_t)+3:0] chips,
    input  logic [$bits(scrambled_start_t)-1:0] start,
    input  logic [                         6:0] keystream,
    input  logic [                         7:0] requests,
    output logic [                        13:0] status,
    output logic [                  KS_POS_W:0] keystream_name,
    output logic [          2*$bits(tap_t)-1:0] data_ontime,
    output logic [          2*$bits(tap_t)-1:0] data_midchip
);

  chip_t            [                1:0] chip;
  logic             [                1:0] chip_valid;
  logic             [                1:0] periodic_valid;
  scrambled_start_t                       capture_start;
  logic             [                2:0] keystream_count;
  logic             [                3:0] keystream_chips;
  logic             [                2:0] keystream_take;
  logic                                   keystream_start;
  logic             [       KS_POS_W-1:0] keystream_position;
  logic                                   keystream_epoch;
  logic                                   job_pending;
  logic                                   job_valid;
  logic                                   job_ready;
  logic             [          TAG_W-1:0] job_tag;
  logic                                   read_valid;
  logic             [LIVE_PAIR_IDX_W-1:0] read_pair;
  logic                                   data_valid;
  tap_t             [                1:0] ontime;
  tap_t             [                1:0] midchip;
  logic                                   release_bank;
  capture_mark_t                          dropped;

  // Stimulus: chips with the accumulator's and our valid bits on top, the keystream count over its
  // chips, then the post-correlator's requests
  assign {periodic_valid, chip_valid, chip} = chips;
  assign capture_start = start;
  assign {keystream_count, keystream_chips} = keystream;
  assign {job_ready, read_valid, read_pair, release_bank} = requests;

  // Responses
  assign status = {
    keystream_take,
    keystream_start,
    job_pending,
    job_valid,
    job_tag,
    data_valid,
    dropped.valid,
    dropped.tag
  };
  assign keystream_name = {keystream_epoch, keystream_position};
  assign data_ontime = ontime;
  assign data_midchip = midchip;

  tbs_livecorr u_livecorr (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .resampler_accumulator_chip    (chip),
      .resampler_accumulator_valid   (periodic_valid),
      .resampler_livecorr_valid      (chip_valid),
      .resampler_livecorr_start      (capture_start),
      .keystream_livecorr_count      (keystream_count),
      .keystream_livecorr_chips      (keystream_chips),
      .livecorr_keystream_take       (keystream_take),
      .livecorr_keystream_start      (keystream_start),
      .livecorr_keystream_position   (keystream_position),
      .livecorr_keystream_epoch      (keystream_epoch),
      .livecorr_postcorr_job_pending (job_pending),
      .livecorr_postcorr_job_valid   (job_valid),
      .postcorr_livecorr_job_ready   (job_ready),
      .livecorr_postcorr_job_tag     (job_tag),
      .postcorr_livecorr_read_valid  (read_valid),
      .postcorr_livecorr_read_pair   (read_pair),
      .livecorr_postcorr_read_valid  (data_valid),
      .livecorr_postcorr_read_ontime (ontime),
      .livecorr_postcorr_read_midchip(midchip),
      .postcorr_livecorr_release     (release_bank),
      .livecorr_control_dropped      (dropped)
  );

endmodule
