// Live correlator of scrambled captures
//
// The front moves a code line of keystream chips along with the chips of each scrambled capture,
// and 64 lanes sum taps D0 to D0 + 63 as the chips arrive, two a cycle, through a registered
// fan-out of eight groups. At a capture end every lane moves its sums into the result bank in one
// cycle, and the post-correlator drains the bank pair by pair through a job. A capture that ends
// while the bank is full is dropped, and one without a context is discarded. The job is announced
// as pending from the cycle after the capture's last chip, so that the post-correlator can order
// it against the accumulator's jobs long before the bank is written. A capture cut off without
// its end is abandoned when the next capture starts, and leaves no trace.
module tbs_livecorr
  import tbs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Chips and capture starts
    input chip_t            [1:0] resampler_accumulator_chip,
    input logic             [1:0] resampler_accumulator_valid,
    input logic             [1:0] resampler_livecorr_valid,
    input scrambled_start_t       resampler_livecorr_start,

    // Keystream. The count is only checked: the code line never asks for more chips than the
    // keystream holds, which the checker asserts
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [                   2:0] keystream_livecorr_count,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [KS_CHIPS_PER_CYCLE-1:0] keystream_livecorr_chips,
    output logic [                   2:0] livecorr_keystream_take,
    output logic                          livecorr_keystream_start,
    output logic [          KS_POS_W-1:0] livecorr_keystream_position,
    output logic                          livecorr_keystream_epoch,

    // Post-correlator
    output logic                       livecorr_postcorr_job_pending,
    output logic                       livecorr_postcorr_job_valid,
    input  logic                       postcorr_livecorr_job_ready,
    output logic [          TAG_W-1:0] livecorr_postcorr_job_tag,
    input  logic                       postcorr_livecorr_read_valid,
    input  logic [LIVE_PAIR_IDX_W-1:0] postcorr_livecorr_read_pair,
    output logic                       livecorr_postcorr_read_valid,
    output tap_t [                1:0] livecorr_postcorr_read_ontime,
    output tap_t [                1:0] livecorr_postcorr_read_midchip,
    input  logic                       postcorr_livecorr_release,

    // Control
    output capture_mark_t livecorr_control_dropped
);

  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_LANES = LIVE_LANES / GROUPS;

  // Front
  chip_sample_t [      1:0]                 chip_ontime_s3;
  chip_sample_t [      1:0]                 chip_midchip_s3;
  logic         [      1:0]                 chip_valid_s3;
  logic         [      1:0]                 chip_start_s3;
  logic         [      1:0]                 chip_end_s3;
  logic         [TAG_W-1:0]                 end_tag_s3;
  logic                                     end_no_context_s3;
  code_chip_e   [      1:0][LIVE_LANES-1:0] view_s3;

  tbs_livecorr_front u_front (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .resampler_accumulator_chip (resampler_accumulator_chip),
      .resampler_accumulator_valid(resampler_accumulator_valid),
      .resampler_livecorr_valid   (resampler_livecorr_valid),
      .resampler_livecorr_start   (resampler_livecorr_start),
      .keystream_livecorr_chips   (keystream_livecorr_chips),
      .livecorr_keystream_take    (livecorr_keystream_take),
      .livecorr_keystream_start   (livecorr_keystream_start),
      .livecorr_keystream_position(livecorr_keystream_position),
      .livecorr_keystream_epoch   (livecorr_keystream_epoch),
      .chip_ontime_s3             (chip_ontime_s3),
      .chip_midchip_s3            (chip_midchip_s3),
      .chip_valid_s3              (chip_valid_s3),
      .chip_start_s3              (chip_start_s3),
      .chip_end_s3                (chip_end_s3),
      .end_tag_s3                 (end_tag_s3),
      .end_no_context_s3          (end_no_context_s3),
      .view_s3                    (view_s3)
  );

  // Result bank ownership: taken at the capture end, free again at the release
  logic                      capture_end_s3;
  logic                      bank_write_s3;
  logic                      bank_full_q;
  logic                      bank_write_s4;
  logic                      bank_write_s5;
  logic          [TAG_W-1:0] bank_tag_s4;
  logic          [TAG_W-1:0] bank_tag_s5;
  logic                      job_valid_q;
  logic          [TAG_W-1:0] job_tag_q;
  capture_mark_t             dropped_q;
  logic                      bank_drop_s3;
  logic                      kept_end;
  logic                      pending_q;

  assign capture_end_s3 = |chip_end_s3;
  assign bank_write_s3  = capture_end_s3 && !end_no_context_s3 && !bank_full_q;
  assign bank_drop_s3   = capture_end_s3 && !end_no_context_s3 && bank_full_q;

  // Job pending
  // Set straight from the chip port by a last chip with a context, and cleared when the job rises
  // or the capture is dropped. The post-correlator orders the job from this rise, six cycles
  // before the job itself.
  always_comb begin
    kept_end = 1'b0;
    for (int c = 0; c < 2; c++) begin
      if (resampler_livecorr_valid[c] && resampler_accumulator_chip[c].capture_end
          && !resampler_accumulator_chip[c].no_context) begin
        kept_end = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (kept_end) begin
      pending_q <= 1'b1;
    end else if (bank_write_s5 || bank_drop_s3) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_full_q   <= 1'b0;
      bank_write_s4 <= 1'b0;
      bank_write_s5 <= 1'b0;
      job_valid_q   <= 1'b0;
      bank_tag_s4   <= '0;
      bank_tag_s5   <= '0;
      job_tag_q     <= '0;
      dropped_q     <= '0;
    end else begin
      if (bank_write_s3) begin
        bank_full_q <= 1'b1;
      end else if (postcorr_livecorr_release) begin
        bank_full_q <= 1'b0;
      end
      bank_write_s4 <= bank_write_s3;
      bank_write_s5 <= bank_write_s4;

      // The job rises in the cycle after the lanes have written the bank
      if (bank_write_s5) begin
        job_valid_q <= 1'b1;
      end else if (postcorr_livecorr_job_ready) begin
        job_valid_q <= 1'b0;
      end

      dropped_q.valid <= bank_drop_s3;
      if (capture_end_s3) begin
        dropped_q.tag <= end_tag_s3;
      end

      if (bank_write_s3) begin
        bank_tag_s4 <= end_tag_s3;
      end
      if (bank_write_s4) begin
        bank_tag_s5 <= bank_tag_s4;
      end
      if (bank_write_s5) begin
        job_tag_q <= bank_tag_s5;
      end
    end
  end

  assign livecorr_postcorr_job_pending = pending_q;
  assign livecorr_postcorr_job_valid = job_valid_q;
  assign livecorr_postcorr_job_tag = job_tag_q;
  assign livecorr_control_dropped = dropped_q;

  // Fan-out: one registered copy of the chips, flags and views per group of lanes
  chip_sample_t [    GROUPS-1:0][1:0]                  group_ontime_s4;
  chip_sample_t [    GROUPS-1:0][1:0]                  group_midchip_s4;
  logic         [    GROUPS-1:0][1:0]                  group_valid_s4;
  logic         [    GROUPS-1:0][1:0]                  group_start_s4;
  logic         [    GROUPS-1:0][1:0]                  group_end_s4;
  logic         [    GROUPS-1:0]                       group_write_s4;
  code_chip_e   [    GROUPS-1:0][1:0][GROUP_LANES-1:0] group_view_s4;

  tap_t         [LIVE_LANES-1:0]                       bank_ontime;
  tap_t         [LIVE_LANES-1:0]                       bank_midchip;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_valid_s4[g] <= '0;
        group_start_s4[g] <= '0;
        group_end_s4[g]   <= '0;
        group_write_s4[g] <= 1'b0;
      end else begin
        group_valid_s4[g] <= chip_valid_s3;
        group_start_s4[g] <= chip_start_s3;
        group_end_s4[g]   <= chip_end_s3;
        group_write_s4[g] <= bank_write_s3;
      end
    end

    always_ff @(posedge clk) begin
      if (|chip_valid_s3) begin
        group_ontime_s4[g]  <= chip_ontime_s3;
        group_midchip_s4[g] <= chip_midchip_s3;
        for (int c = 0; c < 2; c++) begin
          group_view_s4[g][c] <= view_s3[c][g*GROUP_LANES+:GROUP_LANES];
        end
      end
    end

    for (genvar l = 0; l < GROUP_LANES; l++) begin : g_lane
      localparam int unsigned LANE = g * GROUP_LANES + l;

      tbs_livecorr_lane u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .chip_ontime (group_ontime_s4[g]),
          .chip_midchip(group_midchip_s4[g]),
          .chip_valid  (group_valid_s4[g]),
          .chip_start  (group_start_s4[g]),
          .chip_end    (group_end_s4[g]),
          .chip_code   ({group_view_s4[g][1][l], group_view_s4[g][0][l]}),
          .bank_write  (group_write_s4[g]),
          .bank_ontime (bank_ontime[LANE]),
          .bank_midchip(bank_midchip[LANE])
      );
    end
  end

  // Read port: taps 2p and 2p + 1, one cycle after the request
  logic read_valid_q;
  tap_t [1:0] read_ontime_q;
  tap_t [1:0] read_midchip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= postcorr_livecorr_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (postcorr_livecorr_read_valid) begin
      for (int t = 0; t < 2; t++) begin
        read_ontime_q[t]  <= bank_ontime[2*postcorr_livecorr_read_pair+t];
        read_midchip_q[t] <= bank_midchip[2*postcorr_livecorr_read_pair+t];
      end
    end
  end

  assign livecorr_postcorr_read_valid   = read_valid_q;
  assign livecorr_postcorr_read_ontime  = read_ontime_q;
  assign livecorr_postcorr_read_midchip = read_midchip_q;

endmodule
