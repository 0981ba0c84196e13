// Lane energies and the dwell result of the acquisition
//
// After every segment we sweep the hold bank eight lanes a cycle, square the sums and add the
// powers into each lane's energy. On the dwell's last segment the final energies also go
// through the threshold, a maximum that keeps the lowest lane on a tie, and a sum for the
// dwell's mean, group by group, and the result leaves one cycle after the last group.
module tbs_acquisition_energy
  import tbs_pkg::*;
#(
    localparam int unsigned SUM_W = 16,
    localparam int unsigned GROUP_LANES = 8,
    localparam int unsigned GROUPS = ACQ_LANES / GROUP_LANES,
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned LANE_W = $clog2(ACQ_LANES),
    // A segment sum is at most 31 x 511 in magnitude, which fits in 14 bits
    localparam int unsigned MAGNITUDE_W = 14,
    localparam int unsigned SQUARE_W = 2 * MAGNITUDE_W,
    localparam int unsigned POWER_W = SQUARE_W + 1,
    localparam int unsigned TOTAL_W = ACQ_ENERGY_W + LANE_W
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      control_energy_flush,
    input  logic                                      lanes_energy_valid,
    input  logic                                      lanes_energy_first,
    input  logic                                      lanes_energy_last,
    input  logic signed [   ACQ_LANES-1:0][SUM_W-1:0] lanes_energy_sum_i,
    input  logic signed [   ACQ_LANES-1:0][SUM_W-1:0] lanes_energy_sum_q,
    input  logic        [ ACQ_NOISE_W-1:0]            control_energy_threshold,
    input  logic        [      LANE_W-1:0]            control_energy_held_lane,
    output logic                                      energy_control_valid,
    output logic                                      energy_control_detect_any,
    output logic                                      energy_control_detect_held,
    output logic        [      LANE_W-1:0]            energy_control_winner,
    output logic        [     TOTAL_W-1:0]            energy_control_total,
    output logic        [ACQ_ENERGY_W-1:0]            energy_control_energy     [ACQ_LANES]
);

  typedef struct packed {
    logic [ACQ_ENERGY_W-1:0] energy;
    logic [LANE_W-1:0] lane;
  } best_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [GROUP_W-1:0] group;
  } sweep_t;

  // Sweep
  logic sweep_active_q;
  logic [GROUP_W-1:0] sweep_group_q;
  logic sweep_first_q;
  logic sweep_last_q;

  sweep_t select_s1_q;
  logic [MAGNITUDE_W-1:0] select_i_s1_q[GROUP_LANES];
  logic [MAGNITUDE_W-1:0] select_q_s1_q[GROUP_LANES];
  sweep_t square_s2_q;
  logic [SQUARE_W-1:0] square_i_s2_q[GROUP_LANES];
  logic [SQUARE_W-1:0] square_q_s2_q[GROUP_LANES];
  sweep_t power_s3_q;
  logic [POWER_W-1:0] power_s3_q_value[GROUP_LANES];
  logic [ACQ_ENERGY_W-1:0] earlier_s3_q[GROUP_LANES];
  sweep_t energy_s4_q;
  logic [ACQ_ENERGY_W-1:0] energy_s4_q_value[GROUP_LANES];

  logic [ACQ_ENERGY_W-1:0] energy_q[ACQ_LANES];

  // Dwell result
  sweep_t compare_s5_q;
  logic [GROUP_LANES-1:0] detect_s5_q;
  best_t best_s5_q[GROUP_LANES/2];
  logic [ACQ_ENERGY_W:0] total_s5_q[GROUP_LANES/2];
  sweep_t compare_s6_q;
  logic detect_any_s6_q;
  logic detect_held_s6_q;
  logic held_here_s6_q;
  best_t best_s6_q[GROUP_LANES/4];
  logic [ACQ_ENERGY_W+1:0] total_s6_q[GROUP_LANES/4];
  // Only valid and group are needed by the last merge
  /* verilator lint_off UNUSEDSIGNAL */
  sweep_t compare_s7_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic detect_any_s7_q;
  logic detect_held_s7_q;
  logic held_here_s7_q;
  best_t best_s7_q;
  logic [ACQ_ENERGY_W+2:0] total_s7_q;

  logic detect_any_q;
  logic detect_held_q;
  best_t best_q;
  logic [TOTAL_W-1:0] total_q;

  function automatic logic [MAGNITUDE_W-1:0] magnitude(input logic signed [SUM_W-1:0] value);
    return MAGNITUDE_W'((value < 0) ? -value : value);
  endfunction

  function automatic best_t better(input best_t low, input best_t high);
    return (high.energy > low.energy) ? high : low;
  endfunction

  // Sweep control
  // Group 0 is selected in the cycle the hold bank fills, to keep the decision early in the gap.
  logic select_valid;
  logic [GROUP_W-1:0] select_group;
  logic select_first;
  logic select_last;

  assign select_valid = lanes_energy_valid || sweep_active_q;
  assign select_group = lanes_energy_valid ? '0 : sweep_group_q;
  assign select_first = lanes_energy_valid ? lanes_energy_first : sweep_first_q;
  assign select_last  = lanes_energy_valid ? lanes_energy_last : sweep_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b0;
      sweep_group_q  <= '0;
      sweep_first_q  <= 1'b0;
      sweep_last_q   <= 1'b0;
    end else if (control_energy_flush) begin
      sweep_active_q <= 1'b0;
      sweep_group_q  <= '0;
    end else if (select_valid) begin
      sweep_active_q <= (select_group != GROUP_W'(GROUPS - 1));
      sweep_group_q  <= select_group + 1'b1;
      sweep_first_q  <= select_first;
      sweep_last_q   <= select_last;
    end
  end

  // Select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_s1_q <= '0;
      square_s2_q <= '0;
      power_s3_q  <= '0;
      energy_s4_q <= '0;
    end else if (control_energy_flush) begin
      select_s1_q <= '0;
      square_s2_q <= '0;
      power_s3_q  <= '0;
      energy_s4_q <= '0;
    end else begin
      select_s1_q <= '{
          valid: select_valid,
          first: select_first,
          last: select_last,
          group: select_group
      };
      square_s2_q <= select_s1_q;
      power_s3_q <= square_s2_q;
      energy_s4_q <= power_s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        select_i_s1_q[lane] <= magnitude(lanes_energy_sum_i[GROUP_LANES*select_group+lane]);
        select_q_s1_q[lane] <= magnitude(lanes_energy_sum_q[GROUP_LANES*select_group+lane]);
      end
    end
  end

  // Square
  // With the magnitude cut in halves a and b, (a 2^h + b)^2 is a^2 and b^2 side by side plus
  // a b shifted by h + 1, so three half-width products and one add replace the full multiply,
  // which synthesis could not fit in the cycle.
  localparam int unsigned HALF_W = MAGNITUDE_W / 2;

  function automatic logic [SQUARE_W-1:0] square(input logic [MAGNITUDE_W-1:0] value);
    logic [  HALF_W-1:0] high;
    logic [  HALF_W-1:0] low;
    logic [2*HALF_W-1:0] high_square;
    logic [2*HALF_W-1:0] low_square;
    logic [2*HALF_W-1:0] middle;
    high = value[MAGNITUDE_W-1:HALF_W];
    low = value[HALF_W-1:0];
    high_square = (2 * HALF_W)'(high) * (2 * HALF_W)'(high);
    low_square = (2 * HALF_W)'(low) * (2 * HALF_W)'(low);
    middle = (2 * HALF_W)'(high) * (2 * HALF_W)'(low);
    return {high_square, low_square} + (SQUARE_W'(middle) << (HALF_W + 1));
  endfunction

  always_ff @(posedge clk) begin
    if (select_s1_q.valid) begin
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        square_i_s2_q[lane] <= square(select_i_s1_q[lane]);
        square_q_s2_q[lane] <= square(select_q_s1_q[lane]);
      end
    end
  end

  // Power
  // The group's earlier energy is read here, a stage ahead of the add, so that the add has no
  // mux in front of it. The group was last written a whole segment ago.
  always_ff @(posedge clk) begin
    if (square_s2_q.valid) begin
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        power_s3_q_value[lane] <= POWER_W'(square_i_s2_q[lane]) + POWER_W'(square_q_s2_q[lane]);
        earlier_s3_q[lane] <= square_s2_q.first ? '0 : energy_q[GROUP_LANES*square_s2_q.group+lane];
      end
    end
  end

  // Energy
  always_ff @(posedge clk) begin
    if (power_s3_q.valid) begin
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        logic [ACQ_ENERGY_W-1:0] sum;
        sum = ACQ_ENERGY_W'(power_s3_q_value[lane]) + earlier_s3_q[lane];
        energy_q[GROUP_LANES*power_s3_q.group+lane] <= sum;
        energy_s4_q_value[lane] <= sum;
      end
    end
  end

  // Threshold and first merge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_s5_q <= '0;
      compare_s6_q <= '0;
      compare_s7_q <= '0;
    end else if (control_energy_flush) begin
      compare_s5_q <= '0;
      compare_s6_q <= '0;
      compare_s7_q <= '0;
    end else begin
      compare_s5_q <= energy_s4_q.valid && energy_s4_q.last ? energy_s4_q : '0;
      compare_s6_q <= compare_s5_q;
      compare_s7_q <= compare_s6_q;
    end
  end

  always_ff @(posedge clk) begin
    if (energy_s4_q.valid && energy_s4_q.last) begin
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        detect_s5_q[lane] <= ACQ_NOISE_W'(energy_s4_q_value[lane]) > control_energy_threshold;
      end
      for (int pair = 0; pair < GROUP_LANES / 2; pair++) begin
        best_s5_q[pair] <= better(
            '{
                energy: energy_s4_q_value[2*pair],
                lane: LANE_W'(GROUP_LANES * energy_s4_q.group + 2 * pair)
            },
            '{
                energy: energy_s4_q_value[2*pair+1],
                lane: LANE_W'(GROUP_LANES * energy_s4_q.group + 2 * pair + 1)
            }
        );
        total_s5_q[pair] <= (ACQ_ENERGY_W + 1)'(energy_s4_q_value[2*pair])
            + (ACQ_ENERGY_W + 1)'(energy_s4_q_value[2*pair+1]);
      end
    end
  end

  // Group merges
  always_ff @(posedge clk) begin
    if (compare_s5_q.valid) begin
      detect_any_s6_q <= |detect_s5_q;
      detect_held_s6_q <= detect_s5_q[control_energy_held_lane[$clog2(GROUP_LANES)-1:0]];
      held_here_s6_q <= control_energy_held_lane[LANE_W-1:$clog2(
          GROUP_LANES
      )] == compare_s5_q.group;
      for (int pair = 0; pair < GROUP_LANES / 4; pair++) begin
        best_s6_q[pair] <= better(best_s5_q[2*pair], best_s5_q[2*pair+1]);
        total_s6_q[pair] <= (ACQ_ENERGY_W + 2)'(total_s5_q[2*pair])
            + (ACQ_ENERGY_W + 2)'(total_s5_q[2*pair+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compare_s6_q.valid) begin
      detect_any_s7_q  <= detect_any_s6_q;
      detect_held_s7_q <= detect_held_s6_q;
      held_here_s7_q   <= held_here_s6_q;
      best_s7_q        <= better(best_s6_q[0], best_s6_q[1]);
      total_s7_q       <= (ACQ_ENERGY_W + 3)'(total_s6_q[0]) + (ACQ_ENERGY_W + 3)'(total_s6_q[1]);
    end
  end

  // Dwell merge
  // Groups arrive in lane order, so a later group replaces the best only when strictly larger.
  always_ff @(posedge clk) begin
    if (compare_s7_q.valid) begin
      if (compare_s7_q.group == '0) begin
        detect_any_q  <= detect_any_s7_q;
        detect_held_q <= held_here_s7_q && detect_held_s7_q;
        best_q        <= best_s7_q;
        total_q       <= TOTAL_W'(total_s7_q);
      end else begin
        detect_any_q  <= detect_any_q || detect_any_s7_q;
        detect_held_q <= detect_held_q || (held_here_s7_q && detect_held_s7_q);
        best_q        <= better(best_q, best_s7_q);
        total_q       <= total_q + TOTAL_W'(total_s7_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_control_valid <= 1'b0;
    end else begin
      energy_control_valid <= compare_s7_q.valid && (compare_s7_q.group == GROUP_W'(GROUPS - 1))
          && !control_energy_flush;
    end
  end

  assign energy_control_detect_any  = detect_any_q;
  assign energy_control_detect_held = detect_held_q;
  assign energy_control_winner      = best_q.lane;
  assign energy_control_total       = total_q;
  assign energy_control_energy      = energy_q;

endmodule
