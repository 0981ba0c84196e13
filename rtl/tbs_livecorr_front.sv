// Front of the live correlator: chip intake, start queue, keystream take and the code line
//
// Every chip moves the code line by its distance from the chip before it (one, or more past a
// slipped unit), so each new line position is a keystream chip or a zero: zeros for the D0
// positions ahead of keystream chip 0, then burst_chips keystream chips, then zeros. s1 works
// out which new positions take a keystream chip, s2 takes them and builds two views of the line,
// one for each chip of the cycle, and s3 registers the views for the lanes. The two chips of a
// cycle can belong to two captures, so chip 1 starts from an empty line when it starts one.
module tbs_livecorr_front
  import tbs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Chips and capture starts
    input chip_t            [1:0] resampler_accumulator_chip,
    input logic             [1:0] resampler_livecorr_valid,
    // The keystream takes the position itself, and no_context comes again on the chips
    /* verilator lint_off UNUSEDSIGNAL */
    input scrambled_start_t       resampler_livecorr_start,
    /* verilator lint_on UNUSEDSIGNAL */

    // Keystream
    input  logic [KS_CHIPS_PER_CYCLE-1:0] keystream_livecorr_chips,
    output logic [                   2:0] livecorr_keystream_take,
    output logic                          livecorr_keystream_start,

    // Chips and views for the lanes
    output chip_sample_t [      1:0]                 chip_ontime_s3,
    output chip_sample_t [      1:0]                 chip_midchip_s3,
    output logic         [      1:0]                 chip_valid_s3,
    output logic         [      1:0]                 chip_end_s3,
    output logic         [TAG_W-1:0]                 end_tag_s3,
    output logic                                     end_no_context_s3,
    output code_chip_e   [      1:0][LIVE_LANES-1:0] view_s3
);

  localparam int unsigned STEP_MAX = 4;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = 2;
  localparam int unsigned QUEUE_COUNT_W = 3;
  localparam int unsigned LINE_EXT = LIVE_LANES + STEP_MAX;

  typedef struct packed {
    logic [TAG_W-1:0]         tag;
    logic [CODE_LEN_W-1:0]    code_length;
    logic [BIN_IDX_W-1:0]     window_start;
    logic [BURST_CHIPS_W-1:0] burst_chips;
  } start_entry_t;

  typedef code_chip_e [LIVE_LANES-1:0] line_t;
  typedef code_chip_e [STEP_MAX-1:0] incoming_t;

  // Start queue
  start_entry_t [  QUEUE_DEPTH-1:0] queue_entry_q;
  logic         [  QUEUE_PTR_W-1:0] queue_write_q;
  logic         [  QUEUE_PTR_W-1:0] queue_read_q;
  logic         [QUEUE_COUNT_W-1:0] queue_count_q;
  logic                             queue_push;
  logic                             queue_pop;
  logic                             head_valid;
  // The queued tag is only checked against the first chip's tag
  /* verilator lint_off UNUSEDSIGNAL */
  start_entry_t                     head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_push = resampler_livecorr_start.valid;
  assign head_valid = queue_count_q != '0;
  assign head = queue_entry_q[queue_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_entry_q[queue_write_q] <= '{
          tag: resampler_livecorr_start.tag,
          code_length: resampler_livecorr_start.code_length,
          window_start: resampler_livecorr_start.window_start,
          burst_chips: resampler_livecorr_start.burst_chips
      };
    end
  end

  // s0: intake
  chip_t [1:0] chip_s0;
  logic  [1:0] valid_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= '0;
    end else begin
      valid_s0 <= resampler_livecorr_valid;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_intake
    always_ff @(posedge clk) begin
      if (resampler_livecorr_valid[c]) begin
        chip_s0[c] <= resampler_accumulator_chip[c];
      end
    end
  end

  // s0: distance of each chip from the one before, in chips of the capture
  logic [           1:0]                 start_s0;
  logic [CODE_LEN_W-1:0]                 code_length_q;
  logic [ BIN_IDX_W-1:0]                 last_bin_q;
  logic [           1:0][CODE_LEN_W-1:0] chip_code_length_s0;
  logic [           1:0][ BIN_IDX_W-1:0] previous_bin_s0;
  logic [           1:0][CODE_LEN_W-1:0] distance_s0;

  assign start_s0[0] = valid_s0[0] && chip_s0[0].capture_start;
  assign start_s0[1] = valid_s0[1] && chip_s0[1].capture_start;
  assign queue_pop = |start_s0;

  assign chip_code_length_s0[0] = code_length_q;
  assign chip_code_length_s0[1] = start_s0[0] ? head.code_length : code_length_q;
  assign previous_bin_s0[0] = last_bin_q;
  assign previous_bin_s0[1] = valid_s0[0] ? chip_s0[0].bin : last_bin_q;

  for (genvar c = 0; c < 2; c++) begin : g_distance
    always_comb begin
      if (chip_s0[c].capture_start) begin
        distance_s0[c] = CODE_LEN_W'(chip_s0[c].bin) + CODE_LEN_W'(1);
      end else begin
        distance_s0[c] = CODE_LEN_W'(chip_s0[c].bin) - CODE_LEN_W'(previous_bin_s0[c])
            + (chip_s0[c].period_start ? chip_code_length_s0[c] : '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_length_q <= CODE_LEN_W'(CODE_LEN_MIN);
      last_bin_q    <= '0;
    end else begin
      if (queue_pop) begin
        code_length_q <= head.code_length;
      end
      if (valid_s0[1]) begin
        last_bin_q <= chip_s0[1].bin;
      end else if (valid_s0[0]) begin
        last_bin_q <= chip_s0[0].bin;
      end
    end
  end

  // Keystream start: one pulse for each scrambled capture, once the capture before has taken its
  // last keystream chip. A start that finds the queue empty pulses straight from the port, a
  // queued one as soon as the capture before is done, and one whose first chip has come pulses at
  // once, so that the keystream switches before the chip reaches s2.
  logic [1:0] streams_started_q;
  logic [1:0] streams_finished_q;
  logic       head_started_q;
  logic       stream_busy;
  logic       head_start;
  logic       arrival_start;
  logic       keystream_start;
  logic       keystream_start_q;
  logic [1:0] finished_s1;

  assign stream_busy = streams_started_q != streams_finished_q;
  assign head_start = head_valid && !head_started_q && (!stream_busy || queue_pop);
  assign arrival_start = !head_valid && queue_push && !stream_busy;
  assign keystream_start = head_start || arrival_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streams_started_q  <= '0;
      streams_finished_q <= '0;
      head_started_q     <= 1'b0;
      keystream_start_q  <= 1'b0;
    end else begin
      streams_started_q  <= streams_started_q + 2'(keystream_start);
      streams_finished_q <= streams_finished_q + 2'(finished_s1[0]) + 2'(finished_s1[1]);
      if (queue_pop) begin
        head_started_q <= 1'b0;
      end else if (keystream_start) begin
        head_started_q <= 1'b1;
      end
      keystream_start_q <= keystream_start;
    end
  end

  assign livecorr_keystream_start = keystream_start_q;

  // s1: chip, distance and the started capture's window
  logic         [              1:0]             valid_s1;
  logic         [              1:0]             start_s1;
  logic         [              1:0]             end_s1;
  logic         [              1:0][STEP_W-1:0] step_s1;
  chip_sample_t [              1:0]             ontime_s1;
  chip_sample_t [              1:0]             midchip_s1;
  logic         [              1:0][ TAG_W-1:0] tag_s1;
  logic         [              1:0]             no_context_s1;
  logic         [    BIN_IDX_W-1:0]             start_window_s1;
  logic         [BURST_CHIPS_W-1:0]             start_burst_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= '0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_s1
    always_ff @(posedge clk) begin
      if (valid_s0[c]) begin
        start_s1[c]      <= chip_s0[c].capture_start;
        end_s1[c]        <= chip_s0[c].capture_end;
        step_s1[c]       <= STEP_W'(distance_s0[c]);
        ontime_s1[c]     <= chip_s0[c].ontime;
        midchip_s1[c]    <= chip_s0[c].midchip;
        tag_s1[c]        <= chip_s0[c].tag;
        no_context_s1[c] <= chip_s0[c].no_context;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      start_window_s1 <= head.window_start;
      start_burst_s1  <= head.burst_chips;
    end
  end

  // s1: which new line positions take a keystream chip
  logic [    BIN_IDX_W-1:0]                         lead_q;
  logic [BURST_CHIPS_W-1:0]                         remain_q;
  logic [              1:0][    BIN_IDX_W-1:0]      lead_in;
  logic [              1:0][BURST_CHIPS_W-1:0]      remain_in;
  logic [              1:0][    BIN_IDX_W-1:0]      lead_out;
  logic [              1:0][BURST_CHIPS_W-1:0]      remain_out;
  logic [              1:0][       STEP_W-1:0]      positions;
  logic [              1:0][       STEP_W-1:0]      lead_near;
  logic [              1:0][       STEP_W-1:0]      remain_near;
  logic [              1:0][       STEP_W-1:0]      zero_count;
  logic [              1:0][       STEP_W-1:0]      key_count;
  logic [              1:0][       STEP_W-1:0]      key_base;
  logic [              1:0][     STEP_MAX-1:0]      take_s1;
  logic [              1:0][     STEP_MAX-1:0][1:0] index_s1;
  logic [              2:0]                         take_total_s1;

  logic [              1:0]                         start_live_s1;

  assign start_live_s1 = start_s1 & valid_s1;
  assign key_base[0]   = '0;
  assign key_base[1]   = key_count[0];

  for (genvar c = 0; c < 2; c++) begin : g_need
    if (c == 0) begin : g_first
      assign lead_in[c]   = start_live_s1[c] ? start_window_s1 : lead_q;
      assign remain_in[c] = start_live_s1[c] ? start_burst_s1 : remain_q;
    end else begin : g_second
      assign lead_in[c]   = start_live_s1[c] ? start_window_s1 : lead_out[c-1];
      assign remain_in[c] = start_live_s1[c] ? start_burst_s1 : remain_out[c-1];
    end

    assign positions[c] = valid_s1[c] ? step_s1[c] : '0;
    assign lead_near[c] = (lead_in[c] >= BIN_IDX_W'(STEP_MAX)) ? STEP_W'(STEP_MAX)
        : STEP_W'(lead_in[c]);
    assign remain_near[c] = (remain_in[c] >= BURST_CHIPS_W'(STEP_MAX)) ? STEP_W'(STEP_MAX)
        : STEP_W'(remain_in[c]);

    always_comb begin
      zero_count[c] = (lead_near[c] < positions[c]) ? lead_near[c] : positions[c];
      key_count[c]  = positions[c] - zero_count[c];
      if (remain_near[c] < key_count[c]) begin
        key_count[c] = remain_near[c];
      end
    end

    assign lead_out[c]   = lead_in[c] - BIN_IDX_W'(zero_count[c]);
    assign remain_out[c] = remain_in[c] - BURST_CHIPS_W'(key_count[c]);

    for (genvar p = 0; p < STEP_MAX; p++) begin : g_position
      assign take_s1[c][p] = (STEP_W'(p) >= zero_count[c])
          && (STEP_W'(p) < zero_count[c] + key_count[c]);
      assign index_s1[c][p] = 2'(key_base[c] + STEP_W'(p) - zero_count[c]);
    end

    assign finished_s1[c] = valid_s1[c] && (((remain_in[c] != '0) && (remain_out[c] == '0))
        || (end_s1[c] && (remain_out[c] != '0)));
  end

  assign take_total_s1 = key_count[0] + key_count[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q   <= '0;
      remain_q <= '0;
    end else if (|valid_s1) begin
      lead_q   <= lead_out[1];
      remain_q <= remain_out[1];
    end
  end

  // s2: keystream take and the two views of the code line
  logic         [1:0]                    valid_s2;
  logic         [1:0]                    start_s2;
  logic         [1:0]                    end_s2;
  logic         [1:0][  STEP_W-1:0]      step_s2;
  logic         [1:0][STEP_MAX-1:0]      take_s2;
  logic         [1:0][STEP_MAX-1:0][1:0] index_s2;
  logic         [2:0]                    take_total_s2;
  chip_sample_t [1:0]                    ontime_s2;
  chip_sample_t [1:0]                    midchip_s2;
  logic         [1:0][   TAG_W-1:0]      tag_s2;
  logic         [1:0]                    no_context_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2      <= '0;
      take_total_s2 <= '0;
    end else begin
      valid_s2      <= valid_s1;
      take_total_s2 <= take_total_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (|valid_s1) begin
      start_s2      <= start_live_s1;
      end_s2        <= end_s1 & valid_s1;
      step_s2       <= positions;
      take_s2       <= take_s1;
      index_s2      <= index_s1;
      ontime_s2     <= ontime_s1;
      midchip_s2    <= midchip_s1;
      tag_s2        <= tag_s1;
      no_context_s2 <= no_context_s1;
    end
  end

  assign livecorr_keystream_take = take_total_s2;

  line_t                          line_q;
  line_t      [1:0]               base;
  line_t      [1:0]               view;
  incoming_t  [1:0]               incoming;
  code_chip_e [1:0][LINE_EXT-1:0] extended;

  // A new position holds its keystream chip or a zero, oldest position first
  for (genvar c = 0; c < 2; c++) begin : g_incoming
    for (genvar p = 0; p < STEP_MAX; p++) begin : g_position
      assign incoming[c][p] = take_s2[c][p]
          ? (keystream_livecorr_chips[index_s2[c][p]] ? CHIP_MINUS : CHIP_PLUS) : CHIP_ZERO;
    end
  end

  // Views: view[c][i] is the code chip that lane i weighs chip c with. Position e of the
  // extended line is incoming[3 - e] below the line and the line above, so a step of n reads
  // the view from position 4 - n.
  assign base[0] = start_s2[0] ? '0 : line_q;
  assign base[1] = start_s2[1] ? '0 : view[0];

  for (genvar c = 0; c < 2; c++) begin : g_view
    assign extended[c] = {base[c], incoming[c][0], incoming[c][1], incoming[c][2], incoming[c][3]};
    always_comb begin
      view[c] = base[c];
      for (int n = 0; n <= STEP_MAX; n++) begin
        if (step_s2[c] == STEP_W'(n)) begin
          view[c] = extended[c][STEP_MAX-n+:LIVE_LANES];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2[1]) begin
      line_q <= view[1];
    end else if (valid_s2[0]) begin
      line_q <= view[0];
    end
  end

  // s3: views and chips for the fan-out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_valid_s3 <= '0;
      chip_end_s3   <= '0;
    end else begin
      chip_valid_s3 <= valid_s2;
      chip_end_s3   <= valid_s2 & end_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (|valid_s2) begin
      view_s3         <= view;
      chip_ontime_s3  <= ontime_s2;
      chip_midchip_s3 <= midchip_s2;
    end
    if (|(valid_s2 & end_s2)) begin
      end_tag_s3        <= end_s2[0] ? tag_s2[0] : tag_s2[1];
      end_no_context_s3 <= end_s2[0] ? no_context_s2[0] : no_context_s2[1];
    end
  end

endmodule
