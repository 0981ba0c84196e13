// Early, prompt and late fingers of the tracking loops
//
// Chips of the resampler's stream enter a small FIFO from the first aligned chip of code phase 0
// on, and leave it paired with replica chips of slot 0, up to three a cycle while the replica is
// valid. Each pair adds its prompt, early and late terms to the period sums, and the sums of
// every complete period of N chips leave on fingers_loops_period, with the capture and run
// period of the period's last chip and whether any of its chips lay in a scrambled capture.
module tbs_tracking_fingers
  import tbs_pkg::*;
  import tbs_tracking_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   run_start,
    input  logic                                   enable,
    input  logic            [      CODE_LEN_W-1:0] code_length,
    input  track_chip_t     [      CHIP_LANES-1:0] resampler_tracking_chip,
    output logic                                   tracking_codegen_restart,
    output logic            [                 1:0] tracking_codegen_take,
    input  code_chip_e      [      CHIP_LANES-1:0] codegen_tracking_chip,
    input  logic                                   codegen_tracking_valid,
    output logic                                   fingers_loops_valid,
    output period_fingers_t                        fingers_loops_period,
    output capture_mark_t                          fingers_loops_capture,
    output logic            [RUN_PERIOD_LOW_W-1:0] fingers_loops_run_period,
    output logic                                   fingers_loops_scrambled
);

  localparam int unsigned PTR_W = $clog2(CHIP_FIFO_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned LANE_W = 2;

  typedef struct packed {
    chip_sample_t                ontime;
    chip_sample_t                midchip;
    logic                        scrambled;
    logic [RUN_PERIOD_LOW_W-1:0] run_period_low;
    capture_mark_t               capture;
  } chip_pair_t;

  typedef struct packed {
    logic [RUN_PERIOD_LOW_W-1:0] run_period_low;
    capture_mark_t               capture;
  } period_mark_t;

  function automatic logic signed [TERM_W-1:0] signed_term(input logic signed [CHIP_W-1:0] value,
                                                           input code_chip_e code);
    case (code)
      CHIP_PLUS:  return TERM_W'(value);
      CHIP_MINUS: return -TERM_W'(value);
      default:    return '0;
    endcase
  endfunction

  function automatic term_t chip_term(input chip_sample_t value, input code_chip_e code);
    term_t term;
    term.i = signed_term(value.i, code);
    term.q = signed_term(value.q, code);
    return term;
  endfunction

  // Flush while disabled, and on a run start
  // The clear comes late from control, so each register group gets a copy with gates of its own.
  localparam int unsigned CLEAR_COPIES = 9;

  logic                    clear;
  (* dont_touch *)
  logic [CLEAR_COPIES-1:0] clear_copy;
  logic                    enable_q;

  assign clear = run_start || !enable;
  assign clear_copy = {CLEAR_COPIES{clear}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable;
    end
  end

  // Replica restart
  // The engine restarts on a run start, and again when enable rises only if chips were taken
  // since, so a memory slot's start-up latency is normally spent long before the first period.
  logic engine_used_q;

  assign tracking_codegen_restart = run_start || (enable && !enable_q && engine_used_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_used_q <= 1'b0;
    end else if (tracking_codegen_restart) begin
      engine_used_q <= 1'b0;
    end else if (tracking_codegen_take != '0) begin
      engine_used_q <= 1'b1;
    end
  end

  // Input register
  // Chips are registered before the search, and each carries whether the loops were open in
  // its cycle, so a chip that arrived with a run start or while disabled is never taken.
  track_chip_t [CHIP_LANES-1:0] chip_in_q;
  logic                         open_in_q;
  logic                         accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_in_q <= '0;
      open_in_q <= 1'b0;
    end else begin
      chip_in_q <= resampler_tracking_chip;
      open_in_q <= !clear_copy[0];
    end
  end

  assign accept = open_in_q && !clear_copy[1];

  // Previous mid-chip value of the stream
  chip_sample_t last_midchip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_midchip_q <= '0;
    end else begin
      for (int lane = 0; lane < CHIP_LANES; lane++) begin
        if (chip_in_q[lane].valid) begin
          last_midchip_q <= chip_in_q[lane].midchip;
        end
      end
    end
  end

  // First period search
  logic                                      started_q;
  logic         [CHIP_LANES-1:0]             lane_start;
  logic         [CHIP_LANES-1:0]             lane_write;
  logic         [CHIP_LANES-1:0][LANE_W-1:0] write_offset;
  logic                                      start_found;
  logic         [    LANE_W-1:0]             start_lane;
  logic         [   COUNT_W-1:0]             write_count;
  chip_sample_t                              early_seed;

  always_comb begin
    start_found = 1'b0;
    start_lane  = '0;
    for (int lane = CHIP_LANES - 1; lane >= 0; lane--) begin
      lane_start[lane] = accept && !started_q && chip_in_q[lane].valid && chip_in_q[lane].aligned
          && chip_in_q[lane].code_phase == '0;
      if (lane_start[lane]) begin
        start_found = 1'b1;
        start_lane  = LANE_W'(lane);
      end
    end
  end

  always_comb begin
    write_count = '0;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      lane_write[lane] = accept && chip_in_q[lane].valid
          && (started_q || (start_found && LANE_W'(lane) >= start_lane));
      write_offset[lane] = started_q ? LANE_W'(lane) : LANE_W'(lane) - start_lane;
      write_count += COUNT_W'(lane_write[lane]);
    end
  end

  always_comb begin
    early_seed = last_midchip_q;
    for (int lane = 1; lane < CHIP_LANES; lane++) begin
      if (LANE_W'(lane) == start_lane) begin
        early_seed = chip_in_q[lane-1].midchip;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (clear_copy[2]) begin
      started_q <= 1'b0;
    end else if (start_found) begin
      started_q <= 1'b1;
    end
  end

  // Chip FIFO
  chip_pair_t               fifo_q      [CHIP_FIFO_DEPTH];
  logic       [  PTR_W-1:0] write_ptr_q;
  logic       [  PTR_W-1:0] read_ptr_q;
  logic       [COUNT_W-1:0] count_q;
  logic       [COUNT_W-1:0] read_count;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      if (lane_write[lane]) begin
        fifo_q[PTR_W'(write_ptr_q+PTR_W'(write_offset[lane]))] <= '{
            ontime: chip_in_q[lane].ontime,
            midchip: chip_in_q[lane].midchip,
            scrambled: chip_in_q[lane].scrambled,
            run_period_low: chip_in_q[lane].run_period_low,
            capture: chip_in_q[lane].capture
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear_copy[3]) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_W'(write_count);
      read_ptr_q  <= read_ptr_q + PTR_W'(read_count);
      count_q     <= count_q + write_count - read_count;
    end
  end

  // Pairing with the replica
  // A group of up to three chips may close one period and open the next, so each lane is
  // marked with the period it belongs to and the sums never wait at a boundary.
  logic         [CODE_LEN_W-1:0] position_q;
  logic         [CODE_LEN_W-1:0] chips_left;
  logic                          period_last;
  logic         [CHIP_LANES-1:0] lane_next;
  chip_sample_t                  early_q;
  chip_sample_t                  last_read_midchip;
  chip_pair_t   [CHIP_LANES-1:0] read_pair;
  chip_sample_t [CHIP_LANES-1:0] read_early;
  period_mark_t                  last_mark;

  assign chips_left = code_length - position_q;

  always_comb begin
    read_count = '0;
    if (!clear_copy[4] && codegen_tracking_valid) begin
      read_count = count_q;
      if (read_count > COUNT_W'(CHIP_LANES)) begin
        read_count = COUNT_W'(CHIP_LANES);
      end
    end
  end

  assign tracking_codegen_take = 2'(read_count);
  assign period_last = read_count != '0 && CODE_LEN_W'(read_count) >= chips_left;

  always_comb begin
    last_read_midchip = early_q;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      read_pair[lane] = fifo_q[PTR_W'(read_ptr_q+PTR_W'(lane))];
      lane_next[lane] = CODE_LEN_W'(lane) >= chips_left;
      if (COUNT_W'(lane + 1) == read_count) begin
        last_read_midchip = read_pair[lane].midchip;
      end
    end
    read_early[0] = early_q;
    for (int lane = 1; lane < CHIP_LANES; lane++) begin
      read_early[lane] = read_pair[lane-1].midchip;
    end
  end

  // Capture and run period of the chip that closes the period
  always_comb begin
    last_mark = '0;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      if (CODE_LEN_W'(lane + 1) == chips_left) begin
        last_mark.capture        = read_pair[lane].capture;
        last_mark.run_period_low = read_pair[lane].run_period_low;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      early_q    <= '0;
    end else if (clear_copy[5]) begin
      position_q <= '0;
    end else begin
      if (start_found) begin
        early_q <= early_seed;
      end else begin
        early_q <= last_read_midchip;
      end
      if (period_last) begin
        position_q <= CODE_LEN_W'(read_count) - chips_left;
      end else begin
        position_q <= position_q + CODE_LEN_W'(read_count);
      end
    end
  end

  // Stage 1: terms
  logic         [CHIP_LANES-1:0] term_valid_s1;
  logic         [CHIP_LANES-1:0] term_next_s1;
  logic                          last_s1;
  period_mark_t                  last_mark_s1;
  logic         [CHIP_LANES-1:0] scrambled_s1;
  term_t        [CHIP_LANES-1:0] prompt_s1;
  term_t        [CHIP_LANES-1:0] early_s1;
  term_t        [CHIP_LANES-1:0] late_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_s1 <= '0;
      last_s1       <= 1'b0;
    end else if (clear_copy[6]) begin
      term_valid_s1 <= '0;
      last_s1       <= 1'b0;
    end else begin
      for (int lane = 0; lane < CHIP_LANES; lane++) begin
        term_valid_s1[lane] <= COUNT_W'(lane) < read_count;
      end
      last_s1 <= period_last;
    end
  end

  always_ff @(posedge clk) begin
    if (period_last) begin
      last_mark_s1 <= last_mark;
    end
  end

  always_ff @(posedge clk) begin
    term_next_s1 <= lane_next;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      scrambled_s1[lane] <= read_pair[lane].scrambled;
      prompt_s1[lane] <= chip_term(read_pair[lane].ontime, codegen_tracking_chip[lane]);
      early_s1[lane] <= chip_term(read_early[lane], codegen_tracking_chip[lane]);
      late_s1[lane] <= chip_term(read_pair[lane].midchip, codegen_tracking_chip[lane]);
    end
  end

  // Stage 2: group sums, split at the period boundary
  logic            valid_s2;
  logic            last_s2;
  period_mark_t    last_mark_s2;
  logic            closing_scrambled_s2;
  logic            opening_scrambled_s2;
  period_fingers_t closing_s2;
  period_fingers_t opening_s2;

  function automatic period_value_t group_sum(input term_t [CHIP_LANES-1:0] terms,
                                              input logic [CHIP_LANES-1:0] select);
    logic signed   [GROUP_W-1:0] sum_i;
    logic signed   [GROUP_W-1:0] sum_q;
    period_value_t               sum;
    sum_i = '0;
    sum_q = '0;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      if (select[lane]) begin
        sum_i += GROUP_W'(terms[lane].i);
        sum_q += GROUP_W'(terms[lane].q);
      end
    end
    sum.i = PERIOD_FINGER_W'(sum_i);
    sum.q = PERIOD_FINGER_W'(sum_q);
    return sum;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else if (clear_copy[7]) begin
      valid_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else begin
      valid_s2 <= term_valid_s1[0];
      last_s2  <= last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (last_s1) begin
      last_mark_s2 <= last_mark_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid_s1[0]) begin
      closing_s2.prompt <= group_sum(prompt_s1, term_valid_s1 & ~term_next_s1);
      closing_s2.early <= group_sum(early_s1, term_valid_s1 & ~term_next_s1);
      closing_s2.late <= group_sum(late_s1, term_valid_s1 & ~term_next_s1);
      opening_s2.prompt <= group_sum(prompt_s1, term_valid_s1 & term_next_s1);
      opening_s2.early <= group_sum(early_s1, term_valid_s1 & term_next_s1);
      opening_s2.late <= group_sum(late_s1, term_valid_s1 & term_next_s1);
      closing_scrambled_s2 <= |(scrambled_s1 & term_valid_s1 & ~term_next_s1);
      opening_scrambled_s2 <= |(scrambled_s1 & term_valid_s1 & term_next_s1);
    end
  end

  // Stage 3: period sums
  period_fingers_t running_q;
  period_fingers_t running_next;
  logic            running_scrambled_q;
  logic            scrambled_next;

  function automatic period_value_t add_value(input period_value_t sum, input period_value_t group);
    period_value_t result;
    result.i = sum.i + group.i;
    result.q = sum.q + group.q;
    return result;
  endfunction

  assign running_next.prompt = add_value(running_q.prompt, closing_s2.prompt);
  assign running_next.early  = add_value(running_q.early, closing_s2.early);
  assign running_next.late   = add_value(running_q.late, closing_s2.late);
  assign scrambled_next      = running_scrambled_q || closing_scrambled_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q           <= '0;
      running_scrambled_q <= 1'b0;
      fingers_loops_valid <= 1'b0;
    end else if (clear_copy[8]) begin
      running_q           <= '0;
      running_scrambled_q <= 1'b0;
      fingers_loops_valid <= 1'b0;
    end else begin
      fingers_loops_valid <= valid_s2 && last_s2;
      if (valid_s2) begin
        running_q           <= last_s2 ? opening_s2 : running_next;
        running_scrambled_q <= last_s2 ? opening_scrambled_s2 : scrambled_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && last_s2) begin
      fingers_loops_period     <= running_next;
      fingers_loops_capture    <= last_mark_s2.capture;
      fingers_loops_run_period <= last_mark_s2.run_period_low;
      fingers_loops_scrambled  <= scrambled_next;
    end
  end

endmodule
