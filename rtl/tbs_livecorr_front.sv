// Front of the live correlator: chip intake, start queue, keystream take and the code line
//
// Every chip moves the code line by its distance from the chip before it, one chip or more past
// a slipped unit, and each new position gets a zero or the next keystream chip. s1 decides which
// positions take keystream chips, s2 takes them and builds one view of the line for each chip of
// the cycle, and s3 registers the views for the lanes. When chip 1 starts a capture, its view
// starts from an empty line. A capture cut off without its end is abandoned by the next chip that
// starts a capture of either kind, and a start whose first chip never comes is retired.
module tbs_livecorr_front
  import tbs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Chips and capture starts
    input chip_t            [1:0] resampler_accumulator_chip,
    input logic             [1:0] resampler_accumulator_valid,
    input logic             [1:0] resampler_livecorr_valid,
    // no_context comes again on the chips
    /* verilator lint_off UNUSEDSIGNAL */
    input scrambled_start_t       resampler_livecorr_start,
    /* verilator lint_on UNUSEDSIGNAL */

    // Keystream
    input  logic [KS_CHIPS_PER_CYCLE-1:0] keystream_livecorr_chips,
    output logic [                   2:0] livecorr_keystream_take,
    output logic                          livecorr_keystream_start,
    output logic [          KS_POS_W-1:0] livecorr_keystream_position,
    output logic                          livecorr_keystream_epoch,

    // Chips and views for the lanes
    output chip_sample_t [      1:0]                 chip_ontime_s3,
    output chip_sample_t [      1:0]                 chip_midchip_s3,
    output logic         [      1:0]                 chip_valid_s3,
    output logic         [      1:0]                 chip_start_s3,
    output logic         [      1:0]                 chip_end_s3,
    output logic         [TAG_W-1:0]                 end_tag_s3,
    output logic                                     end_no_context_s3,
    output code_chip_e   [      1:0][LIVE_LANES-1:0] view_s3
);

  localparam int unsigned STEP_MAX = KS_CHIPS_PER_CYCLE;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = 2;
  localparam int unsigned QUEUE_COUNT_W = 3;
  localparam int unsigned LINE_EXT = LIVE_LANES + STEP_MAX;
  localparam int unsigned STALE_WAIT = 32;
  localparam int unsigned WAIT_W = 6;

  typedef struct packed {
    logic [TAG_W-1:0]         tag;
    logic [CODE_LEN_W-1:0]    code_length;
    logic [BIN_IDX_W-1:0]     window_start;
    logic [BURST_CHIPS_W-1:0] burst_chips;
    logic                     epoch;
    logic [KS_POS_W-1:0]      position;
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
  logic                             head_taken;
  logic                             head_retired;
  logic                             head_valid;
  // The queued tag is only checked against the first chip's tag
  /* verilator lint_off UNUSEDSIGNAL */
  start_entry_t                     head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_push = resampler_livecorr_start.valid;
  assign queue_pop = head_taken || head_retired;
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
          burst_chips: resampler_livecorr_start.burst_chips,
          epoch: resampler_livecorr_start.epoch,
          position: resampler_livecorr_start.position
      };
    end
  end

  // Stale starts
  // A start reaches us at most 22 cycles before its first chip, and the next scrambled start
  // comes more than 32 cycles after it. A start that has waited 32 cycles at the head with no
  // chip at all on the port lost its first chip to a slipped unit and an abort or a run start, so
  // we retire it. Chips on the port restart the wait, which keeps a start queued behind a running
  // capture.
  logic [WAIT_W-1:0] head_wait_q;

  assign head_retired = head_valid && (head_wait_q == WAIT_W'(STALE_WAIT))
      && !(|resampler_livecorr_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q <= '0;
    end else if (!head_valid || queue_pop || (|resampler_livecorr_valid)) begin
      head_wait_q <= '0;
    end else if (head_wait_q != WAIT_W'(STALE_WAIT)) begin
      head_wait_q <= head_wait_q + 1'b1;
    end
  end

  // s0: intake
  chip_t [1:0] chip_s0;
  logic  [1:0] valid_s0;
  logic  [1:0] periodic_start_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0          <= '0;
      periodic_start_s0 <= '0;
    end else begin
      valid_s0 <= resampler_livecorr_valid;
      for (int c = 0; c < 2; c++) begin
        periodic_start_s0[c] <= resampler_accumulator_valid[c]
            && resampler_accumulator_chip[c].capture_start;
      end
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
  assign head_taken = |start_s0;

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
      if (head_taken) begin
        code_length_q <= head.code_length;
      end
      if (valid_s0[1]) begin
        last_bin_q <= chip_s0[1].bin;
      end else if (valid_s0[0]) begin
        last_bin_q <= chip_s0[0].bin;
      end
    end
  end

  // s0: abandoned capture
  // Every chip of a capture comes before the first chip of the next one, so a chip that starts a
  // capture of either kind while a scrambled capture is still open means that the open one was
  // cut off by an abort or a run start. It gets no end, so it writes no bank and raises nothing,
  // and its sums go when the next scrambled capture starts.
  logic open_q;
  logic open_next;
  logic abandon_s0;

  always_comb begin
    open_next  = open_q;
    abandon_s0 = 1'b0;
    for (int c = 0; c < 2; c++) begin
      if (start_s0[c] || periodic_start_s0[c]) begin
        abandon_s0 = abandon_s0 || open_next;
        open_next  = start_s0[c];
      end
      if (valid_s0[c] && chip_s0[c].capture_end) begin
        open_next = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_next;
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
  logic       finished_old_s1;
  logic       finished_new_s1;
  logic       retired_stream;

  assign stream_busy = streams_started_q != streams_finished_q;
  assign head_start = head_valid && !head_started_q && !head_retired
      && (!stream_busy || head_taken);
  assign retired_stream = head_retired && head_started_q;
  assign arrival_start = !head_valid && queue_push && !stream_busy;
  assign keystream_start = head_start || arrival_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streams_started_q  <= '0;
      streams_finished_q <= '0;
      head_started_q     <= 1'b0;
      keystream_start_q  <= 1'b0;
    end else begin
      streams_started_q <= streams_started_q + 2'(keystream_start);
      streams_finished_q <= streams_finished_q + 2'(finished_old_s1) + 2'(finished_new_s1)
          + 2'(retired_stream);
      if (queue_pop) begin
        head_started_q <= 1'b0;
      end else if (keystream_start) begin
        head_started_q <= 1'b1;
      end
      keystream_start_q <= keystream_start;
    end
  end

  assign livecorr_keystream_start = keystream_start_q;

  // The stream that the start names goes with it
  logic [KS_POS_W-1:0] keystream_position_q;
  logic                keystream_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keystream_position_q <= '0;
      keystream_epoch_q    <= 1'b0;
    end else if (keystream_start) begin
      keystream_position_q <= head_start ? head.position : resampler_livecorr_start.position;
      keystream_epoch_q    <= head_start ? head.epoch : resampler_livecorr_start.epoch;
    end
  end

  assign livecorr_keystream_position = keystream_position_q;
  assign livecorr_keystream_epoch = keystream_epoch_q;

  // s1: chip, distance and the started capture's window
  logic         [              1:0]             valid_s1;
  logic         [              1:0]             start_s1;
  logic                                         abandon_s1;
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
      valid_s1   <= '0;
      start_s1   <= '0;
      abandon_s1 <= 1'b0;
      step_s1    <= '0;
    end else begin
      valid_s1   <= valid_s0;
      start_s1   <= start_s0;
      abandon_s1 <= abandon_s0;
      for (int c = 0; c < 2; c++) begin
        step_s1[c] <= valid_s0[c] ? STEP_W'(distance_s0[c]) : '0;
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_s1
    always_ff @(posedge clk) begin
      if (valid_s0[c]) begin
        end_s1[c]        <= chip_s0[c].capture_end;
        ontime_s1[c]     <= chip_s0[c].ontime;
        midchip_s1[c]    <= chip_s0[c].midchip;
        tag_s1[c]        <= chip_s0[c].tag;
        no_context_s1[c] <= chip_s0[c].no_context;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_taken) begin
      start_window_s1 <= head.window_start;
      start_burst_s1  <= head.burst_chips;
    end
  end

  // s1: which new line positions take a keystream chip
  // The chips of one capture bring one run of up to eight positions, split into zeros ahead of
  // the keystream and keystream chips. When chip 1 starts a capture, each chip has its own run.
  // The decisions work on copies of the two counters saturated at 16, exact for every compare
  // against eight positions, and the wide counters subtract with their upper part decremented
  // ahead and picked by the low part's borrow. The wide subtractions in series missed the clock.
  localparam int unsigned RUN_W = 4;
  localparam int unsigned SMALL_MAX = 16;
  localparam int unsigned SMALL_W = 5;
  localparam int unsigned WIDE_LIMIT = SMALL_MAX + 2 * STEP_MAX;

  typedef struct packed {
    logic [BURST_CHIPS_W-1:0] value;
    logic [SMALL_W-1:0]       saturated;
  } count_t;

  typedef struct packed {
    logic [RUN_W-1:0] zeros;
    logic [RUN_W-1:0] keys;
  } run_t;

  function automatic logic [SMALL_W-1:0] saturate(input logic [BURST_CHIPS_W-1:0] value);
    return (value >= BURST_CHIPS_W'(SMALL_MAX)) ? SMALL_W'(SMALL_MAX) : SMALL_W'(value);
  endfunction

  // value - amount for an amount of at most eight that never passes the value
  function automatic count_t subtract(input logic [BURST_CHIPS_W-1:0] value, input logic wide,
                                      input logic [RUN_W-1:0] amount);
    logic [SMALL_W:0] low;
    logic [BURST_CHIPS_W-SMALL_W-1:0] high;
    low  = {1'b0, value[SMALL_W-1:0]} - (SMALL_W + 1)'(amount);
    high = value[BURST_CHIPS_W-1:SMALL_W];
    if (low[SMALL_W]) begin
      high = high - 1'b1;
    end
    subtract.value = {high, low[SMALL_W-1:0]};
    subtract.saturated = (wide || low[SMALL_W-1:0] >= SMALL_W'(SMALL_MAX))
        ? SMALL_W'(SMALL_MAX) : low[SMALL_W-1:0];
  endfunction

  // Zeros first, then keystream chips, in a run of new positions
  function automatic run_t split_run(input logic [SMALL_W-1:0] lead,
                                     input logic [SMALL_W-1:0] remain,
                                     input logic [RUN_W-1:0] positions);
    split_run.zeros = (lead < SMALL_W'(positions)) ? RUN_W'(lead) : positions;
    split_run.keys  = positions - split_run.zeros;
    if (remain < SMALL_W'(split_run.keys)) begin
      split_run.keys = RUN_W'(remain);
    end
  endfunction

  logic   [    BIN_IDX_W-1:0]                    lead_q;
  logic   [BURST_CHIPS_W-1:0]                    remain_q;
  logic   [      SMALL_W-1:0]                    lead_small_q;
  logic   [      SMALL_W-1:0]                    remain_small_q;
  logic   [      SMALL_W-1:0]                    window_small_s1;
  logic   [      SMALL_W-1:0]                    burst_small_s1;
  logic                                          window_wide_s1;
  logic                                          burst_wide_s1;
  logic   [      SMALL_W-1:0]                    lead_small;
  logic   [      SMALL_W-1:0]                    remain_small;
  logic   [      SMALL_W-1:0]                    old_remain;
  logic   [        RUN_W-1:0]                    old_keys;
  logic                                          old_end;
  logic   [        RUN_W-1:0]                    new_keys;
  logic                                          new_end;
  logic   [        RUN_W-1:0]                    positions;
  run_t                                          joint_run;
  run_t                                          first_run;
  run_t                                          second_run;
  logic   [              1:0][STEP_MAX-1:0]      take_s1;
  logic   [              1:0][STEP_MAX-1:0][1:0] index_s1;
  logic   [              2:0]                    take_total_s1;
  count_t                                        lead_next;
  count_t                                        remain_next;

  always_ff @(posedge clk) begin
    if (head_taken) begin
      window_small_s1 <= saturate(BURST_CHIPS_W'(head.window_start));
      burst_small_s1  <= saturate(head.burst_chips);
      window_wide_s1  <= head.window_start >= BIN_IDX_W'(WIDE_LIMIT);
      burst_wide_s1   <= head.burst_chips >= BURST_CHIPS_W'(WIDE_LIMIT);
    end
  end

  // An abandoned capture takes no more keystream chips, because the next capture's stream may
  // already be on the port in its last cycle
  assign old_remain = abandon_s1 ? '0 : remain_small_q;
  assign lead_small = start_s1[0] ? window_small_s1 : lead_small_q;
  assign remain_small = start_s1[0] ? burst_small_s1 : old_remain;
  assign positions = RUN_W'(step_s1[0]) + RUN_W'(step_s1[1]);

  assign joint_run = split_run(lead_small, remain_small, positions);
  assign first_run = split_run(lead_small_q, old_remain, RUN_W'(step_s1[0]));
  assign second_run = split_run(window_small_s1, burst_small_s1, RUN_W'(step_s1[1]));

  always_comb begin
    for (int p = 0; p < STEP_MAX; p++) begin
      if (start_s1[1]) begin
        take_s1[0][p] = (RUN_W'(p) >= first_run.zeros)
            && (RUN_W'(p) < first_run.zeros + first_run.keys);
        take_s1[1][p] = (RUN_W'(p) >= second_run.zeros)
            && (RUN_W'(p) < second_run.zeros + second_run.keys);
        index_s1[0][p] = 2'(RUN_W'(p) - first_run.zeros);
        index_s1[1][p] = 2'(first_run.keys + RUN_W'(p) - second_run.zeros);
      end else begin
        take_s1[0][p] = (STEP_W'(p) < step_s1[0]) && (RUN_W'(p) >= joint_run.zeros)
            && (RUN_W'(p) < joint_run.zeros + joint_run.keys);
        take_s1[1][p] = (RUN_W'(step_s1[0]) + RUN_W'(p) >= joint_run.zeros)
            && (RUN_W'(step_s1[0]) + RUN_W'(p) < joint_run.zeros + joint_run.keys);
        index_s1[0][p] = 2'(RUN_W'(p) - joint_run.zeros);
        index_s1[1][p] = 2'(RUN_W'(step_s1[0]) + RUN_W'(p) - joint_run.zeros);
      end
    end
  end

  // A capture has taken its last keystream chip, or ended or was abandoned before it. The capture
  // that was running at the start of the cycle counts apart from one that starts in it.
  always_comb begin
    if (start_s1[1]) begin
      old_keys = first_run.keys;
      old_end  = valid_s1[0] && end_s1[0];
      new_keys = second_run.keys;
      new_end  = end_s1[1];
    end else if (start_s1[0]) begin
      old_keys = '0;
      old_end  = 1'b0;
      new_keys = joint_run.keys;
      new_end  = |(end_s1 & valid_s1);
    end else begin
      old_keys = joint_run.keys;
      old_end  = |(end_s1 & valid_s1);
      new_keys = '0;
      new_end  = 1'b0;
    end
    finished_old_s1 = (remain_small_q != '0)
        && ((remain_small_q == SMALL_W'(old_keys)) || old_end || abandon_s1);
    finished_new_s1 = (|start_s1) && (((burst_small_s1 != '0)
        && (burst_small_s1 == SMALL_W'(new_keys)))
        || (new_end && (burst_small_s1 != SMALL_W'(new_keys))));
  end

  assign take_total_s1 = start_s1[1] ? 3'(first_run.keys + second_run.keys) : 3'(joint_run.keys);

  // Counters after the cycle
  always_comb begin
    if (start_s1[1]) begin
      lead_next   = subtract(BURST_CHIPS_W'(start_window_s1), window_wide_s1, second_run.zeros);
      remain_next = subtract(start_burst_s1, burst_wide_s1, second_run.keys);
    end else if (start_s1[0]) begin
      lead_next   = subtract(BURST_CHIPS_W'(start_window_s1), window_wide_s1, joint_run.zeros);
      remain_next = subtract(start_burst_s1, burst_wide_s1, joint_run.keys);
    end else begin
      lead_next =
          subtract(BURST_CHIPS_W'(lead_q), lead_q >= BIN_IDX_W'(WIDE_LIMIT), joint_run.zeros);
      remain_next = subtract(remain_q, remain_q >= BURST_CHIPS_W'(WIDE_LIMIT), joint_run.keys);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q         <= '0;
      remain_q       <= '0;
      lead_small_q   <= '0;
      remain_small_q <= '0;
    end else if (|valid_s1) begin
      lead_q         <= BIN_IDX_W'(lead_next.value);
      remain_q       <= remain_next.value;
      lead_small_q   <= lead_next.saturated;
      remain_small_q <= remain_next.saturated;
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
      start_s2      <= start_s1;
      end_s2        <= end_s1 & valid_s1;
      step_s2       <= step_s1;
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
      chip_start_s3 <= '0;
      chip_end_s3   <= '0;
    end else begin
      chip_valid_s3 <= valid_s2;
      chip_start_s3 <= valid_s2 & start_s2;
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
