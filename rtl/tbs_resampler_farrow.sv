// Cubic Farrow filter of the resampler
//
// The four branch FIRs run once for every input sample. Each valid beat completes the branch
// values of the beat before it, and together with the two beats before that they cover every
// instant of the job that arrives with the beat. Each chip lane then picks its on-time and
// mid-chip branch values by window position and runs them through its own Horner pipelines.
module tbs_resampler_farrow
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    nco_farrow_valid,
    input  chip_sample_t [SAMPLES_PER_CYCLE-1:0]                    nco_farrow_sample,
    input  beat_job_t                                               nco_farrow_job,
    output logic                                                    farrow_numberer_valid,
    output logic                                                    farrow_numberer_valid_copy,
    output beat_info_t                                              farrow_numberer_info,
    output run_starts_t                                             farrow_numberer_run_start,
    output logic         [        BIN_IDX_W-1:0]                    farrow_numberer_start_last_bin,
    output logic         [        BIN_IDX_W-1:0]                    farrow_numberer_start_distance,
    output farrow_chip_t [       CHIP_LANES-1:0]                    farrow_numberer_chip,
    output logic         [       CHIP_LANES-1:0][CLAMP_COUNT_W-1:0] farrow_numberer_clamp,
    output logic                                                    farrow_numberer_next_align,
    output logic         [        BIN_IDX_W-1:0]                    farrow_numberer_next_delta,
    output logic         [       CODE_LEN_W-1:0]                    farrow_numberer_next_delta_wrap
);

  localparam int unsigned RAILS = 2;
  localparam int unsigned KINDS = 2;
  localparam int unsigned ONTIME = 0;
  localparam int unsigned MIDCHIP = 1;
  localparam int unsigned HISTORY = 2 * SAMPLES_PER_CYCLE;
  localparam int unsigned HORNER_STAGES = 6;

  typedef logic signed [CHIP_W-1:0] rail_t;
  typedef logic signed [BRANCHES-1:0][FIR_W-1:0] branches_t;

  // Sample history and FIR window
  chip_sample_t history_q[HISTORY];
  rail_t window[RAILS][FIR_WINDOW];

  // Branch values
  branches_t fir_branch[SAMPLES_PER_CYCLE][RAILS];
  branches_t branch_prev_q[SAMPLES_PER_CYCLE][RAILS];
  branches_t branch_last_q[RAILS];
  branches_t branch_window[2**MIDCHIP_POS_W][RAILS];

  // Job alongside the FIRs
  logic [3:1] job_valid_q;
  beat_job_t job_f1_q;
  beat_job_t job_f2_q;
  beat_job_t job_f3_q;

  // Selection stage
  logic select_valid_q;
  beat_info_t select_info_q;
  logic [CHIP_LANES-1:0] select_lane_q;
  logic signed [TIME_OFFSET_W-1:0] select_offset_q[CHIP_LANES];
  logic [CHIP_LANES-1:0] lane_run_q;
  // One copy of mu per rail, since each feeds a multiplier in the first Horner step
  (* keep *)
  logic [MU_W-1:0] select_mu_q[CHIP_LANES][KINDS][RAILS];
  branches_t select_branch_q[CHIP_LANES][KINDS][RAILS];

  // Horner outputs and the matching delay line
  rail_t horner_value[CHIP_LANES][KINDS][RAILS];
  logic horner_clamp[CHIP_LANES][KINDS][RAILS];
  logic [HORNER_STAGES:1] meta_valid_q;
  beat_info_t meta_info_q[1:HORNER_STAGES];
  logic [CHIP_LANES-1:0] meta_lane_q[1:HORNER_STAGES];
  logic signed [TIME_OFFSET_W-1:0] meta_offset_q[1:HORNER_STAGES][CHIP_LANES];
  // Copies of the last stage's run_start, each for a few of the numberer's muxes, and N - 1
  // of a run-start beat with its distance from the start bin, so that no subtraction sits
  // behind the run start
  (* keep *)
  run_starts_t meta_run_start_q;
  logic [BIN_IDX_W-1:0] meta_last_bin_q;
  logic [BIN_IDX_W-1:0] meta_start_distance_q;
  // A copy of the last stage's valid for the numberer's aligned-distance mux, since the first
  // one fans out to every register of the numberer
  (* keep *)
  logic meta_valid_copy_q;

  // Sample history
  // The history starts at zero after reset, so the first chips of a run see zero samples
  // before the first beat, as the model does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < HISTORY; index++) begin
        history_q[index] <= '0;
      end
    end else if (nco_farrow_valid) begin
      for (int index = 0; index < SAMPLES_PER_CYCLE; index++) begin
        history_q[index] <= history_q[index+SAMPLES_PER_CYCLE];
        history_q[index+SAMPLES_PER_CYCLE] <= nco_farrow_sample[index];
      end
    end
  end

  // FIR window of the beat before the newest, three samples back and four ahead
  always_comb begin
    for (int index = 0; index < FIR_WINDOW; index++) begin
      chip_sample_t source;
      if (index < HISTORY - 1) begin
        source = history_q[index+1];
      end else begin
        source = nco_farrow_sample[index-(HISTORY-1)];
      end
      window[0][index] = source.i;
      window[1][index] = source.q;
    end
  end

  // Branch FIRs
  for (genvar sample = 0; sample < SAMPLES_PER_CYCLE; sample ++) begin : g_sample
    for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
      logic signed [TAPS-1:0][CHIP_W-1:0] taps;

      always_comb begin
        for (int tap = 0; tap < TAPS; tap++) begin
          taps[tap] = window[rail][sample+tap];
        end
      end

      tbs_resampler_fir u_fir (
          .clk              (clk),
          .rst_n            (rst_n),
          .farrow_fir_valid (nco_farrow_valid),
          .farrow_fir_window(taps),
          .fir_farrow_branch(fir_branch[sample][rail])
      );
    end
  end

  // Job alongside the FIRs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= '0;
    end else begin
      job_valid_q <= {job_valid_q[2:1], nco_farrow_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (nco_farrow_valid) begin
      job_f1_q <= nco_farrow_job;
    end
    if (job_valid_q[1]) begin
      job_f2_q <= job_f1_q;
    end
    if (job_valid_q[2]) begin
      job_f3_q <= job_f2_q;
    end
  end

  // Branch window
  // Positions 0..8 hold the last sample of the job's previous beat, the job's own beat and the
  // beat after it, whose branch values have just left the FIRs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        branch_last_q[rail] <= '0;
        for (int sample = 0; sample < SAMPLES_PER_CYCLE; sample ++) begin
          branch_prev_q[sample][rail] <= '0;
        end
      end
    end else if (job_valid_q[3]) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        branch_last_q[rail] <= branch_prev_q[SAMPLES_PER_CYCLE-1][rail];
        for (int sample = 0; sample < SAMPLES_PER_CYCLE; sample ++) begin
          branch_prev_q[sample][rail] <= fir_branch[sample][rail];
        end
      end
    end
  end

  // Positions past 8 never occur and read zero
  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int position = BRANCH_WINDOW; position < 2 ** MIDCHIP_POS_W; position++) begin
        branch_window[position][rail] = '0;
      end
      branch_window[0][rail] = branch_last_q[rail];
      for (int sample = 0; sample < SAMPLES_PER_CYCLE; sample ++) begin
        branch_window[1+sample][rail] = branch_prev_q[sample][rail];
        branch_window[1+SAMPLES_PER_CYCLE+sample][rail] = fir_branch[sample][rail];
      end
    end
  end

  // Selection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      lane_run_q <= '0;
    end else begin
      select_valid_q <= job_valid_q[3];
      for (int lane = 0; lane < CHIP_LANES; lane++) begin
        lane_run_q[lane] <= job_valid_q[3] && job_f3_q.instant[lane].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid_q[3]) begin
      select_info_q <= job_f3_q.info;
      for (int lane = 0; lane < CHIP_LANES; lane++) begin
        select_lane_q[lane]   <= job_f3_q.instant[lane].valid;
        select_offset_q[lane] <= job_f3_q.instant[lane].time_offset;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      if (job_valid_q[3] && job_f3_q.instant[lane].valid) begin
        for (int rail = 0; rail < RAILS; rail++) begin
          select_mu_q[lane][ONTIME][rail] <= job_f3_q.instant[lane].ontime_mu;
          select_mu_q[lane][MIDCHIP][rail] <= job_f3_q.instant[lane].midchip_mu;
          select_branch_q[lane][ONTIME][rail] <= branch_window[{
            1'b0, job_f3_q.instant[lane].ontime_pos
          }][rail];
          select_branch_q[lane][MIDCHIP][rail] <=
              branch_window[job_f3_q.instant[lane].midchip_pos][rail];
        end
      end
    end
  end

  // Horner pipelines
  for (genvar lane = 0; lane < CHIP_LANES; lane++) begin : g_lane
    for (genvar kind = 0; kind < KINDS; kind++) begin : g_kind
      for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
        tbs_resampler_horner u_horner (
            .clk                 (clk),
            .rst_n               (rst_n),
            .farrow_horner_valid (lane_run_q[lane]),
            .farrow_horner_mu    (select_mu_q[lane][kind][rail]),
            .farrow_horner_branch(select_branch_q[lane][kind][rail]),
            .horner_farrow_value (horner_value[lane][kind][rail]),
            .horner_farrow_clamp (horner_clamp[lane][kind][rail])
        );
      end
    end
  end

  // Beat information alongside the Horner pipelines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
      meta_valid_copy_q <= 1'b0;
    end else begin
      meta_valid_q <= {meta_valid_q[HORNER_STAGES-1:1], select_valid_q};
      meta_valid_copy_q <= meta_valid_q[HORNER_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid_q) begin
      meta_info_q[1]   <= select_info_q;
      meta_lane_q[1]   <= select_lane_q;
      meta_offset_q[1] <= select_offset_q;
    end
  end

  for (genvar stage = 2; stage <= HORNER_STAGES; stage++) begin : g_meta
    always_ff @(posedge clk) begin
      if (meta_valid_q[stage-1]) begin
        meta_info_q[stage]   <= meta_info_q[stage-1];
        meta_lane_q[stage]   <= meta_lane_q[stage-1];
        meta_offset_q[stage] <= meta_offset_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (meta_valid_q[HORNER_STAGES-1]) begin
      meta_run_start_q <= {RUN_START_COPIES{meta_info_q[HORNER_STAGES-1].run_start}};
      meta_last_bin_q <= BIN_IDX_W'(meta_info_q[HORNER_STAGES-1].code_length - CODE_LEN_W'(1));
      meta_start_distance_q <= BIN_IDX_W'(meta_info_q[HORNER_STAGES-1].code_length -
          CODE_LEN_W'(1)) - meta_info_q[HORNER_STAGES-1].bin_start;
    end
  end

  // Outputs
  assign farrow_numberer_valid = meta_valid_q[HORNER_STAGES];
  assign farrow_numberer_valid_copy = meta_valid_copy_q;
  assign farrow_numberer_info = meta_info_q[HORNER_STAGES];
  assign farrow_numberer_run_start = meta_run_start_q;
  assign farrow_numberer_start_last_bin = meta_last_bin_q;
  assign farrow_numberer_start_distance = meta_start_distance_q;

  // The beat that leaves next cycle, when it takes an alignment
  assign farrow_numberer_next_align = meta_valid_q[HORNER_STAGES-1] &&
      meta_info_q[HORNER_STAGES-1].align;
  assign farrow_numberer_next_delta = BIN_IDX_W'(meta_info_q[HORNER_STAGES-1].bin_delta);
  assign farrow_numberer_next_delta_wrap = meta_info_q[HORNER_STAGES-1].bin_delta_wrap;

  always_comb begin
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      farrow_numberer_chip[lane].valid = meta_lane_q[HORNER_STAGES][lane];
      farrow_numberer_chip[lane].time_offset = meta_offset_q[HORNER_STAGES][lane];
      farrow_numberer_chip[lane].ontime.i = horner_value[lane][ONTIME][0];
      farrow_numberer_chip[lane].ontime.q = horner_value[lane][ONTIME][1];
      farrow_numberer_chip[lane].midchip.i = horner_value[lane][MIDCHIP][0];
      farrow_numberer_chip[lane].midchip.q = horner_value[lane][MIDCHIP][1];
      farrow_numberer_clamp[lane] = CLAMP_COUNT_W'(horner_clamp[lane][ONTIME][0]) +
          CLAMP_COUNT_W'(horner_clamp[lane][ONTIME][1]) +
          CLAMP_COUNT_W'(horner_clamp[lane][MIDCHIP][0]) +
          CLAMP_COUNT_W'(horner_clamp[lane][MIDCHIP][1]);
      if (!meta_lane_q[HORNER_STAGES][lane]) begin
        farrow_numberer_clamp[lane] = '0;
      end
    end
  end

endmodule
