// Formal harness of tbs_resampler_elastic: no chip lost, duplicated or reordered outside logged
// slip units, no two chips of one bank in a cycle, and every capture end delivered once
//
// We follow two chips, A and then a later B, and one capture end, each picked by a free input
// as it arrives. A chip is picked with its slip unit, at the unit's first chip, so that the
// unit's slip record is seen even when it leaves before the unit's second chip arrives. Every
// other chip carries zero, so the proof needs no chip numbers that could wrap. Each real chip
// has midchip.i set, which tells it apart from a spare end entry.
module tbs_resampler_elastic_formal
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CODE_LENGTH = 4,
    parameter int unsigned AGE_LIMIT = DEPTH + 5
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

  // Periods are numbered modulo 16 in the stream, 64 chips at N = 4, far more than a chip
  // can wait, so a logged (period, bin) names one unit while a followed chip is in flight.
  localparam int unsigned STREAM_PERIOD_W = 4;
  localparam int unsigned AGE_W = 5;
  localparam logic [CHIP_W-1:0] MARK_A = CHIP_W'(1);
  localparam logic [CHIP_W-1:0] MARK_B = CHIP_W'(2);

  numbered_chip_t [CHIP_LANES-1:0] lanes;
  chip_t [1:0] out_chip;
  logic [1:0] out_valid;
  capture_slip_t slip;

  tbs_resampler_elastic #(
      .DEPTH(DEPTH)
  ) u_elastic (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .numberer_elastic_chip      (lanes),
      .resampler_accumulator_chip (out_chip),
      .resampler_accumulator_valid(out_valid),
      .resampler_control_slip     (slip)
  );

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
  logic [STREAM_PERIOD_W-1:0] period_q = '0;
  logic open_q = 1'b0;
  logic [TAG_W-1:0] tag_q = '0;
  logic a_chosen_q = 1'b0;
  logic b_chosen_q = 1'b0;
  logic a_partner_q = 1'b0;
  logic b_partner_q = 1'b0;

  logic [BIN_IDX_W-1:0] bin_next;
  logic [STREAM_PERIOD_W-1:0] period_next;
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
  logic [CHIP_LANES-1:0][STREAM_PERIOD_W-1:0] lane_unit_period;
  logic [CHIP_LANES-1:0][BIN_IDX_W-1:0] lane_unit_bin;

  always_comb begin
    logic [BIN_IDX_W-1:0] bin;
    logic a_taken;
    logic b_taken;
    logic first;
    bin = bin_started_q ? bin_q : first_bin;
    period_next = period_q;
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
      lane_unit_period[lane] = '0;
      lane_unit_bin[lane] = '0;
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
        lanes[lane].period = PERIOD_W'(period_next);
        lanes[lane].chip.ontime.i = lane_a[lane] ? MARK_A : lane_b[lane] ? MARK_B : '0;
        lanes[lane].chip.midchip.i = CHIP_W'(1);
        lanes[lane].chip.bin = bin;
        lanes[lane].chip.tag = tag_next;
        lanes[lane].chip.period_start = open_next && bin == '0;
        lane_unit_period[lane] = period_next;
        lane_unit_bin[lane] = bin;
        if (bin == BIN_IDX_W'(CODE_LENGTH - 1)) begin
          if (open_next && end_choice) begin
            lanes[lane].chip.capture_end = 1'b1;
            lane_end[lane] = 1'b1;
            open_next = 1'b0;
          end
          period_next = period_next + 1'b1;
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
      period_q <= period_next;
      open_q <= open_next;
      tag_q <= tag_next;
      a_chosen_q <= a_taken_next;
      b_chosen_q <= b_taken_next;
      a_partner_q <= a_partner_next;
      b_partner_q <= b_partner_next;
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
    logic [STREAM_PERIOD_W-1:0] unit_period;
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
      input follow_t current, input logic [CHIP_LANES-1:0] unit_picked,
      input logic [CHIP_LANES-1:0] arrives, input numbered_chip_t [CHIP_LANES-1:0] stream,
      input logic [CHIP_LANES-1:0][STREAM_PERIOD_W-1:0] unit_period,
      input logic [CHIP_LANES-1:0][BIN_IDX_W-1:0] unit_bin, input capture_slip_t log_record,
      input logic [1:0] leaves);
    follow_t next;
    next = current;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      if (unit_picked[lane]) begin
        next.picked = 1'b1;
        next.unit_period = unit_period[lane];
        next.unit_bin = unit_bin[lane];
      end
      if (arrives[lane]) begin
        next.seen = 1'b1;
        next.kept = stream[lane].keep;
      end
    end
    if (current.picked && !current.left && log_record.valid &&
        log_record.period == PERIOD_W'(current.unit_period) && log_record.bin == current.unit_bin) begin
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
      a_q <= follow_next(a_q, unit_a, lane_a, lanes, lane_unit_period, lane_unit_bin, slip, out_a);
      b_q <= follow_next(b_q, unit_b, lane_b, lanes, lane_unit_period, lane_unit_bin, slip, out_b);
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
    end_arrives = (lane_end != '0);
    end_choose = end_arrives && pick_end && !end_chosen_q;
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
      if (end_chosen_q && !end_left_q && end_age_q != '1) begin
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

endmodule
