// Formal harness of tbs_resampler_elastic: no chip lost, duplicated or reordered outside logged
// slip units, no two chips of one bank in a cycle, and every capture end delivered once
//
// We follow two chips, A and then a later B, and one capture end, each picked by a free input
// as it arrives. A chip is picked with its slip unit, at the unit's first chip, so that the
// unit's slip record is seen even when it leaves before the unit's second chip arrives. The
// unit's first chip carries the follower's mark in its period field, which only the slip log
// reads, so a record names exactly one unit. Every other chip carries zero, so the proof needs
// no chip or period numbers that could wrap. Each real chip has midchip.i set, which tells it
// apart from a spare end entry. The stream carries no chip of a scrambled capture and none without
// a context, so every chip leaves on one of the two valids, and we follow their union.
//
// The buffer judges a unit a cycle after it is offered and admits it in the next, so the
// followers watch the stream two cycles late, in the cycle of admission, and count ages from
// the offer. The invariants at the end tie the buffer's pointers, entries, judged lanes and
// slip log to the followed chips and ends, so that k-induction proves every property but the
// departure bound and the slip log's at depth four, and those two at depth eight.
module tbs_resampler_elastic_formal
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CODE_LENGTH = 4,
    parameter int unsigned AGE_OVER_DEPTH = 7,
    parameter int unsigned AGE_LIMIT = DEPTH + AGE_OVER_DEPTH,
    parameter int unsigned SLOT_AGE = 11,
    parameter int unsigned RECORD_AGE = 10
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          1:0] chips_in,
    input logic                 start_choice,
    input logic                 end_choice,
    input logic [          1:0] abort_before,
    input logic [BIN_IDX_W-1:0] first_bin,
    input logic                 pick_a,
    input logic [          1:0] pick_a_lane,
    input logic                 pick_a_partner,
    input logic                 pick_b,
    input logic [          1:0] pick_b_lane,
    input logic                 pick_b_partner,
    input logic                 pick_end
);

  localparam int unsigned AGE_W = 5;
  // Cycles from the offer to the admission
  localparam int unsigned AHEAD = 2;
  localparam logic [CHIP_W-1:0] MARK_A = CHIP_W'(1);
  localparam logic [CHIP_W-1:0] MARK_B = CHIP_W'(2);
  localparam logic [PERIOD_W-1:0] UNIT_A = PERIOD_W'(1);
  localparam logic [PERIOD_W-1:0] UNIT_B = PERIOD_W'(2);

  numbered_chip_t [CHIP_LANES-1:0] lanes;
  chip_t [1:0] out_chip;
  logic [1:0] out_valid;
  logic [1:0] out_accumulator_valid;
  logic [1:0] out_live_valid;
  capture_slip_t slip;

  tbs_resampler_elastic #(
      .DEPTH(DEPTH)
  ) u_elastic (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .numberer_elastic_chip      (lanes),
      .resampler_accumulator_chip (out_chip),
      .resampler_accumulator_valid(out_accumulator_valid),
      .resampler_livecorr_valid   (out_live_valid),
      .resampler_control_slip     (slip)
  );

  assign out_valid = out_accumulator_valid | out_live_valid;

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (first_q == !rst_n);
    assume (first_bin < BIN_IDX_W'(CODE_LENGTH));
  end

  function automatic storage_e storage_of(input logic [BIN_IDX_W-1:0] bin);
    if ((CODE_LENGTH % 2 == 1) && bin == BIN_IDX_W'(CODE_LENGTH - 1)) begin
      return STORE_WRAP;
    end
    return bin[0] ? STORE_ODD : STORE_EVEN;
  endfunction

  // Stream of numbered chips
  logic [BIN_IDX_W-1:0] bin_q;
  logic bin_started_q = 1'b0;
  logic open_q = 1'b0;
  logic [TAG_W-1:0] tag_q = '0;
  logic a_chosen_q = 1'b0;
  logic b_chosen_q = 1'b0;
  logic a_partner_q = 1'b0;
  logic b_partner_q = 1'b0;

  logic [BIN_IDX_W-1:0] bin_next;
  logic open_next;
  logic [TAG_W-1:0] tag_next;
  logic [CHIP_LANES-1:0] lane_end;
  logic [CHIP_LANES-1:0] lane_a;
  logic [CHIP_LANES-1:0] lane_b;
  logic [CHIP_LANES-1:0] unit_a;
  logic [CHIP_LANES-1:0] unit_b;
  logic a_partner_next;
  logic b_partner_next;
  logic a_taken_next;
  logic b_taken_next;
  logic [CHIP_LANES-1:0][BIN_IDX_W-1:0] lane_bin;

  always_comb begin
    logic [BIN_IDX_W-1:0] bin;
    logic a_taken;
    logic b_taken;
    logic first;
    bin = bin_started_q ? bin_q : first_bin;
    open_next = open_q;
    tag_next = tag_q;
    a_taken = a_chosen_q;
    b_taken = b_chosen_q;
    a_partner_next = a_partner_q;
    b_partner_next = b_partner_q;
    lane_end = '0;
    lane_a = '0;
    lane_b = '0;
    unit_a = '0;
    unit_b = '0;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      lanes[lane] = '0;
      lane_bin[lane] = '0;
      if (rst_n && lane < int'(chips_in)) begin
        // N is at least 3, so a cycle holds at most one bin 0 and one bin N-1, and one
        // choice of each kind per cycle covers every case. abort_before k cuts the open
        // capture ahead of lane k-1.
        if (open_next && abort_before == 2'(lane + 1)) begin
          open_next = 1'b0;
        end
        if (!open_next && bin == '0 && start_choice) begin
          open_next = 1'b1;
          tag_next = tag_next + 1'b1;
          lanes[lane].chip.capture_start = 1'b1;
        end

        // Followed chips, B always after A. A unit is picked at its first chip, and either
        // that chip or its partner, the next chip, is followed.
        first = (storage_of(bin) == STORE_WRAP) || !bin[0];
        if (a_partner_next) begin
          lane_a[lane]   = 1'b1;
          a_partner_next = 1'b0;
        end else if (b_partner_next) begin
          lane_b[lane]   = 1'b1;
          b_partner_next = 1'b0;
        end
        if (first && !a_taken && pick_a && pick_a_lane == 2'(lane)) begin
          unit_a[lane] = 1'b1;
          a_taken = 1'b1;
          if (pick_a_partner && storage_of(bin) != STORE_WRAP) begin
            a_partner_next = 1'b1;
          end else begin
            lane_a[lane] = 1'b1;
          end
        end else if (first && a_taken && !b_taken && pick_b && pick_b_lane == 2'(lane)) begin
          unit_b[lane] = 1'b1;
          b_taken = 1'b1;
          if (pick_b_partner && storage_of(bin) != STORE_WRAP) begin
            b_partner_next = 1'b1;
          end else begin
            lane_b[lane] = 1'b1;
          end
        end

        lanes[lane].valid = 1'b1;
        lanes[lane].keep = open_next;
        lanes[lane].unit_first = first;
        lanes[lane].unit_pair = (storage_of(bin) != STORE_WRAP);
        lanes[lane].storage = storage_of(bin);
        lanes[lane].period = unit_a[lane] ? UNIT_A : unit_b[lane] ? UNIT_B : '0;
        lanes[lane].chip.ontime.i = lane_a[lane] ? MARK_A : lane_b[lane] ? MARK_B : '0;
        lanes[lane].chip.midchip.i = CHIP_W'(1);
        lanes[lane].chip.bin = bin;
        lanes[lane].chip.tag = tag_next;
        lanes[lane].chip.period_start = open_next && bin == '0;
        lane_bin[lane] = bin;
        if (bin == BIN_IDX_W'(CODE_LENGTH - 1)) begin
          if (open_next && end_choice) begin
            lanes[lane].chip.capture_end = 1'b1;
            lane_end[lane] = 1'b1;
            open_next = 1'b0;
          end
          bin = '0;
        end else begin
          bin = bin + 1'b1;
        end
      end
    end
    bin_next = bin;
    a_taken_next = a_taken;
    b_taken_next = b_taken;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      bin_q <= bin_next;
      bin_started_q <= 1'b1;
      open_q <= open_next;
      tag_q <= tag_next;
      a_chosen_q <= a_taken_next;
      b_chosen_q <= b_taken_next;
      a_partner_q <= a_partner_next;
      b_partner_q <= b_partner_next;
    end
  end

  // The stream as the admission sees it, two cycles late. A state is the one before the lanes
  // of the same cycle.
  typedef struct packed {
    logic [BIN_IDX_W-1:0] bin;
    logic bin_started;
    logic open;
    logic a_chosen;
    logic b_chosen;
    logic a_partner;
    logic b_partner;
  } stream_state_t;

  typedef struct packed {
    numbered_chip_t [CHIP_LANES-1:0] lanes;
    logic [CHIP_LANES-1:0] lane_end;
    logic [CHIP_LANES-1:0] lane_a;
    logic [CHIP_LANES-1:0] lane_b;
    logic [CHIP_LANES-1:0] unit_a;
    logic [CHIP_LANES-1:0] unit_b;
    logic [CHIP_LANES-1:0][BIN_IDX_W-1:0] lane_bin;
    logic pick_end;
  } stream_view_t;

  stream_state_t state_now;
  stream_view_t  view_now;
  stream_state_t state_intake_q = '0;
  stream_state_t state_q = '0;
  stream_view_t  view_intake_q = '0;
  stream_view_t  view_q = '0;

  always_comb begin
    state_now = '{bin_q, bin_started_q, open_q, a_chosen_q, b_chosen_q, a_partner_q, b_partner_q};
    view_now  = '{lanes, lane_end, lane_a, lane_b, unit_a, unit_b, lane_bin, pick_end};
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      state_intake_q <= state_now;
      state_q <= state_intake_q;
      view_intake_q <= view_now;
      view_q <= view_intake_q;
    end
  end

  // Outputs seen by the followed chips
  logic [1:0] out_real;
  logic [1:0] out_a;
  logic [1:0] out_b;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      out_real[index] = out_valid[index] && out_chip[index].midchip.i == CHIP_W'(1);
      out_a[index] = out_real[index] && out_chip[index].ontime.i == MARK_A;
      out_b[index] = out_real[index] && out_chip[index].ontime.i == MARK_B;
    end
  end

  // Followed chip state: kept or not, its unit, whether that unit was logged, and whether it
  // has left
  typedef struct packed {
    logic picked;
    logic [BIN_IDX_W-1:0] unit_bin;
    logic seen;
    logic kept;
    logic logged;
    logic left;
    logic [AGE_W-1:0] age;
  } follow_t;

  follow_t a_q = '0;
  follow_t b_q = '0;

  function automatic follow_t follow_next(
      input follow_t current, input logic [PERIOD_W-1:0] mark,
      input logic [CHIP_LANES-1:0] unit_picked, input logic [CHIP_LANES-1:0] arrives,
      input numbered_chip_t [CHIP_LANES-1:0] stream,
      input logic [CHIP_LANES-1:0][BIN_IDX_W-1:0] unit_bin, input capture_slip_t log_record,
      input logic [1:0] leaves);
    follow_t next;
    next = current;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      if (unit_picked[lane]) begin
        next.picked   = 1'b1;
        next.unit_bin = unit_bin[lane];
      end
      if (arrives[lane]) begin
        next.seen = 1'b1;
        next.kept = stream[lane].keep;
        next.age  = AGE_W'(AHEAD);
      end
    end
    if (current.picked && !current.left && log_record.valid && log_record.period == mark &&
        log_record.bin == current.unit_bin) begin
      next.logged = 1'b1;
    end
    if (leaves != '0) begin
      next.left = 1'b1;
    end
    if (current.seen && current.age != '1) begin
      next.age = current.age + 1'b1;
    end
    return next;
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_q <= follow_next(
          a_q, UNIT_A, view_q.unit_a, view_q.lane_a, view_q.lanes, view_q.lane_bin, slip, out_a
      );
      b_q <= follow_next(
          b_q, UNIT_B, view_q.unit_b, view_q.lane_b, view_q.lanes, view_q.lane_bin, slip, out_b
      );
    end
  end

  // Capture ends: a count of those in flight, and one followed end
  localparam int unsigned ENDS_W = 4;

  logic [ENDS_W-1:0] ends_held_q = '0;
  logic end_chosen_q = 1'b0;
  logic end_left_q = 1'b0;
  logic [ENDS_W-1:0] end_ahead_q = '0;
  logic [AGE_W-1:0] end_age_q = '0;
  logic [1:0] out_ends;
  logic end_arrives;
  logic end_choose;
  logic end_leaves;
  logic [ENDS_W-1:0] ends_ahead;

  always_comb begin
    out_ends = 2'(out_valid[0] && out_chip[0].capture_end) +
        2'(out_valid[1] && out_chip[1].capture_end);
    end_arrives = (view_q.lane_end != '0);
    end_choose = end_arrives && view_q.pick_end && !end_chosen_q;
    ends_ahead = ends_held_q - ENDS_W'(out_ends);
    end_leaves = end_chosen_q && !end_left_q && (ENDS_W'(out_ends) > end_ahead_q);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      ends_held_q <= ends_held_q + ENDS_W'(end_arrives) - ENDS_W'(out_ends);
      if (end_choose) begin
        end_chosen_q <= 1'b1;
        end_ahead_q  <= ends_ahead;
      end else if (end_chosen_q && !end_left_q) begin
        end_ahead_q <= end_ahead_q - ENDS_W'(out_ends);
      end
      if (end_leaves) begin
        end_left_q <= 1'b1;
      end
      if (end_choose) begin
        end_age_q <= AGE_W'(AHEAD);
      end else if (end_chosen_q && !end_left_q && end_age_q != '1) begin
        end_age_q <= end_age_q + 1'b1;
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n && !first_q) begin
      // Two chips of one cycle never share a bank
      if (out_valid == 2'b11) begin
        assert (storage_of(out_chip[0].bin) != storage_of(out_chip[1].bin));
      end
      assert (!out_valid[1] || out_valid[0]);

      // A kept chip outside a logged unit leaves in time and once, and no other chip leaves
`ifndef NO_DEPARTURE_BOUND
      assert (!(a_q.seen && a_q.kept && !a_q.logged && !a_q.left && a_q.age > AGE_W'(AGE_LIMIT)));
      assert (!(b_q.seen && b_q.kept && !b_q.logged && !b_q.left && b_q.age > AGE_W'(AGE_LIMIT)));
`endif
      assert (out_a != 2'b11 && out_b != 2'b11);
      assert (!(out_a != '0 && (a_q.left || a_q.logged || !a_q.seen || !a_q.kept)));
      assert (!(out_b != '0 && (b_q.left || b_q.logged || !b_q.seen || !b_q.kept)));

      // A leaves ahead of B
      assert (!(out_a != '0 && b_q.left));
      assert (!(out_a[1] && out_b[0]));

      // Spare end entries carry no data
      if (out_valid[0] && !out_real[0]) begin
        assert (out_chip[0].capture_end && out_chip[0].midchip == '0 && out_chip[0].ontime == '0);
      end
      if (out_valid[1] && !out_real[1]) begin
        assert (out_chip[1].capture_end && out_chip[1].midchip == '0 && out_chip[1].ontime == '0);
      end

      // Every kept end leaves in time and in order, and no end is invented
      assert (ENDS_W'(out_ends) <= ends_held_q);
      assert (end_age_q <= AGE_W'(AGE_LIMIT));
    end
  end

  // Reachability of the cases that matter
  always_comb begin
    if (rst_n && !first_q) begin
      cover (slip.valid);
      cover (out_valid[0] && !out_real[0]);
      cover (a_q.logged && b_q.left);
      cover (out_a[0] && out_b[1]);
      cover (end_leaves && end_age_q > AGE_W'(1));
    end
  end

  // Invariants
  // The buffer's queue is read oldest first: landed entries from the read pointer, then the
  // chips admitted in the previous cycle, which still sit in the stage. Slots 0 and 1 are the
  // two output registers, slot 2 onwards the queue.
  localparam int unsigned ENTRIES = DEPTH + 2 * CHIP_LANES + 1;
  localparam int unsigned SLOTS = ENTRIES + 2;
  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned LOG_DEPTH = SLIP_LOG_DEPTH;
  localparam int unsigned LOG_PTR_W = $clog2(LOG_DEPTH);
  localparam int unsigned RECORDS = LOG_DEPTH + 1;
  localparam logic [1:0] PARTNER_NONE = 2'd0;
  localparam logic [1:0] PARTNER_ADMIT = 2'd1;
  localparam logic [1:0] PARTNER_SLIP = 2'd2;

  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] landed;
  logic [1:0] stage_writes;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic [1:0] partner;
  logic reserved;
  elastic_entry_t queue[ENTRIES];
  logic [PTR_W-1:0] queue_index[ENTRIES];
  logic [ENTRIES-1:0] queue_held;
  chip_t slot_chip[SLOTS];
  logic [SLOTS-1:0] slot_held;
  logic [SLOTS-1:0] slot_a;
  logic [SLOTS-1:0] slot_b;
  logic [SLOTS-1:0] slot_end;
  logic [SLOTS-1:0] slot_followed_end;
  logic [ENDS_W-1:0] ends_total;
  logic [COUNT_W-1:0] bank_repeats;

  function automatic logic [PTR_W-1:0] ring_offset(input logic [PTR_W-1:0] pointer,
                                                   input int unsigned offset);
    int unsigned sum;
    sum = int'(pointer) + offset;
    if (sum >= ENTRIES) begin
      sum = sum - ENTRIES;
    end
    return PTR_W'(sum);
  endfunction

  logic [COUNT_W-1:0] judged_take;

  always_comb begin
    judged_take = '0;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      if (u_elastic.judged_admit_q[lane]) begin
        judged_take = judged_take + (u_elastic.judged_lane[lane].unit_pair ? 2'd2 : 2'd1);
      end
    end
  end

  logic [1:0] judged_slips;

  always_comb begin
    judged_slips = '0;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      if (u_elastic.judged_start_q[lane] && u_elastic.judged_lane[lane].keep &&
          !u_elastic.judged_admit_q[lane]) begin
        judged_slips = judged_slips + 1'b1;
      end
    end
  end

  // Slip records after the judged lanes' slips and then after the intake lanes' slips, and the
  // occupancy: held entries, the reservation and the neighbours of one bank
  logic [1:0] intake_slips;
  int log_next;
  int log_after;
  int occupancy;

  always_comb begin
    intake_slips = '0;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      if (u_elastic.intake_valid_q[lane] && u_elastic.intake_start_q[lane] &&
          u_elastic.intake_chip_q[lane].keep && !u_elastic.verdict[lane]) begin
        intake_slips = intake_slips + 1'b1;
      end
    end
    log_next  = int'(u_elastic.log_count_q) - int'(u_elastic.log_pop) + int'(judged_slips);
    log_after = log_next - int'(log_next != 0) + int'(intake_slips);
    occupancy = int'(count) + int'(reserved) + int'(bank_repeats);
  end

  assign count = u_elastic.count_q;
  assign stage_writes = u_elastic.stage_writes_q;
  assign landed = count - COUNT_W'(stage_writes);
  assign read_ptr = u_elastic.read_ptr_q;
  assign write_ptr = u_elastic.write_ptr_q;
  assign partner = u_elastic.partner_q;
  assign reserved = (partner == PARTNER_ADMIT);

  always_comb begin
    for (int position = 0; position < ENTRIES; position++) begin
      queue_index[position] = ring_offset(read_ptr, position);
      queue_held[position]  = COUNT_W'(position) < count;
      if (COUNT_W'(position) < landed) begin
        queue[position] = u_elastic.entry_q[queue_index[position]];
      end else if (position - int'(landed) < CHIP_LANES) begin
        queue[position] = u_elastic.stage_data[position-int'(landed)];
      end else begin
        queue[position] = '0;
      end
    end

    slot_chip[0] = out_chip[0];
    slot_chip[1] = out_chip[1];
    slot_held[0] = out_valid[0];
    slot_held[1] = out_valid[1];
    for (int position = 0; position < ENTRIES; position++) begin
      slot_chip[position+2] = queue[position].chip;
      slot_held[position+2] = queue_held[position];
    end

    bank_repeats = '0;
    for (int position = 1; position < ENTRIES; position++) begin
      if (queue_held[position] && queue[position].storage == queue[position-1].storage) begin
        bank_repeats = bank_repeats + 1'b1;
      end
    end

    ends_total = '0;
    slot_followed_end = '0;
    for (int index = 0; index < SLOTS; index++) begin
      slot_a[index] = slot_held[index] && slot_chip[index].midchip.i == CHIP_W'(1) &&
          slot_chip[index].ontime.i == MARK_A;
      slot_b[index] = slot_held[index] && slot_chip[index].midchip.i == CHIP_W'(1) &&
          slot_chip[index].ontime.i == MARK_B;
      slot_end[index] = slot_held[index] && slot_chip[index].capture_end;
      slot_followed_end[index] = slot_end[index] && ends_total == end_ahead_q;
      ends_total = ends_total + ENDS_W'(slot_end[index]);
    end
  end

  // Slip records in flight, oldest first: the one on the output, then the log
  capture_slip_t record[RECORDS];
  logic [RECORDS-1:0] record_a;
  logic [RECORDS-1:0] record_b;

  logic [LOG_PTR_W-1:0] record_slot[LOG_DEPTH];

  always_comb begin
    record[0] = slip;
    for (int position = 0; position < LOG_DEPTH; position++) begin
      record_slot[position] = u_elastic.log_head_q + LOG_PTR_W'(position);
      record[position+1].valid = position < int'(u_elastic.log_count_q);
      record[position+1].tag = u_elastic.log_q[record_slot[position]].tag;
      record[position+1].period = u_elastic.log_q[record_slot[position]].period;
      record[position+1].bin = u_elastic.log_q[record_slot[position]].bin;
    end
    for (int index = 0; index < RECORDS; index++) begin
      record_a[index] = record[index].valid && record[index].period == UNIT_A;
      record_b[index] = record[index].valid && record[index].period == UNIT_B;
    end
  end

  // Lanes of one cycle as the stream makes them: packed, consecutive bins from the state before
  // them, each lane's unit and bank from its bin, and the state after them
  function automatic logic view_ok(input numbered_chip_t [CHIP_LANES-1:0] view,
                                   input stream_state_t ahead, input stream_state_t behind);
    logic result;
    logic [BIN_IDX_W-1:0] bin;
    logic started;
    result = 1'b1;
    bin = ahead.bin;
    started = ahead.bin_started;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      if (view[lane].valid) begin
        if (lane > 0 && !view[lane-1].valid) begin
          result = 1'b0;
        end
        if (started && view[lane].chip.bin != bin) begin
          result = 1'b0;
        end
        if (view[lane].chip.bin >= BIN_IDX_W'(CODE_LENGTH) || view[lane].unit_first != (storage_of(
                view[lane].chip.bin
            ) != STORE_ODD) || view[lane].unit_pair != (storage_of(
                view[lane].chip.bin
            ) != STORE_WRAP) || view[lane].storage != storage_of(
                view[lane].chip.bin
            )) begin
          result = 1'b0;
        end
        started = 1'b1;
        bin = (view[lane].chip.bin == BIN_IDX_W'(CODE_LENGTH - 1)) ? '0 :
            view[lane].chip.bin + 1'b1;
      end
    end
    if ((started && !behind.bin_started) || (started && behind.bin != bin)) begin
      result = 1'b0;
    end
    return result;
  endfunction

  function automatic logic at_most_one(input logic [SLOTS-1:0] flags);
    return (flags & (flags - 1'b1)) == '0;
  endfunction

  function automatic logic none_after(input logic [SLOTS-1:0] later,
                                      input logic [SLOTS-1:0] earlier);
    // No flag of later sits at or before a flag of earlier
    logic result;
    result = 1'b1;
    for (int index = 0; index < SLOTS; index++) begin
      for (int other = index; other < SLOTS; other++) begin
        if (later[index] && earlier[other]) begin
          result = 1'b0;
        end
      end
    end
    return result;
  endfunction

  always_comb begin
    if (rst_n && !first_q) begin
      // Pointers, counts and the stage
      assert (read_ptr < PTR_W'(ENTRIES) && write_ptr < PTR_W'(ENTRIES));
      assert (write_ptr == ring_offset(read_ptr, int'(count)));
      assert (int'(count) + int'(reserved) < ENTRIES);
      assert (partner != 2'd3);
      assert (COUNT_W'(stage_writes) <= count);
      assert (int'(u_elastic.log_count_q) <= LOG_DEPTH);
      assert (u_elastic.landed_q == ((landed >= COUNT_W'(2)) ? 2'd2 : landed[1:0]));
      assert (u_elastic.youngest_stays == (count > COUNT_W'(u_elastic.pops)));
      // The judged units fit, and with the held chips they stay within four entries of the
      // depth, the most that one cycle of three lanes adds unseen by the judgement
      assert (judged_take < u_elastic.free);
      assert (int'(count) + int'(reserved) + int'(judged_take) <= DEPTH + 4);
`ifndef NO_DEPARTURE_BOUND
      assert (int'(count) + int'(reserved) + int'(judged_take) <= DEPTH + 3);
      assert (int'(count) + int'(reserved) <= DEPTH + 1);
`endif
      assert (u_elastic.judged_start_q == u_elastic.unit_start);
      assert ((u_elastic.judged_admit_q & ~u_elastic.unit_start) == '0);
      // No chip without a context ever entered, so every slip record is reported
      for (int index = 0; index < CHIP_LANES; index++) begin
        assert (!(u_elastic.intake_valid_q[index] && u_elastic.intake_chip_q[index].chip.no_context));
        assert (!(u_elastic.judged_valid_q[index] && u_elastic.judged_chip_q[index].chip.no_context));
      end
      for (int position = 0; position < LOG_DEPTH; position++) begin
        assert (!(position < int'(u_elastic.log_count_q) &&
                  u_elastic.log_q[record_slot[position]].no_context));
      end
      for (int index = 0; index < CHIP_LANES; index++) begin
        if (2'(index) < stage_writes) begin
          assert (u_elastic.stage_ptr_q[index] == ring_offset(read_ptr, int'(landed) + index));
        end
      end

      // Entries: the bank follows the bin, and a chip is real or a bare end mark
      for (int position = 0; position < ENTRIES; position++) begin
        if (queue_held[position]) begin
          assert (queue[position].chip.bin < BIN_IDX_W'(CODE_LENGTH));
          assert (queue[position].storage == storage_of(queue[position].chip.bin));
          assert (queue[position].chip.midchip.i == CHIP_W'(1) ||
                  (queue[position].chip.capture_end && queue[position].chip.midchip == '0 &&
                   queue[position].chip.ontime == '0 &&
                   queue[position].chip.bin == BIN_IDX_W'(CODE_LENGTH - 1)));
        end
      end

      // Neighbours of one bank leave in separate cycles. They meet only where a capture starts,
      // on an even chip, or at a spare end entry.
      for (int position = 0; position < ENTRIES; position++) begin
        if (queue_held[position] && queue[position].chip.midchip.i == CHIP_W'(1)) begin
          assert (!queue[position].chip.capture_start || queue[position].storage == STORE_EVEN);
          if (position > 0 && queue[position].storage == queue[position-1].storage) begin
            assert (queue[position].chip.capture_start);
          end
        end
      end

      // The last two chips written
      if (count != '0) begin
        assert (u_elastic.tail_storage_q == queue[count-1'b1].storage);
      end
      if (count >= COUNT_W'(2)) begin
        assert (u_elastic.tail_split_q == (queue[count-2'd2].storage != queue[count-1].storage));
      end

      // Units and the youngest chip of an open capture. A reserved partner follows the first
      // chip of its unit, which stays the youngest until it leaves.
      if (partner == PARTNER_ADMIT && count != '0) begin
        assert (queue[count-1'b1].storage == STORE_EVEN &&
                queue[count-1'b1].chip.midchip.i == CHIP_W'(1));
      end
      assert (!state_q.bin_started || state_q.bin < BIN_IDX_W'(CODE_LENGTH));
      if (!state_q.bin_started) begin
        assert (count == '0 && partner == PARTNER_NONE && !u_elastic.has_chip_q &&
                u_elastic.log_count_q == '0 && !slip.valid && out_valid == '0 && !state_q.open);
      end
      assert ((partner != PARTNER_NONE) == (state_q.bin_started && state_q.bin[0] && state_q.open));

      // Judged and intake lanes hold the stream of one and two cycles back, and the intake
      // knows the pair that the stream has open
      for (int lane = 0; lane < CHIP_LANES; lane++) begin
        assert (u_elastic.intake_valid_q[lane] == view_intake_q.lanes[lane].valid);
        assert (u_elastic.judged_valid_q[lane] == view_q.lanes[lane].valid);
        if (view_intake_q.lanes[lane].valid) begin
          assert (u_elastic.intake_lane[lane] == view_intake_q.lanes[lane]);
        end
        if (view_q.lanes[lane].valid) begin
          assert (u_elastic.judged_lane[lane] == view_q.lanes[lane]);
        end
      end
      assert (u_elastic.intake_open_q == (bin_started_q && bin_q[0] && open_q));
      assert (view_ok(view_q.lanes, state_q, state_intake_q));
      assert (view_ok(view_intake_q.lanes, state_intake_q, state_now));
      if (state_q.open && u_elastic.has_chip_q && count != '0) begin
        assert (!queue[count-1'b1].chip.capture_end &&
                queue[count-1'b1].chip.midchip.i == CHIP_W'(1));
        assert (queue[count-1'b1].storage != STORE_EVEN || partner == PARTNER_ADMIT);
      end

      // Capture ends in flight and the followed one
      assert (ends_held_q == ends_total);
      if (end_chosen_q && !end_left_q) begin
        assert (slot_followed_end != '0);
        for (int index = 0; index < SLOTS; index++) begin
          if (slot_followed_end[index]) begin
            assert (int'(end_age_q) + index <= SLOT_AGE);
          end
        end
      end
      if (!end_chosen_q) begin
        assert (!end_left_q && end_age_q == '0);
      end

      // Followed chips
      assert (at_most_one(slot_a) && at_most_one(slot_b) && none_after(slot_b, slot_a));
      if (slot_a != '0) begin
        assert (a_q.seen && a_q.kept && !a_q.left && !a_q.logged && record_a == '0);
      end
      if (slot_b != '0) begin
        assert (b_q.seen && b_q.kept && !b_q.left && !b_q.logged && record_b == '0);
      end
      if (!state_q.a_chosen) begin
        assert (a_q == '0 && !state_q.a_partner && record_a == '0 && !state_q.b_chosen);
      end else begin
        assert (a_q.picked);
      end
      if (!state_q.b_chosen) begin
        assert (b_q == '0 && !state_q.b_partner && record_b == '0);
      end else begin
        assert (b_q.picked && !state_q.a_partner);
      end
      assert (a_q.picked == (a_q.seen || state_q.a_partner) && !(a_q.seen && state_q.a_partner));
      assert (b_q.picked == (b_q.seen || state_q.b_partner) && !(b_q.seen && state_q.b_partner));
      assert (a_q.seen || (!a_q.kept && !a_q.left && a_q.age == '0));
      assert (b_q.seen || (!b_q.kept && !b_q.left && b_q.age == '0));
      assert (!a_q.left || (a_q.kept && !a_q.logged));
      assert (!b_q.left || (b_q.kept && !b_q.logged));
      if (state_q.a_partner || state_q.b_partner) begin
        assert (state_q.bin_started && state_q.bin[0] && !(state_q.a_partner && state_q.b_partner));
      end
      if (state_q.a_partner) begin
        assert (!state_q.b_chosen);
        if (partner == PARTNER_ADMIT) begin
          assert (record_a == '0 && !a_q.logged);
        end
      end
      if (state_q.b_partner) begin
        if (partner == PARTNER_ADMIT) begin
          assert (record_b == '0 && !b_q.logged);
        end
      end
      if (b_q.left) begin
        assert (slot_a == '0);
      end

`ifndef NO_DEPARTURE_BOUND
      // The slip log keeps every record
      assert (!u_elastic.log_overflow && u_elastic.log_count_q <= 3);
      assert (int'(u_elastic.log_count_q) + int'(judged_slips) <= 4);

      // A slip burst needs a high occupancy, which drains while the log empties, so the log
      // holds at most two records and one while the occupancy is high. These close the
      // induction.
      assert (bank_repeats <= 1);
      assert (u_elastic.log_count_q <= 2 && log_next <= 2 && log_after <= 2);
      assert (occupancy <= 5 && 2 * int'(u_elastic.log_count_q) + occupancy <= 6);
      assert (occupancy + int'(judged_take) <= 4 || u_elastic.log_count_q <= 1);

      // A followed chip is in the buffer, or its unit's record is in the log, and either one
      // leaves early enough that the chip has gone or been logged in time
      assert (record_a == '0 || (at_most_one(SLOTS'(record_a)) && !a_q.logged && !a_q.left));
      assert (record_b == '0 || (at_most_one(SLOTS'(record_b)) && !b_q.logged && !b_q.left));
      if (a_q.seen && a_q.kept && !a_q.left && !a_q.logged) begin
        assert (slot_a != '0 || record_a != '0);
      end
      if (b_q.seen && b_q.kept && !b_q.left && !b_q.logged) begin
        assert (slot_b != '0 || record_b != '0);
      end
      if (state_q.a_partner && partner == PARTNER_SLIP) begin
        assert (record_a != '0 || a_q.logged);
      end
      if (state_q.b_partner && partner == PARTNER_SLIP) begin
        assert (record_b != '0 || b_q.logged);
      end
      for (int index = 0; index < SLOTS; index++) begin
        if (slot_a[index]) begin
          assert (int'(a_q.age) + index <= SLOT_AGE);
        end
        if (slot_b[index]) begin
          assert (int'(b_q.age) + index <= SLOT_AGE);
        end
      end
      for (int index = 0; index < RECORDS; index++) begin
        if (record_a[index]) begin
          assert (record[index].bin == a_q.unit_bin && int'(a_q.age) + index <= RECORD_AGE);
        end
        if (record_b[index]) begin
          assert (record[index].bin == b_q.unit_bin && int'(b_q.age) + index <= RECORD_AGE);
        end
      end
`endif
    end
  end

endmodule
