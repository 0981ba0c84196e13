// Assertions for tbs_resampler: elastic buffer conservation and banks, slip log, occupancy
module tbs_resampler_checker
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
#(
    parameter int unsigned DEPTH = ELASTIC_DEPTH
) (
    // Configurations and events come whole, and the checker reads only a few of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                            clk,
    input logic                            rst_n,
    input run_cfg_t                        control_run_cfg,
    input capture_cfg_t                    control_capture_cfg,
    input capture_start_t                  resampler_control_start,
    input capture_end_t                    resampler_control_end,
    input capture_mark_t                   resampler_control_dropped,
    input capture_mark_t                   resampler_control_aborted,
    input capture_slip_t                   resampler_control_slip,
    input capture_mark_t                   resampler_control_gap,
    input capture_clip_t                   resampler_control_clip,
    input chip_t          [           1:0] resampler_accumulator_chip,
    input logic           [           1:0] resampler_accumulator_valid,
    input acq_align_t                      acquisition_resampler_align,
    input track_chip_t    [CHIP_LANES-1:0] resampler_tracking_chip,
    input logic                            run_start_s0,
    input logic           [    STEP_W-1:0] run_step,
    input logic signed    [    RATE_W-1:0] run_rate,
    input logic                            instant_search,
    input logic                            fourth_instant,
    input logic           [CODE_LEN_W-1:0] code_length,
    input logic           [ BIN_IDX_W-1:0] numberer_bin,
    input logic           [ BIN_IDX_W-1:0] numberer_last_bin,
    input logic           [ BIN_IDX_W-1:0] numberer_distance,
    input logic                            numberer_run_start,
    input logic                            numberer_run_armed,
    input numbered_chip_t [CHIP_LANES-1:0] lanes,
    input numbered_chip_t [CHIP_LANES-1:0] judged_lanes,
    input logic           [CHIP_LANES-1:0] unit_start,
    input logic           [CHIP_LANES-1:0] judged_start,
    input logic           [CHIP_LANES-1:0] judged_admit,
    input logic           [CHIP_LANES-1:0] slip_valid,
    input logic           [           7:0] count,
    input logic                            reserved,
    input logic           [           7:0] free,
    input logic           [           1:0] pops,
    input logic                            youngest_stays,
    input logic                            log_overflow,
    input logic           [           1:0] out_mark_only,
    input storage_e       [           1:0] out_storage,
    input logic           [           7:0] read_ptr,
    input logic           [           7:0] write_ptr,
    input logic           [           7:0] stage_writes,
    input logic           [           7:0] stage_ptr_first,
    input logic           [           7:0] stage_ptr_second,
    input logic           [           7:0] stage_ptr_third,
    input logic           [           1:0] landed,
    input logic           [           1:0] partner,
    input logic           [           7:0] log_count,
    input numbered_chip_t                  intake_lanes               [                CHIP_LANES],
    input logic           [CHIP_LANES-1:0] intake_start,
    input logic           [CHIP_LANES-1:0] verdict,
    input elastic_entry_t                  entries                    [DEPTH + 2 * CHIP_LANES + 1],
    input elastic_entry_t                  stage_entries              [                CHIP_LANES]
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int unsigned ENTRIES = DEPTH + 2 * CHIP_LANES + 1;
  localparam int unsigned EXPECT_DEPTH = 64;
  localparam int unsigned EXPECT_W = $clog2(EXPECT_DEPTH);
  localparam int unsigned LOG_EXPECT_DEPTH = 16;
  localparam int unsigned LOG_EXPECT_W = $clog2(LOG_EXPECT_DEPTH);
  localparam logic [STEP_W-1:0] STEP_TWO = STEP_W'(2) << 32;

  typedef struct packed {
    chip_sample_t ontime;
    chip_sample_t midchip;
    logic [BIN_IDX_W-1:0] bin;
    logic [TAG_W-1:0] tag;
    storage_e storage;
  } chip_identity_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [PERIOD_W-1:0] period;
    logic [BIN_IDX_W-1:0] bin;
  } slip_identity_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chip_identity_t identity(input chip_t chip, input storage_e storage);
    identity.ontime = chip.ontime;
    identity.midchip = chip.midchip;
    identity.bin = chip.bin;
    identity.tag = chip.tag;
    identity.storage = storage;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [1:0] bank(input logic [BIN_IDX_W-1:0] bin,
                                      input logic [CODE_LEN_W-1:0] length);
    if (length[0] && (CODE_LEN_W'(bin) == length - 1'b1)) begin
      return 2'd2;
    end
    return {1'b0, bin[0]};
  endfunction

  // Expected chips: every kept chip outside a logged slip unit, in order
  chip_identity_t expect_q[EXPECT_DEPTH];
  logic [EXPECT_W-1:0] expect_head_q;
  logic [EXPECT_W:0] expect_count_q;
  logic unit_logged_q;
  logic [1:0] expect_taken;
  chip_identity_t expect_first;
  chip_identity_t expect_second;

  // Logged slip units, in order
  slip_identity_t log_expect_q[LOG_EXPECT_DEPTH];
  logic [LOG_EXPECT_W-1:0] log_head_q;
  logic [LOG_EXPECT_W:0] log_count_q;

  // Event valids and payloads
  logic [6:0] event_valid;
  logic payload_known;

  // Capture ends admitted and delivered
  logic [15:0] ends_in_q;
  logic [15:0] ends_out_q;
  logic [15:0] ends_held;
  logic [1:0] lane_ends;
  logic [1:0] out_ends;

  // Shared-reference occupancy
  mode_e run_mode_q;
  logic exact_run;
  logic exact_armed_q;

  assign expect_taken = {1'b0, resampler_accumulator_valid[0] && !out_mark_only[0]} +
      {1'b0, resampler_accumulator_valid[1] && !out_mark_only[1]};
  assign expect_first = expect_q[expect_head_q];
  assign expect_second = (resampler_accumulator_valid[0] && !out_mark_only[0]) ?
      expect_q[EXPECT_W'(expect_head_q + 1'b1)] : expect_q[expect_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_head_q  <= '0;
      expect_count_q <= '0;
      unit_logged_q  <= 1'b0;
    end else begin
      logic [EXPECT_W:0] held;
      logic logged;
      held   = expect_count_q - (EXPECT_W + 1)'(expect_taken);
      logged = unit_logged_q;
      for (int index = 0; index < CHIP_LANES; index++) begin
        if (judged_lanes[index].valid && judged_lanes[index].keep) begin
          if (judged_lanes[index].unit_first) begin
            logged = slip_valid[index];
          end
          if (!logged) begin
            expect_q[EXPECT_W'(expect_head_q+EXPECT_W'(expect_taken)+EXPECT_W'(held))] <= identity(
                judged_lanes[index].chip, judged_lanes[index].storage
            );
            held = held + 1'b1;
          end
        end else if (judged_lanes[index].valid && judged_lanes[index].unit_first) begin
          logged = 1'b0;
        end
      end
      unit_logged_q  <= logged;
      expect_count_q <= held;
      expect_head_q  <= EXPECT_W'(expect_head_q + EXPECT_W'(expect_taken));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_head_q  <= '0;
      log_count_q <= '0;
    end else begin
      logic [LOG_EXPECT_W:0] held;
      held = log_count_q - (LOG_EXPECT_W + 1)'(resampler_control_slip.valid);
      for (int index = 0; index < CHIP_LANES; index++) begin
        if (slip_valid[index]) begin
          log_expect_q[LOG_EXPECT_W'(log_head_q + LOG_EXPECT_W'(resampler_control_slip.valid) +
              LOG_EXPECT_W'(held))] <= '{
              judged_lanes[index].chip.tag,
              judged_lanes[index].period,
              judged_lanes[index].chip.bin
          };
          held = held + 1'b1;
        end
      end
      log_count_q <= held;
      log_head_q  <= LOG_EXPECT_W'(log_head_q + LOG_EXPECT_W'(resampler_control_slip.valid));
    end
  end

  assign event_valid = {
    resampler_control_start.valid,
    resampler_control_end.valid,
    resampler_control_dropped.valid,
    resampler_control_aborted.valid,
    resampler_control_slip.valid,
    resampler_control_gap.valid,
    resampler_control_clip.valid
  };

  always_comb begin
    payload_known = 1'b1;
    if (resampler_control_start.valid && $isunknown(resampler_control_start)) payload_known = 1'b0;
    if (resampler_control_end.valid && $isunknown(resampler_control_end)) payload_known = 1'b0;
    if (resampler_control_aborted.valid && $isunknown(resampler_control_aborted)) begin
      payload_known = 1'b0;
    end
    if (resampler_control_slip.valid && $isunknown(resampler_control_slip)) payload_known = 1'b0;
    if (resampler_control_gap.valid && $isunknown(resampler_control_gap)) payload_known = 1'b0;
    if (resampler_control_clip.valid && $isunknown(resampler_control_clip)) payload_known = 1'b0;
  end

  always_comb begin
    lane_ends = '0;
    for (int index = 0; index < CHIP_LANES; index++) begin
      lane_ends = lane_ends + 2'(judged_lanes[index].valid && judged_lanes[index].keep &&
                                  judged_lanes[index].chip.capture_end);
    end
    out_ends = 2'(resampler_accumulator_valid[0] && resampler_accumulator_chip[0].capture_end) +
        2'(resampler_accumulator_valid[1] && resampler_accumulator_chip[1].capture_end);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_in_q  <= '0;
      ends_out_q <= '0;
    end else begin
      ends_in_q  <= ends_in_q + 16'(lane_ends);
      ends_out_q <= ends_out_q + 16'(out_ends);
    end
  end

  // Known outputs
  chip_valid_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(resampler_accumulator_valid))
  else $error("tbs_resampler: unknown chip valid");

  chip_known_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_accumulator_valid[0] |-> !$isunknown(
      resampler_accumulator_chip[0]
  ))
  else $error("tbs_resampler: unknown chip 0 while valid");

  chip_second_known_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_accumulator_valid[1] |-> !$isunknown(
      resampler_accumulator_chip[1]
  ))
  else $error("tbs_resampler: unknown chip 1 while valid");

  events_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(event_valid))
  else $error("tbs_resampler: unknown event valid");

  event_payload_known_a :
  assert property (@(posedge clk) disable iff (!armed) payload_known)
  else $error("tbs_resampler: unknown payload of a valid event");

  // Chip pairs
  second_needs_first_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_accumulator_valid[1] |-> resampler_accumulator_valid[0])
  else $error("tbs_resampler: chip 1 valid without chip 0");

  pair_banks_differ_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_accumulator_valid == 2'b11 |-> out_storage[0] != out_storage[1])
  else
    $error(
        "tbs_resampler: bins %0d and %0d on one bank in one cycle",
        resampler_accumulator_chip[0].bin,
        resampler_accumulator_chip[1].bin
    );

  chip_range_a :
  assert property (@(posedge clk) disable iff (!armed) resampler_accumulator_valid[0] |-> $signed(
      resampler_accumulator_chip[0].ontime.i
  ) >= CHIP_W'(CHIP_MIN) && $signed(
      resampler_accumulator_chip[0].ontime.q
  ) >= CHIP_W'(CHIP_MIN) && $signed(
      resampler_accumulator_chip[0].midchip.i
  ) >= CHIP_W'(CHIP_MIN) && $signed(
      resampler_accumulator_chip[0].midchip.q
  ) >= CHIP_W'(CHIP_MIN))
  else $error("tbs_resampler: chip 0 value out of range");

  // Numbered chips: bin in range, bank as the bin and N say
  for (genvar index = 0; index < CHIP_LANES; index++) begin : g_lane
    lane_bank_a :
    assert property (@(posedge clk) disable iff (!armed)
        lanes[index].valid |-> CODE_LEN_W'(lanes[index].chip.bin) < code_length &&
        lanes[index].storage == storage_e'(bank(
        lanes[index].chip.bin, code_length
    )))
    else
      $error(
          "tbs_resampler: lane %0d bin %0d with bank %0d at N %0d",
          index,
          lanes[index].chip.bin,
          lanes[index].storage,
          code_length
      );
  end

  // Conservation: nothing lost, duplicated or reordered outside logged slip units
  first_chip_expected_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_accumulator_valid[0] && !out_mark_only[0] |->
      expect_count_q != '0 && identity(
      resampler_accumulator_chip[0], out_storage[0]
  ) == expect_first)
  else
    $error(
        "tbs_resampler: chip 0 (bin %0d) is not the next expected chip (bin %0d)",
        resampler_accumulator_chip[0].bin,
        expect_first.bin
    );

  second_chip_expected_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_accumulator_valid[1] && !out_mark_only[1] |->
      expect_count_q > (EXPECT_W + 1)'(resampler_accumulator_valid[0] && !out_mark_only[0]) &&
      identity(
      resampler_accumulator_chip[1], out_storage[1]
  ) == expect_second)
  else
    $error(
        "tbs_resampler: chip 1 (bin %0d) is not the next expected chip (bin %0d)",
        resampler_accumulator_chip[1].bin,
        expect_second.bin
    );

  expected_chips_leave_a :
  assert property (@(posedge clk) disable iff (!armed)
      expect_count_q != '0 |-> ##[0:ENTRIES+3] resampler_accumulator_valid[0])
  else $error("tbs_resampler: an admitted chip never left the elastic buffer");

  expected_bounded_a :
  assert property (@(posedge clk) disable iff (!armed)
      expect_count_q <= (EXPECT_W + 1)'(ENTRIES + 2 * CHIP_LANES))
  else $error("tbs_resampler: %0d chips expected, more than the buffer holds", expect_count_q);

  mark_entry_a :
  assert property (@(posedge clk) disable iff (!armed)
      (!(resampler_accumulator_valid[0] && out_mark_only[0]) ||
       (resampler_accumulator_chip[0].capture_end &&
        resampler_accumulator_chip[0].ontime == '0 && resampler_accumulator_chip[0].midchip == '0))
      &&
      (!(resampler_accumulator_valid[1] && out_mark_only[1]) ||
       (resampler_accumulator_chip[1].capture_end &&
        resampler_accumulator_chip[1].ontime == '0 && resampler_accumulator_chip[1].midchip == '0)))
  else $error("tbs_resampler: spare end entry carries data or no end mark");

  // Every capture end that entered reaches the accumulator once, slipped or not
  // The counts wrap, so we compare the ends held, which never exceed the entries, modulo 2^16.
  // A delivered end that never entered leaves fewer held than delivered, or wraps them past the
  // bound.
  assign ends_held = ends_in_q - ends_out_q;

  ends_not_invented_a :
  assert property (@(posedge clk) disable iff (!armed)
      16'(out_ends) <= ends_held && ends_held <= 16'(ENTRIES + 2 * CHIP_LANES))
  else $error("tbs_resampler: capture end delivered that never entered");

  ends_delivered_a :
  assert property (@(posedge clk) disable iff (!armed)
      ends_in_q != ends_out_q |-> ##[0:ENTRIES+5] out_ends != '0)
  else $error("tbs_resampler: a capture end never reached the accumulator");

  // Run arming
  // Control opens a run only after the last run's beat was reported, so a run-start beat never
  // meets an armed run and the numberer and the pattern need no case for it
  run_start_unarmed_a :
  assert property (@(posedge clk) disable iff (!armed) numberer_run_start |-> !numberer_run_armed)
  else $error("tbs_resampler: a run-start beat arrived while a run was armed");

  // Slip log
  slip_on_unit_a :
  assert property (@(posedge clk) disable iff (!armed)
      (!slip_valid[0] || (judged_lanes[0].valid && judged_lanes[0].keep && judged_lanes[0].unit_first)) &&
      (!slip_valid[1] || (judged_lanes[1].valid && judged_lanes[1].keep && judged_lanes[1].unit_first)) &&
      (!slip_valid[2] || (judged_lanes[2].valid && judged_lanes[2].keep && judged_lanes[2].unit_first)))
  else $error("tbs_resampler: slip logged on a chip that starts no kept unit");

  slip_logged_in_order_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_slip.valid |-> log_count_q != '0 &&
      {resampler_control_slip.tag, resampler_control_slip.period, resampler_control_slip.bin} ==
      log_expect_q[log_head_q])
  else
    $error(
        "tbs_resampler: slip event for bin %0d is not the oldest logged unit",
        resampler_control_slip.bin
    );

  slip_log_no_overflow_a :
  assert property (@(posedge clk) disable iff (!armed) !log_overflow)
  else $error("tbs_resampler: slip log overflow, a slip went unlogged");

  slip_log_drains_a :
  assert property (@(posedge clk) disable iff (!armed)
      log_count_q != '0 |-> ##[0:2] resampler_control_slip.valid)
  else $error("tbs_resampler: slip record held in the log");

  // Buffer occupancy
  count_bounded_a :
  assert property (@(posedge clk) disable iff (!armed) count + 8'(reserved) < 8'(ENTRIES))
  else $error("tbs_resampler: elastic buffer holds %0d entries, no spare left", count);

  youngest_stays_a :
  assert property (@(posedge clk) disable iff (!armed) youngest_stays == (count > 8'(pops)))
  else $error("tbs_resampler: youngest chip outlasts the departures wrongly");

  // Units judged a cycle ago fit beside what the buffer holds, with the spare entry left over,
  // whatever the cycle before them wrote
  logic [7:0] judged_take;

  always_comb begin
    judged_take = '0;
    for (int index = 0; index < CHIP_LANES; index++) begin
      if (judged_admit[index]) begin
        judged_take = judged_take + (judged_lanes[index].unit_pair ? 8'd2 : 8'd1);
      end
    end
  end

  judged_units_fit_a :
  assert property (@(posedge clk) disable iff (!armed) judged_take < free)
  else $error("tbs_resampler: %0d entries admitted with %0d free", judged_take, free);

  unit_start_agrees_a :
  assert property (@(posedge clk) disable iff (!armed) unit_start == judged_start)
  else $error("tbs_resampler: elastic buffer judged units on other lanes than it admits");

  admit_on_unit_a :
  assert property (@(posedge clk) disable iff (!armed) (judged_admit & ~unit_start) == '0)
  else $error("tbs_resampler: elastic buffer admitted a lane that starts no unit");

  // Ring pointers, the admission stage and the unit state
  function automatic logic [7:0] ring_offset(input logic [7:0] pointer, input logic [7:0] offset);
    logic [8:0] sum;
    sum = {1'b0, pointer} + {1'b0, offset};
    if (sum >= 9'(ENTRIES)) begin
      sum = sum - 9'(ENTRIES);
    end
    return sum[7:0];
  endfunction

  logic [7:0] landed_count;
  logic [7:0] write_expected;
  logic [CHIP_LANES-1:0][7:0] stage_ptr;
  logic [CHIP_LANES-1:0][7:0] stage_expected;

  assign landed_count = count - stage_writes;
  assign write_expected = ring_offset(read_ptr, count);
  assign stage_ptr = {stage_ptr_third, stage_ptr_second, stage_ptr_first};

  always_comb begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      stage_expected[index] = ring_offset(read_ptr, landed_count + 8'(index));
    end
  end

  ring_pointers_a :
  assert property (@(posedge clk) disable iff (!armed)
      read_ptr < 8'(ENTRIES) && write_ptr < 8'(ENTRIES) && write_ptr == write_expected)
  else
    $error(
        "tbs_resampler: elastic buffer pointers %0d and %0d disagree with %0d held",
        read_ptr,
        write_ptr,
        count
    );

  stage_landed_a :
  assert property (@(posedge clk) disable iff (!armed)
      stage_writes <= count && landed == ((landed_count >= 8'd2) ? 2'd2 : landed_count[1:0]))
  else $error("tbs_resampler: %0d staged and %0d landed of %0d held", stage_writes, landed, count);

  for (genvar index = 0; index < CHIP_LANES; index++) begin : g_stage
    stage_pointer_a :
    assert property (@(posedge clk) disable iff (!armed)
        8'(index) < stage_writes |-> stage_ptr[index] == stage_expected[index])
    else $error("tbs_resampler: staged chip %0d bound for entry %0d", index, stage_ptr[index]);
  end

  partner_state_a :
  assert property (@(posedge clk) disable iff (!armed) partner != 2'd3)
  else $error("tbs_resampler: elastic buffer partner state out of range");

  slip_log_count_a :
  assert property (@(posedge clk) disable iff (!armed) log_count <= 8'(SLIP_LOG_DEPTH))
  else $error("tbs_resampler: slip log holds %0d records", log_count);

  // Held entries oldest first, landed ones from the read pointer and then the stage
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  elastic_entry_t queue[ENTRIES];
  logic [ENTRIES-1:0] queue_held;
  logic [7:0] bank_repeats;
  logic [ENTRIES-1:0] queue_ok;

  always_comb begin
    bank_repeats = '0;
    for (int position = 0; position < ENTRIES; position++) begin
      queue_held[position] = 8'(position) < count;
      if (8'(position) < landed_count) begin
        queue[position] = entries[ENTRY_W'(ring_offset(read_ptr, 8'(position)))];
      end else if (position - int'(landed_count) < CHIP_LANES) begin
        queue[position] = stage_entries[position-int'(landed_count)];
      end else begin
        queue[position] = '0;
      end
    end
    for (int position = 0; position < ENTRIES; position++) begin
      queue_ok[position] = 1'b1;
      if (queue_held[position]) begin
        if (queue[position].mark_only &&
            CODE_LEN_W'(queue[position].chip.bin) != code_length - 1'b1) begin
          queue_ok[position] = 1'b0;
        end
        if (queue[position].chip.capture_start && !queue[position].mark_only &&
            queue[position].storage == STORE_ODD) begin
          queue_ok[position] = 1'b0;
        end
        if (position > 0 && queue[position].storage == queue[position-1].storage) begin
          bank_repeats = bank_repeats + 1'b1;
          if (!queue[position].chip.capture_start && !queue[position].mark_only) begin
            queue_ok[position] = 1'b0;
          end
        end
      end
    end
  end

  held_entries_a :
  assert property (@(posedge clk) disable iff (!armed) queue_ok == '1)
  else
    $error(
        "tbs_resampler: held entries %b break the bank order, a start mark or a spare's bin",
        ~queue_ok
    );

  partner_follows_first_a :
  assert property (@(posedge clk) disable iff (!armed)
      partner == 2'd1 && count != '0 |-> queue[ENTRY_W'(count-1'b1)].storage == STORE_EVEN &&
      !queue[ENTRY_W'(count-1'b1)].mark_only)
  else $error("tbs_resampler: a partner is reserved behind a chip that is not a unit's first");

  // Slip log against the occupancy. The bounds are proven at four entries and N = 4 and are
  // stated here for any depth at even N. At odd N the single-chip unit at the wrap adds unit
  // starts, and the log can hold a third record.
  logic [1:0] judged_slips;
  logic [1:0] intake_slip_count;
  logic [7:0] log_next;
  logic [7:0] log_after;
  logic [7:0] occupancy;

  always_comb begin
    judged_slips = '0;
    intake_slip_count = '0;
    for (int index = 0; index < CHIP_LANES; index++) begin
      judged_slips = judged_slips +
          2'(judged_start[index] && judged_lanes[index].keep && !judged_admit[index]);
      intake_slip_count = intake_slip_count + 2'(intake_lanes[index].valid &&
          intake_start[index] && intake_lanes[index].keep && !verdict[index]);
    end
    log_next  = log_count - 8'(log_count != '0) + 8'(judged_slips);
    log_after = log_next - 8'(log_next != '0) + 8'(intake_slip_count);
    occupancy = count + 8'(reserved) + bank_repeats;
  end

  slip_log_ahead_a :
  assert property (@(posedge clk) disable iff (!armed)
      !code_length[0] |-> log_count <= 8'd2 && log_next <= 8'd2 && log_after <= 8'd2)
  else
    $error(
        "tbs_resampler: slip log holds %0d records, %0d and %0d in the next cycles",
        log_count,
        log_next,
        log_after
    );

  slip_log_occupancy_a :
  assert property (@(posedge clk) disable iff (!armed)
      !code_length[0] |-> occupancy <= 8'(DEPTH + 1) &&
      8'(2) * log_count + occupancy <= 8'(DEPTH + 2) &&
      (occupancy + judged_take <= 8'(DEPTH) || log_count <= 8'd1))
  else
    $error(
        "tbs_resampler: slip log holds %0d records at occupancy %0d with %0d judged",
        log_count,
        occupancy,
        judged_take
    );

  // In shared-reference mode at step 2.0 chips come exactly two a cycle, so once the
  // buffer has been empty in the run it must never hold more than the pair in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_mode_q <= MODE_SHARED_REF;
    end else if (run_start_s0) begin
      run_mode_q <= control_run_cfg.mode;
    end
  end

  assign exact_run = (run_mode_q == MODE_SHARED_REF) && (run_step == STEP_TWO) && (run_rate == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exact_armed_q <= 1'b0;
    end else begin
      exact_armed_q <= exact_run && !run_start_s0 && (exact_armed_q || count == '0);
    end
  end

  shared_reference_share_a :
  assert property (@(posedge clk) disable iff (!armed) exact_armed_q |-> count <= 8'd2)
  else $error("tbs_resampler: %0d chips held at step 2.0 in shared-reference mode", count);

  // Timing NCO and numbering
  three_instants_a :
  assert property (@(posedge clk) disable iff (!armed) instant_search |-> !fourth_instant)
  else $error("tbs_resampler: a fourth chip instant in one beat, timing step below 4/3");

  bin_offset_in_code_a :
  assert property (@(posedge clk) disable iff (!armed)
      run_start_s0 && control_run_cfg.mode == MODE_TRACKING |->
      CODE_LEN_W'(control_capture_cfg.bin_offset) < control_run_cfg.code_length)
  else $error("tbs_resampler: bin offset %0d not below N", control_capture_cfg.bin_offset);

  // The numberer's aligned distance takes its wrap from this, not from the bin
  distance_to_last_bin_a :
  assert property (@(posedge clk) disable iff (!armed)
      numberer_distance == numberer_last_bin - numberer_bin)
  else
    $error(
        "tbs_resampler: numberer distance %0d with bin %0d and last bin %0d",
        numberer_distance,
        numberer_bin,
        numberer_last_bin
    );

  one_start_a :
  assert property (@(posedge clk) disable iff (!armed)
      !(resampler_control_start.valid && resampler_control_dropped.valid))
  else $error("tbs_resampler: a capture both started and dropped");

  clip_count_nonzero_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_clip.valid |-> resampler_control_clip.count != '0)
  else $error("tbs_resampler: clip event with a zero count");

  end_periods_a :
  assert property (@(posedge clk) disable iff (!armed)
      resampler_control_end.valid |-> resampler_control_end.periods_done != '0)
  else $error("tbs_resampler: capture end with no period done");

  // Alignment and the tracking copy
  align_delta_in_code_a :
  assert property (@(posedge clk) disable iff (!armed)
      acquisition_resampler_align.valid |->
      CODE_LEN_W'(acquisition_resampler_align.bin_delta) < code_length)
  else $error("tbs_resampler: bin delta %0d not below N", acquisition_resampler_align.bin_delta);

  // The tracking copy leaves a cycle after the lanes that code_length belongs to
  logic [CHIP_LANES-1:0] tracking_valid;
  logic [CHIP_LANES-1:0] tracking_aligned;
  logic [CHIP_LANES-1:0] tracking_phase_ok;
  logic [CODE_LEN_W-1:0] tracking_code_length_q;

  always_ff @(posedge clk) begin
    tracking_code_length_q <= code_length;
  end

  always_comb begin
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      tracking_valid[lane] = resampler_tracking_chip[lane].valid;
      tracking_aligned[lane] = resampler_tracking_chip[lane].aligned;
      tracking_phase_ok[lane] = !$isunknown(resampler_tracking_chip[lane]) &&
          CODE_LEN_W'(resampler_tracking_chip[lane].code_phase) < tracking_code_length_q;
    end
  end

  tracking_valid_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(tracking_valid))
  else $error("tbs_resampler: unknown tracking chip valid");

  for (genvar lane = 0; lane < CHIP_LANES; lane++) begin : g_tracking_lane
    tracking_phase_in_code_a :
    assert property (@(posedge clk) disable iff (!armed)
        tracking_valid[lane] |-> tracking_phase_ok[lane])
    else $error("tbs_resampler: tracking lane %0d unknown or its code phase not below N", lane);

    if (lane > 0) begin : g_later
      tracking_lanes_packed_a :
      assert property (@(posedge clk) disable iff (!armed)
          tracking_valid[lane] |-> tracking_valid[lane-1] &&
          tracking_aligned[lane] == tracking_aligned[lane-1])
      else $error("tbs_resampler: tracking lanes %0d and %0d disagree", lane - 1, lane);
    end
  end

endmodule
