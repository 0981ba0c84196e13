// Formal harness of tbs_resampler_elastic: no chip lost or duplicated outside logged slip units,
// no two chips of one bank in a cycle, and every capture that ends delivers its end mark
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
    input logic [BIN_IDX_W-1:0] first_bin
);

  localparam int unsigned ID_W = CHIP_W;
  localparam int unsigned AGE_W = 6;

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

  // Stream of numbered chips
  // Every chip has a distinct id in its on-time I value, and periods are numbered across
  // captures so that a logged (period, bin) names one unit.
  logic [BIN_IDX_W-1:0] bin_q;
  logic bin_started_q = 1'b0;
  logic [ID_W-1:0] next_id_q = ID_W'(1);
  logic [PERIOD_W-1:0] period_q = '0;
  logic open_q = 1'b0;
  logic [TAG_W-1:0] tag_q = '0;

  logic [BIN_IDX_W-1:0] bin_next;
  logic [ID_W-1:0] id_next;
  logic [PERIOD_W-1:0] period_next;
  logic open_next;
  logic [TAG_W-1:0] tag_next;
  logic [CHIP_LANES-1:0] lane_end;
  logic [CHIP_LANES-1:0] lane_start;

  function automatic storage_e storage_of(input logic [BIN_IDX_W-1:0] bin);
    if ((CODE_LENGTH % 2 == 1) && bin == BIN_IDX_W'(CODE_LENGTH - 1)) begin
      return STORE_WRAP;
    end
    return bin[0] ? STORE_ODD : STORE_EVEN;
  endfunction

  always_comb begin
    logic [BIN_IDX_W-1:0] bin;
    bin = bin_started_q ? bin_q : first_bin;
    id_next = next_id_q;
    period_next = period_q;
    open_next = open_q;
    tag_next = tag_q;
    lane_end = '0;
    lane_start = '0;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      lanes[lane] = '0;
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
          lane_start[lane] = 1'b1;
        end
        lanes[lane].valid = 1'b1;
        lanes[lane].keep = open_next;
        lanes[lane].unit_first = (storage_of(bin) == STORE_WRAP) || !bin[0];
        lanes[lane].unit_pair = (storage_of(bin) != STORE_WRAP);
        lanes[lane].storage = storage_of(bin);
        lanes[lane].period = period_next;
        lanes[lane].chip.ontime.i = id_next;
        lanes[lane].chip.bin = bin;
        lanes[lane].chip.tag = tag_next;
        lanes[lane].chip.period_start = open_next && bin == '0;
        lanes[lane].chip.capture_start = lane_start[lane];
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
        id_next = id_next + 1'b1;
      end
    end
    bin_next = bin;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      bin_q <= bin_next;
      bin_started_q <= 1'b1;
      next_id_q <= id_next;
      period_q <= period_next;
      open_q <= open_next;
      tag_q <= tag_next;
    end
  end

  // Tracked chip: any one id, held from the first cycle
  logic [ID_W-1:0] tracked_id_q;
  logic tracked_seen_q = 1'b0;
  logic tracked_kept_q = 1'b0;
  logic [PERIOD_W-1:0] tracked_period_q;
  logic [BIN_IDX_W-1:0] tracked_unit_q;
  logic tracked_logged_q = 1'b0;
  logic tracked_out_q = 1'b0;
  logic [AGE_W-1:0] tracked_age_q = '0;

  logic tracked_key_q = 1'b0;
  logic [CHIP_LANES-1:0] lane_tracked;
  logic tracked_arrives;
  logic key_arrives;
  logic [PERIOD_W-1:0] tracked_period;
  logic [BIN_IDX_W-1:0] tracked_unit;
  logic tracked_kept;
  logic [1:0] out_tracked;
  logic [1:0] out_real;

  always_ff @(posedge clk) begin
    tracked_id_q <= tracked_id_q;
  end

  always_comb begin
    assume (tracked_id_q != '0);
    tracked_arrives = 1'b0;
    tracked_period = '0;
    tracked_unit = '0;
    tracked_kept = 1'b0;
    key_arrives = 1'b0;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      lane_tracked[lane] = lanes[lane].valid && lanes[lane].chip.ontime.i == tracked_id_q;
      if (lane_tracked[lane]) begin
        tracked_arrives = 1'b1;
        tracked_kept = lanes[lane].keep;
      end
      // The unit's key is known once its first chip arrives, which is the tracked chip
      // itself or the chip just before it, and its slip is logged after that
      if (lanes[lane].valid && lanes[lane].unit_first &&
          (lane_tracked[lane] ||
           (lanes[lane].unit_pair && lanes[lane].chip.ontime.i + 1'b1 == tracked_id_q))) begin
        key_arrives = 1'b1;
        tracked_period = lanes[lane].period;
        tracked_unit = lanes[lane].chip.bin;
      end
    end
    for (int index = 0; index < 2; index++) begin
      out_real[index] = out_valid[index] && out_chip[index].ontime.i != '0;
      out_tracked[index] = out_real[index] && out_chip[index].ontime.i == tracked_id_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_arrives) begin
      tracked_seen_q <= 1'b1;
      tracked_kept_q <= tracked_kept;
    end
    if (key_arrives && !tracked_key_q) begin
      tracked_key_q <= 1'b1;
      tracked_period_q <= tracked_period;
      tracked_unit_q <= tracked_unit;
    end
    if (tracked_key_q && slip.valid && slip.period == tracked_period_q &&
        slip.bin == tracked_unit_q) begin
      tracked_logged_q <= 1'b1;
    end
    if (out_tracked != '0) begin
      tracked_out_q <= 1'b1;
    end
    if (tracked_seen_q && tracked_age_q != '1) begin
      tracked_age_q <= tracked_age_q + 1'b1;
    end
  end

  // Order of real chips: ids rise strictly, so none is duplicated or overtaken
  logic [ID_W-1:0] last_out_q = '0;

  always_ff @(posedge clk) begin
    if (out_real[1]) begin
      last_out_q <= out_chip[1].ontime.i;
    end else if (out_real[0]) begin
      last_out_q <= out_chip[0].ontime.i;
    end
  end

  // Capture ends: every kept end leaves in order, once. We follow any one of them, the
  // end numbered tracked_end_q, from its arrival to its delivery.
  logic [3:0] ends_in_q = '0;
  logic [3:0] ends_out_q = '0;
  logic [3:0] tracked_end_q;
  logic end_arrived_q = 1'b0;
  logic end_left_q = 1'b0;
  logic [AGE_W-1:0] end_age_q = '0;
  logic [1:0] lane_ends_kept;
  logic [1:0] out_ends;
  logic end_arrives;
  logic end_leaves;

  always_comb begin
    lane_ends_kept = '0;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      lane_ends_kept = lane_ends_kept + 2'(lane_end[lane]);
    end
    out_ends = 2'(out_valid[0] && out_chip[0].capture_end) +
        2'(out_valid[1] && out_chip[1].capture_end);
    end_arrives = (lane_ends_kept != '0) && (tracked_end_q >= ends_in_q) &&
        (tracked_end_q < ends_in_q + 4'(lane_ends_kept));
    end_leaves = (out_ends != '0) && (tracked_end_q >= ends_out_q) &&
        (tracked_end_q < ends_out_q + 4'(out_ends));
  end

  always_ff @(posedge clk) begin
    tracked_end_q <= tracked_end_q;
    ends_in_q <= ends_in_q + 4'(lane_ends_kept);
    ends_out_q <= ends_out_q + 4'(out_ends);
    if (end_arrives) begin
      end_arrived_q <= 1'b1;
    end
    if (end_leaves) begin
      end_left_q <= 1'b1;
    end
    if (end_arrived_q && !end_left_q && end_age_q != '1) begin
      end_age_q <= end_age_q + 1'b1;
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

      // Real chips leave in strictly rising order
      if (out_real[0]) begin
        assert (out_chip[0].ontime.i > last_out_q);
      end
      if (out_real[1]) begin
        assert (out_chip[1].ontime.i > last_out_q);
        assert (!out_real[0] || out_chip[1].ontime.i > out_chip[0].ontime.i);
      end

      // A kept chip outside a logged unit leaves in time, and a logged one never leaves
      assert (!(tracked_seen_q && tracked_kept_q && !tracked_logged_q && !tracked_out_q &&
                tracked_age_q > AGE_W'(AGE_LIMIT)));
      assert (!(tracked_logged_q && (tracked_out_q || out_tracked != '0)));
      assert (!(tracked_seen_q && !tracked_kept_q && (tracked_out_q || out_tracked != '0)));

      // Spare end entries carry no data, and every kept end leaves in time, once
      if (out_valid[0] && !out_real[0]) begin
        assert (out_chip[0].capture_end && out_chip[0].midchip == '0);
      end
      if (out_valid[1] && !out_real[1]) begin
        assert (out_chip[1].capture_end && out_chip[1].midchip == '0);
      end
      assert (ends_out_q + 4'(out_ends) <= ends_in_q);
      assert (!(end_leaves && !end_arrived_q));
      assert (end_age_q <= AGE_W'(AGE_LIMIT));
    end
  end

  // Reachability of the cases that matter
  always_comb begin
    if (rst_n && !first_q) begin
      cover (slip.valid);
      cover (out_valid[0] && !out_real[0]);
      cover (tracked_logged_q && tracked_age_q > AGE_W'(4));
    end
  end

endmodule
