// Assertions for the acquisition's lane energies
module tbs_acquisition_energy_checker
  import tbs_pkg::*;
#(
    parameter  int unsigned SUM_W       = 16,
    parameter  int unsigned GROUP_LANES = 8,
    parameter  int unsigned MAGNITUDE_W = 14,
    localparam int unsigned GROUPS      = ACQ_LANES / GROUP_LANES,
    localparam int unsigned GROUP_W     = $clog2(GROUPS)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   select_valid,
    input logic        [  GROUP_W-1:0]            select_group,
    input logic signed [ACQ_LANES-1:0][SUM_W-1:0] lanes_energy_sum_i,
    input logic signed [ACQ_LANES-1:0][SUM_W-1:0] lanes_energy_sum_q
);

  // Checks begin at the first reset
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic armed;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  // Segment sums fit the squarers
  // A 31-chip segment adds 31 chip samples clamped to 511 at the ingress, so every sum the
  // sweep selects lies within 31 x 511, which the 14-bit magnitudes carry.
  localparam int SEGMENT_LIMIT = ACQ_SEGMENT_CHIPS * CHIP_MAX;
  localparam int MAGNITUDE_LIMIT = 1 << MAGNITUDE_W;

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_lane
    logic signed [SUM_W-1:0] sum_i;
    logic signed [SUM_W-1:0] sum_q;

    assign sum_i = lanes_energy_sum_i[GROUP_LANES*select_group+lane];
    assign sum_q = lanes_energy_sum_q[GROUP_LANES*select_group+lane];

    segment_sum_range_a :
    assert property (@(posedge clk) disable iff (!armed) select_valid |->
        (int'(sum_i) <= SEGMENT_LIMIT) && (int'(sum_i) >= -SEGMENT_LIMIT) &&
        (int'(sum_q) <= SEGMENT_LIMIT) && (int'(sum_q) >= -SEGMENT_LIMIT))
    else
      $error(
          "acquisition: segment sum (%0d, %0d) of lane %0d outside 31 x 511",
          sum_i,
          sum_q,
          GROUP_LANES * select_group + lane
      );

    magnitude_fits_a :
    assert property (@(posedge clk) disable iff (!armed) select_valid |->
        (int'(sum_i) < MAGNITUDE_LIMIT) && (int'(sum_i) > -MAGNITUDE_LIMIT) &&
        (int'(sum_q) < MAGNITUDE_LIMIT) && (int'(sum_q) > -MAGNITUDE_LIMIT))
    else
      $error(
          "acquisition: segment sum (%0d, %0d) of lane %0d past %0d magnitude bits",
          sum_i,
          sum_q,
          GROUP_LANES * select_group + lane,
          MAGNITUDE_W
      );
  end

endmodule
