// Segment correlators of the acquisition
//
// Each valid beat carries two chip windows, A and B, that the 32 lanes correlate with one
// replica chip each. Lane h of window w reads sample 2w + h, so we keep the last eight beats and
// wire every lane to its fixed samples in that history, and the lanes run behind the ingress
// until the beat holding sample 2w + 31 has arrived. A segment's sums go to the hold bank for
// squaring while the next segment runs.
module tbs_acquisition_lanes
  import tbs_pkg::*;
#(
    localparam int unsigned HISTORY_BEATS = 8,
    localparam int unsigned LINE_SAMPLES = SAMPLES_PER_CYCLE * (HISTORY_BEATS + 1),
    localparam int unsigned TERM_W = CHIP_W + 1,
    localparam int unsigned SUM_W = 16
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            control_lanes_flush,
    input  logic                                            control_lanes_valid,
    input  chip_sample_t [SAMPLES_PER_CYCLE-1:0]            control_lanes_sample,
    input  code_chip_e                                      control_lanes_chip_a,
    input  code_chip_e                                      control_lanes_chip_b,
    input  logic                                            control_lanes_end_a,
    input  logic                                            control_lanes_end_b,
    input  logic                                            control_lanes_first,
    input  logic                                            control_lanes_last,
    output logic                                            lanes_energy_valid,
    output logic                                            lanes_energy_first,
    output logic                                            lanes_energy_last,
    output logic signed  [        ACQ_LANES-1:0][SUM_W-1:0] lanes_energy_sum_i,
    output logic signed  [        ACQ_LANES-1:0][SUM_W-1:0] lanes_energy_sum_q
);

  typedef struct packed {
    logic signed [TERM_W-1:0] q;
    logic signed [TERM_W-1:0] i;
  } term_t;

  chip_sample_t [SAMPLES_PER_CYCLE-1:0] history_q[HISTORY_BEATS];
  chip_sample_t line[LINE_SAMPLES];

  term_t term_a_s1_q[ACQ_LANES];
  term_t term_b_s1_q[ACQ_LANES];
  logic valid_s1_q;
  logic end_a_s1_q;
  logic end_b_s1_q;
  logic first_s1_q;
  logic last_s1_q;

  logic signed [SUM_W-1:0] acc_i_q[ACQ_LANES];
  logic signed [SUM_W-1:0] acc_q_q[ACQ_LANES];

  function automatic term_t product(input code_chip_e chip, input chip_sample_t sample);
    product = '0;
    if (chip == CHIP_PLUS) begin
      product.i = TERM_W'(sample.i);
      product.q = TERM_W'(sample.q);
    end else if (chip == CHIP_MINUS) begin
      product.i = -TERM_W'(sample.i);
      product.q = -TERM_W'(sample.q);
    end
  endfunction

  // Sample history
  always_ff @(posedge clk) begin
    if (control_lanes_valid) begin
      history_q[0] <= control_lanes_sample;
      for (int beat = 1; beat < HISTORY_BEATS; beat++) begin
        history_q[beat] <= history_q[beat-1];
      end
    end
  end

  // Line sample i is sample 4b - 32 + i of the current beat b
  always_comb begin
    for (int beat = 0; beat < HISTORY_BEATS; beat++) begin
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        line[SAMPLES_PER_CYCLE*beat+lane] = history_q[HISTORY_BEATS-1-beat][lane];
      end
    end
    for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
      line[SAMPLES_PER_CYCLE*HISTORY_BEATS+lane] = control_lanes_sample[lane];
    end
  end

  // Terms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      end_a_s1_q <= 1'b0;
      end_b_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= control_lanes_valid && !control_lanes_flush;
      end_a_s1_q <= control_lanes_valid && !control_lanes_flush && control_lanes_end_a;
      end_b_s1_q <= control_lanes_valid && !control_lanes_flush && control_lanes_end_b;
    end
  end

  always_ff @(posedge clk) begin
    if (control_lanes_valid) begin
      first_s1_q <= control_lanes_first;
      last_s1_q  <= control_lanes_last;
      for (int lane = 0; lane < ACQ_LANES; lane++) begin
        term_a_s1_q[lane] <= product(control_lanes_chip_a, line[lane+2]);
        term_b_s1_q[lane] <= product(control_lanes_chip_b, line[lane+4]);
      end
    end
  end

  // Segment sums
  // A segment that ends on window A hands over acc + A, and window B already starts the next
  // segment, because 31 chips never fill a whole number of beats.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < ACQ_LANES; lane++) begin
        acc_i_q[lane] <= '0;
        acc_q_q[lane] <= '0;
      end
    end else if (control_lanes_flush) begin
      for (int lane = 0; lane < ACQ_LANES; lane++) begin
        acc_i_q[lane] <= '0;
        acc_q_q[lane] <= '0;
      end
    end else if (valid_s1_q) begin
      for (int lane = 0; lane < ACQ_LANES; lane++) begin
        logic signed [SUM_W-1:0] through_a_i;
        logic signed [SUM_W-1:0] through_a_q;
        logic signed [SUM_W-1:0] through_b_i;
        logic signed [SUM_W-1:0] through_b_q;
        through_a_i = acc_i_q[lane] + SUM_W'(term_a_s1_q[lane].i);
        through_a_q = acc_q_q[lane] + SUM_W'(term_a_s1_q[lane].q);
        through_b_i = through_a_i + SUM_W'(term_b_s1_q[lane].i);
        through_b_q = through_a_q + SUM_W'(term_b_s1_q[lane].q);
        if (end_a_s1_q) begin
          acc_i_q[lane] <= SUM_W'(term_b_s1_q[lane].i);
          acc_q_q[lane] <= SUM_W'(term_b_s1_q[lane].q);
        end else if (end_b_s1_q) begin
          acc_i_q[lane] <= '0;
          acc_q_q[lane] <= '0;
        end else begin
          acc_i_q[lane] <= through_b_i;
          acc_q_q[lane] <= through_b_q;
        end
      end
    end
  end

  // Hold bank
  always_ff @(posedge clk) begin
    if (valid_s1_q && (end_a_s1_q || end_b_s1_q)) begin
      lanes_energy_first <= first_s1_q;
      lanes_energy_last  <= last_s1_q;
      for (int lane = 0; lane < ACQ_LANES; lane++) begin
        lanes_energy_sum_i[lane] <= acc_i_q[lane] + SUM_W'(term_a_s1_q[lane].i)
            + (end_b_s1_q ? SUM_W'(term_b_s1_q[lane].i) : SUM_W'(0));
        lanes_energy_sum_q[lane] <= acc_q_q[lane] + SUM_W'(term_a_s1_q[lane].q)
            + (end_b_s1_q ? SUM_W'(term_b_s1_q[lane].q) : SUM_W'(0));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_energy_valid <= 1'b0;
    end else begin
      lanes_energy_valid <= valid_s1_q && (end_a_s1_q || end_b_s1_q) && !control_lanes_flush;
    end
  end

endmodule
