// Post-correlator lane array
//
// The control word of each pair request waits out the read latency, meets its bins in the root
// register and is copied with them by a registered fan-out tree into eight groups of sixteen
// lanes. The code window beside the lanes shifts under the group control, so it stays aligned
// with the bins, and loads the handover copy of the shadow window one cycle ahead of a code
// start. Each lane gets the window's next content and keeps its own copy of its two entries.
// The sums of a pass move into the holding bank, one register per lane, in the cycle after its
// last update, and the bank drains through lanes 0 and 1.
module tbs_postcorr_lane_array
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  lane_ctrl_t                       sequencer_lanes_ctrl,
    input  bin_t        [               1:0] accumulator_postcorr_read_ontime,
    input  bin_t        [               1:0] accumulator_postcorr_read_midchip,
    input  code_chip_e  [        WINDOW-1:0] loader_lanes_handover,
    output lane_ctrl_t                       lanes_dc_ctrl,
    output bin_t        [               1:0] lanes_dc_ontime,
    output bin_t        [               1:0] lanes_dc_midchip,
    input  logic        [CONTROL_COPIES-1:0] holding_lanes_shift_next,
    output logic                             lanes_holding_capture,
    output pass_desc_t                       lanes_holding_desc,
    output hold_entry_t [               1:0] lanes_holding_head
);

  localparam int unsigned ARRIVE = ACC_READ_LATENCY - 1;

  lane_ctrl_t  [ACC_READ_LATENCY-1:0]      delay_ctrl_q;
  bin_t        [                 1:0]      arrive_ontime;
  bin_t        [                 1:0]      arrive_midchip;
  lane_ctrl_t                              root_ctrl_q;
  bin_t        [                 1:0]      root_ontime_q;
  bin_t        [                 1:0]      root_midchip_q;
  lane_ctrl_t  [          GROUPS-1:0]      group_ctrl_q;
  bin_t        [          GROUPS-1:0][1:0] group_ontime_q;
  bin_t        [          GROUPS-1:0][1:0] group_midchip_q;
  logic        [          GROUPS-1:0]      group_handover_q;
  code_chip_e  [          WINDOW-1:0]      window_q;
  code_chip_e  [          WINDOW-1:0]      window_next;
  code_chip_e  [          WINDOW-1:0]      window_ahead;
  logic                                    capture_q;
  // Copies of the lane control flags, a tree of registers along the read latency. Synthesis
  // must not join them, or a single flop drives every lane again.
  (* keep *)lane_flags_t [     FEED_COPIES-1:0]      feed_flags_q;
  (* keep *)lane_flags_t [  CONTROL_COPIES-1:0]      root_flags_q;
  (* keep *)lane_flags_t [  CONTROL_COPIES-1:0]      group_flags_q;
  pass_desc_t                              capture_desc_q;

  // Read latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_ctrl_q <= '0;
    end else begin
      delay_ctrl_q[0] <= sequencer_lanes_ctrl;
      for (int stage = 1; stage < ACC_READ_LATENCY; stage++) begin
        delay_ctrl_q[stage] <= delay_ctrl_q[stage-1];
      end
    end
  end

  // Lane control copies
  // Four copies sit beside the last read latency stage, sixteen beside the root register and
  // sixteen beside the group registers, so no flop drives more than eight lane registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_flags_q  <= '0;
      root_flags_q  <= '0;
      group_flags_q <= '0;
    end else begin
      for (int copy = 0; copy < FEED_COPIES; copy++) begin
        feed_flags_q[copy].valid <= delay_ctrl_q[ARRIVE-1].valid;
        feed_flags_q[copy].first <= delay_ctrl_q[ARRIVE-1].first;
        feed_flags_q[copy].last  <= delay_ctrl_q[ARRIVE-1].last;
      end
      for (int copy = 0; copy < CONTROL_COPIES; copy++) begin
        root_flags_q[copy]  <= feed_flags_q[copy*FEED_COPIES/CONTROL_COPIES];
        group_flags_q[copy] <= root_flags_q[copy];
      end
    end
  end

  // Root register
  // The single bin N-1 of an odd code comes with a zero partner, which we force to zero here as
  // well so that a stale value can never reach the lanes or the DC sums.
  always_comb begin
    arrive_ontime  = accumulator_postcorr_read_ontime;
    arrive_midchip = accumulator_postcorr_read_midchip;
    if (delay_ctrl_q[ARRIVE].single) begin
      arrive_ontime[1]  = '0;
      arrive_midchip[1] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_ctrl_q <= '0;
    end else begin
      root_ctrl_q <= delay_ctrl_q[ARRIVE];
    end
  end

  always_ff @(posedge clk) begin
    if (delay_ctrl_q[ARRIVE].valid) begin
      root_ontime_q  <= arrive_ontime;
      root_midchip_q <= arrive_midchip;
    end
  end

  assign lanes_dc_ctrl    = root_ctrl_q;
  assign lanes_dc_ontime  = root_ontime_q;
  assign lanes_dc_midchip = root_midchip_q;

  // Fan-out to the lane groups
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_ctrl_q[group] <= '0;
      end else begin
        group_ctrl_q[group] <= root_ctrl_q;
      end
    end

    // Window load ahead of a code start, in step with the root register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_handover_q[group] <= 1'b0;
      end else begin
        group_handover_q[group] <= delay_ctrl_q[ARRIVE].valid && delay_ctrl_q[ARRIVE].code_start;
      end
    end

    always_ff @(posedge clk) begin
      if (root_ctrl_q.valid) begin
        group_ontime_q[group]  <= root_ontime_q;
        group_midchip_q[group] <= root_midchip_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
    end else begin
      capture_q <= group_ctrl_q[0].valid && group_ctrl_q[0].last;
    end
  end

  // Code window
  // Entry 0 holds the newest chip. Lane j takes entry j+1 for the even bin and entry j for the
  // odd bin, and a cycle of two bins shifts the window by two.
  for (genvar entry = 0; entry < WINDOW; entry++) begin : g_window
    localparam int unsigned GROUP = (entry == 0) ? 0 : (entry - 1) / GROUP_LANES;

    if (entry == 0) begin : g_newest
      assign window_next[entry] = group_ctrl_q[GROUP].single ? group_ctrl_q[GROUP].chip_a
          : group_ctrl_q[GROUP].chip_b;
    end else if (entry == 1) begin : g_second
      assign window_next[entry] = group_ctrl_q[GROUP].single ? window_q[0]
          : group_ctrl_q[GROUP].chip_a;
    end else begin : g_older
      assign window_next[entry] = group_ctrl_q[GROUP].single ? window_q[entry-1]
          : window_q[entry-2];
    end

    always_ff @(posedge clk) begin
      if (group_handover_q[GROUP]) begin
        window_q[entry] <= loader_lanes_handover[entry];
      end else if (group_ctrl_q[GROUP].valid) begin
        window_q[entry] <= window_next[entry];
      end
    end

    // Entry as it reads in the next cycle, for the lanes' copies
    always_comb begin
      if (group_handover_q[GROUP]) begin
        window_ahead[entry] = loader_lanes_handover[entry];
      end else if (group_ctrl_q[GROUP].valid) begin
        window_ahead[entry] = window_next[entry];
      end else begin
        window_ahead[entry] = window_q[entry];
      end
    end
  end

  // Lanes and holding bank
  // Each lane's holding register takes the one two lanes up as the bank drains.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned GROUP = lane / GROUP_LANES;
    localparam int unsigned COPY = lane / COPY_LANES;
    hold_entry_t hold_in;
    hold_entry_t hold_out;

    if (lane + 2 < LANES) begin : g_inner
      assign hold_in = g_lane[lane+2].hold_out;
    end else begin : g_top
      assign hold_in = '0;
    end

    tbs_postcorr_lane u_lane (
        .clk           (clk),
        .rst_n         (rst_n),
        .enable_next   (root_flags_q[COPY].valid),
        .restart_next  (root_flags_q[COPY].first),
        .chip_even_next(window_ahead[lane+1]),
        .chip_odd_next (window_ahead[lane]),
        .ontime        (group_ontime_q[GROUP]),
        .midchip       (group_midchip_q[GROUP]),
        .capture_next  (group_flags_q[COPY].valid && group_flags_q[COPY].last),
        .shift_next    (holding_lanes_shift_next[COPY]),
        .hold_in       (hold_in),
        .hold_out      (hold_out)
    );
  end

  assign lanes_holding_head[0] = g_lane[0].hold_out;
  assign lanes_holding_head[1] = g_lane[1].hold_out;

  // Pass end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_desc_q <= '0;
    end else if (group_ctrl_q[0].valid && group_ctrl_q[0].last) begin
      capture_desc_q <= group_ctrl_q[0].desc;
    end
  end

  assign lanes_holding_capture = capture_q;
  assign lanes_holding_desc    = capture_desc_q;

endmodule
