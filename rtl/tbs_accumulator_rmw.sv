// Read-modify-write pipelines of the accumulator
//
// Each chip is steered by its bin to the even, odd or wrap lane. A RAM lane reads its word in s1,
// adds the chip in s2 and writes the sum in s3. A read in s1 misses the sums still in s2 and s3,
// so s2 takes the younger of those from the forwarding registers instead of the RAM word.
module tbs_accumulator_rmw
  import tbs_pkg::*;
#(
    parameter  int unsigned PAIRS  = 512,
    localparam int unsigned WORD_W = (PAIRS > 1) ? $clog2(PAIRS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Chips in s0
    input chip_t [1:0] chip_s0,
    input logic  [1:0] chip_valid_s0,
    input logic  [1:0] chip_wrap_s0,
    input logic  [1:0] chip_accept_s0,
    input logic  [1:0] chip_buffer_s0,

    // RAM lanes, even and odd, with the read of the next cycle for the banks' own registers
    output logic [        1:0]             rmw_bank_read_valid_s0,
    output logic [        1:0]             rmw_bank_read_buffer_s0,
    output logic [        1:0][WORD_W-1:0] rmw_bank_read_word_s0,
    output logic [        1:0]             rmw_bank_read_valid,
    output logic [        1:0]             rmw_bank_read_buffer,
    output logic [        1:0][WORD_W-1:0] rmw_bank_read_word,
    input  bin_t [BUFFERS-1:0][       1:0] bank_rmw_read_ontime,
    input  bin_t [BUFFERS-1:0][       1:0] bank_rmw_read_midchip,
    output logic [        1:0]             rmw_bank_write_valid,
    output logic [        1:0]             rmw_bank_write_buffer,
    output logic [        1:0][WORD_W-1:0] rmw_bank_write_word,
    output bin_t [        1:0]             rmw_bank_write_ontime,
    output bin_t [        1:0]             rmw_bank_write_midchip,

    // Wrap lane, s2
    output logic rmw_wrap_valid,
    output logic rmw_wrap_buffer,
    output bin_t rmw_wrap_add_ontime,
    output bin_t rmw_wrap_add_midchip
);

  function automatic bin_t extend(input chip_sample_t sample);
    bin_t result;
    result.i = {{(BIN_W - CHIP_W) {sample.i[CHIP_W-1]}}, sample.i};
    result.q = {{(BIN_W - CHIP_W) {sample.q[CHIP_W-1]}}, sample.q};
    return result;
  endfunction

  function automatic bin_t add_bins(input bin_t a, input bin_t b);
    bin_t result;
    result.i = a.i + b.i;
    result.q = a.q + b.q;
    return result;
  endfunction

  // Lane steering in s0
  // The ownership walk ends in s0. We steer only each lane's few decision bits here and send
  // the lane's read to the banks a cycle early, so that every bank registers its own copy. The
  // chip data are registered as they are and picked in s1 by a registered select, which keeps
  // the walk away from the selects of the lanes' data flops.
  localparam int unsigned LANES_RAM = 2;

  logic [          1:0] request_s0;
  logic [LANES_RAM-1:0] lane_take_first_s0;
  logic [LANES_RAM-1:0] lane_take_second_s0;
  logic [LANES_RAM-1:0] lane_pick_s0;
  logic                 wrap_take_first_s0;
  logic                 wrap_take_second_s0;
  logic                 wrap_pick_s0;

  // An all-zero chip changes no bin, so it is not sent down a lane. A bare end mark that
  // repeats the previous chip's bin would otherwise share a lane with that chip.
  for (genvar c = 0; c < 2; c++) begin : g_request
    assign request_s0[c] = chip_accept_s0[c]
        && ((chip_s0[c].ontime != '0) || (chip_s0[c].midchip != '0));
  end

  for (genvar lane = 0; lane < LANES_RAM; lane++) begin : g_steer
    assign lane_take_first_s0[lane] = request_s0[0] && !chip_wrap_s0[0]
        && (chip_s0[0].bin[0] == 1'(lane));
    assign lane_take_second_s0[lane] = request_s0[1] && !chip_wrap_s0[1]
        && (chip_s0[1].bin[0] == 1'(lane)) && !lane_take_first_s0[lane];
    assign lane_pick_s0[lane] = !lane_take_first_s0[lane];
    assign rmw_bank_read_valid_s0[lane] = lane_take_first_s0[lane] || lane_take_second_s0[lane];
    assign rmw_bank_read_buffer_s0[lane] = chip_buffer_s0[lane_pick_s0[lane]];
    assign rmw_bank_read_word_s0[lane] = chip_s0[lane_pick_s0[lane]].bin[WORD_W:1];
  end

  assign wrap_take_first_s0  = request_s0[0] && chip_wrap_s0[0];
  assign wrap_take_second_s0 = request_s0[1] && chip_wrap_s0[1] && !wrap_take_first_s0;
  assign wrap_pick_s0        = !wrap_take_first_s0;

  // Chip data in s1
  chip_sample_t [1:0] ontime_chip_s1;
  chip_sample_t [1:0] midchip_chip_s1;

  for (genvar c = 0; c < 2; c++) begin : g_chip
    always_ff @(posedge clk) begin
      if (chip_valid_s0[c]) begin
        ontime_chip_s1[c]  <= chip_s0[c].ontime;
        midchip_chip_s1[c] <= chip_s0[c].midchip;
      end
    end
  end

  // RAM lanes
  logic         [LANES_RAM-1:0]             valid_s1;
  logic         [LANES_RAM-1:0]             pick_s1;
  logic         [LANES_RAM-1:0]             buffer_s1;
  logic         [LANES_RAM-1:0][WORD_W-1:0] word_s1;
  chip_sample_t [LANES_RAM-1:0]             add_ontime_s1;
  chip_sample_t [LANES_RAM-1:0]             add_midchip_s1;

  logic         [LANES_RAM-1:0]             valid_s2;
  logic         [LANES_RAM-1:0]             buffer_s2;
  logic         [LANES_RAM-1:0][WORD_W-1:0] word_s2;
  chip_sample_t [LANES_RAM-1:0]             add_ontime_s2;
  chip_sample_t [LANES_RAM-1:0]             add_midchip_s2;
  logic         [LANES_RAM-1:0]             forward_s3_s2;
  logic         [LANES_RAM-1:0]             forward_s4_s2;
  bin_t         [LANES_RAM-1:0]             base_ontime_s2;
  bin_t         [LANES_RAM-1:0]             base_midchip_s2;

  logic         [LANES_RAM-1:0]             valid_s3;
  logic         [LANES_RAM-1:0]             buffer_s3;
  logic         [LANES_RAM-1:0][WORD_W-1:0] word_s3;
  bin_t         [LANES_RAM-1:0]             sum_ontime_s3;
  bin_t         [LANES_RAM-1:0]             sum_midchip_s3;

  bin_t         [LANES_RAM-1:0]             sum_ontime_s4;
  bin_t         [LANES_RAM-1:0]             sum_midchip_s4;

  for (genvar lane = 0; lane < LANES_RAM; lane++) begin : g_lane

    // s1, RAM read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s1[lane] <= 1'b0;
      end else begin
        valid_s1[lane] <= rmw_bank_read_valid_s0[lane];
      end
    end

    always_ff @(posedge clk) begin
      if (|chip_valid_s0) begin
        pick_s1[lane]   <= lane_pick_s0[lane];
        buffer_s1[lane] <= rmw_bank_read_buffer_s0[lane];
        word_s1[lane]   <= rmw_bank_read_word_s0[lane];
      end
    end

    assign add_ontime_s1[lane]  = ontime_chip_s1[pick_s1[lane]];
    assign add_midchip_s1[lane] = midchip_chip_s1[pick_s1[lane]];

    // s2, forward or RAM word, then add
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s2[lane]      <= 1'b0;
        forward_s3_s2[lane] <= 1'b0;
        forward_s4_s2[lane] <= 1'b0;
      end else begin
        valid_s2[lane] <= valid_s1[lane];
        forward_s3_s2[lane] <= valid_s1[lane] && valid_s2[lane]
            && (buffer_s2[lane] == buffer_s1[lane]) && (word_s2[lane] == word_s1[lane]);
        forward_s4_s2[lane] <= valid_s1[lane] && valid_s3[lane]
            && (buffer_s3[lane] == buffer_s1[lane]) && (word_s3[lane] == word_s1[lane]);
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s1[lane]) begin
        buffer_s2[lane]      <= buffer_s1[lane];
        word_s2[lane]        <= word_s1[lane];
        add_ontime_s2[lane]  <= add_ontime_s1[lane];
        add_midchip_s2[lane] <= add_midchip_s1[lane];
      end
    end

    always_comb begin
      if (forward_s3_s2[lane]) begin
        base_ontime_s2[lane]  = sum_ontime_s3[lane];
        base_midchip_s2[lane] = sum_midchip_s3[lane];
      end else if (forward_s4_s2[lane]) begin
        base_ontime_s2[lane]  = sum_ontime_s4[lane];
        base_midchip_s2[lane] = sum_midchip_s4[lane];
      end else begin
        base_ontime_s2[lane]  = bank_rmw_read_ontime[buffer_s2[lane]][lane];
        base_midchip_s2[lane] = bank_rmw_read_midchip[buffer_s2[lane]][lane];
      end
    end

    // s3, RAM write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s3[lane] <= 1'b0;
      end else begin
        valid_s3[lane] <= valid_s2[lane];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s2[lane]) begin
        buffer_s3[lane]      <= buffer_s2[lane];
        word_s3[lane]        <= word_s2[lane];
        sum_ontime_s3[lane]  <= add_bins(base_ontime_s2[lane], extend(add_ontime_s2[lane]));
        sum_midchip_s3[lane] <= add_bins(base_midchip_s2[lane], extend(add_midchip_s2[lane]));
      end
    end

    // s4, last written sum
    always_ff @(posedge clk) begin
      if (valid_s3[lane]) begin
        sum_ontime_s4[lane]  <= sum_ontime_s3[lane];
        sum_midchip_s4[lane] <= sum_midchip_s3[lane];
      end
    end

  end

  assign rmw_bank_read_valid    = valid_s1;
  assign rmw_bank_read_buffer   = buffer_s1;
  assign rmw_bank_read_word     = word_s1;
  assign rmw_bank_write_valid   = valid_s3;
  assign rmw_bank_write_buffer  = buffer_s3;
  assign rmw_bank_write_word    = word_s3;
  assign rmw_bank_write_ontime  = sum_ontime_s3;
  assign rmw_bank_write_midchip = sum_midchip_s3;

  // Wrap lane, added into the wrap register in s2
  logic         wrap_valid_s1;
  logic         wrap_pick_s1;
  logic         wrap_buffer_s1;
  logic         wrap_valid_s2;
  logic         wrap_buffer_s2;
  chip_sample_t wrap_ontime_s2;
  chip_sample_t wrap_midchip_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_valid_s1 <= 1'b0;
      wrap_valid_s2 <= 1'b0;
    end else begin
      wrap_valid_s1 <= wrap_take_first_s0 || wrap_take_second_s0;
      wrap_valid_s2 <= wrap_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (|chip_valid_s0) begin
      wrap_pick_s1   <= wrap_pick_s0;
      wrap_buffer_s1 <= chip_buffer_s0[wrap_pick_s0];
    end
  end

  always_ff @(posedge clk) begin
    if (wrap_valid_s1) begin
      wrap_buffer_s2  <= wrap_buffer_s1;
      wrap_ontime_s2  <= ontime_chip_s1[wrap_pick_s1];
      wrap_midchip_s2 <= midchip_chip_s1[wrap_pick_s1];
    end
  end

  assign rmw_wrap_valid       = wrap_valid_s2;
  assign rmw_wrap_buffer      = wrap_buffer_s2;
  assign rmw_wrap_add_ontime  = extend(wrap_ontime_s2);
  assign rmw_wrap_add_midchip = extend(wrap_midchip_s2);

endmodule
