// Post-correlator holding bank drain and tap stream
//
// At the end of a pass all 128 lane sums move into the holding bank, which sits in the lanes,
// and we shift the bank down by two taps a cycle into a small output queue that feeds the tap
// stream. On the way a stage of its own adds the floor term and the carries the lane sums still
// owe. The shift enable is raised only when the queue is sure to have room, so the consumer's
// ready never fans out to the bank, and it is sent a cycle ahead because each lane registers
// its own copy. The sequencer keeps the queue from being overrun by its own count of taps owed.
module tbs_postcorr_holding
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             lanes_holding_capture,
    input  pass_desc_t                       lanes_holding_desc,
    input  hold_entry_t [               1:0] lanes_holding_head,
    output logic        [CONTROL_COPIES-1:0] holding_lanes_shift_next,
    input  tap_t                             dc_holding_ontime,
    input  tap_t                             dc_holding_midchip,
    output logic                             postcorr_compressor_valid,
    input  logic                             compressor_postcorr_ready,
    output tap_pair_t                        postcorr_compressor_taps,
    output logic                             holding_sequencer_tap_fire
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned TAP_PAIR_W = $bits(tap_pair_t);

  logic                           pop_q;
  logic       [   TRANSFER_W-1:0] remaining_q;
  logic       [   TRANSFER_W-1:0] remaining_next;
  logic       [   TRANSFER_W-2:0] transfer_q;
  // The floor sign is used at capture time only, from the incoming descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  pass_desc_t                     desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  tap_t                           floor_ontime_q;
  tap_t                           floor_midchip_q;
  logic                           floor_carry_q;
  logic                           capture;
  logic                           floor_applied;
  logic                           floor_negative;
  logic                           pop;
  logic                           pop_next;
  logic       [   TRANSFER_W-1:0] capture_transfers;
  logic       [ LANE_COUNT_W-1:0] upper_position;
  logic                           upper_valid;
  logic                           pass_end;
  tap_pair_t                      push_taps;
  logic                           push_valid_q;
  tap_pair_t                      push_taps_q;
  // The pop enables guarantee room, and the bound checker watches this
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [QUEUE_COUNT_W-1:0] queue_count;
  logic       [QUEUE_COUNT_W-1:0] queue_count_next;

  assign capture = lanes_holding_capture;
  assign floor_applied = lanes_holding_desc.floor_applied;
  assign floor_negative = lanes_holding_desc.floor_negative;
  assign pop = pop_q;
  assign capture_transfers = TRANSFER_W'((lanes_holding_desc.count + 1'b1) >> 1);

  // Floor term of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_ontime_q  <= '0;
      floor_midchip_q <= '0;
      floor_carry_q   <= 1'b0;
    end else if (capture) begin
      floor_ontime_q  <= floor_term(dc_holding_ontime, floor_applied, floor_negative);
      floor_midchip_q <= floor_term(dc_holding_midchip, floor_applied, floor_negative);
      floor_carry_q   <= floor_applied && floor_negative;
    end
  end

  // Drain counters
  assign remaining_next = capture ? capture_transfers : remaining_q - TRANSFER_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
    end else if (capture || pop) begin
      remaining_q <= remaining_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transfer_q <= '0;
    end else if (capture) begin
      transfer_q <= '0;
    end else if (pop) begin
      transfer_q <= transfer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= '0;
    end else if (capture) begin
      desc_q <= lanes_holding_desc;
    end
  end

  // Pop enables
  // A popped pair reaches the queue a cycle later, after the add stage, so the pair in that
  // stage counts as queued too
  assign queue_count_next = queue_count + QUEUE_COUNT_W'(push_valid_q) + QUEUE_COUNT_W'(pop)
      - QUEUE_COUNT_W'(holding_sequencer_tap_fire);
  // Each lane registers the pop for itself, so one net would reach 129 register pins. Every
  // eight lanes and pop_q get a copy of the pop with gates of its own instead.
  (* dont_touch *)
  logic [CONTROL_COPIES:0] pop_copy;

  for (genvar copy = 0; copy <= CONTROL_COPIES; copy++) begin : g_pop_copy
    assign pop_copy[copy] = (remaining_next != '0)
        && (queue_count_next < QUEUE_COUNT_W'(OUT_DEPTH));
  end

  assign pop_next = pop_copy[CONTROL_COPIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q <= '0;
    end else begin
      pop_q <= pop_next;
    end
  end

  // Pair leaving the bank
  assign upper_position = LANE_COUNT_W'({transfer_q, 1'b1});
  assign upper_valid = upper_position < desc_q.count;
  assign pass_end = (remaining_q == TRANSFER_W'(1));

  always_comb begin
    push_taps.ontime[0] = add_taps(
      lanes_holding_head[0].ontime,
      lanes_holding_head[0].ontime_carry,
      floor_ontime_q,
      floor_carry_q
    );
    push_taps.midchip[0] = add_taps(
      lanes_holding_head[0].midchip,
      lanes_holding_head[0].midchip_carry,
      floor_midchip_q,
      floor_carry_q
    );
    push_taps.ontime[1] = '0;
    push_taps.midchip[1] = '0;
    if (upper_valid) begin
      push_taps.ontime[1] = add_taps(
        lanes_holding_head[1].ontime,
        lanes_holding_head[1].ontime_carry,
        floor_ontime_q,
        floor_carry_q
      );
      push_taps.midchip[1] = add_taps(
        lanes_holding_head[1].midchip,
        lanes_holding_head[1].midchip_carry,
        floor_midchip_q,
        floor_carry_q
      );
    end
    push_taps.index = desc_q.base + BIN_IDX_W'({transfer_q, 1'b0});
    push_taps.upper_valid = upper_valid;
    push_taps.code = desc_q.code;
    push_taps.code_last = desc_q.code_last && pass_end;
    push_taps.capture_last = desc_q.capture_last && pass_end;
    push_taps.floor_applied = desc_q.floor_applied;
    push_taps.scrambled = 1'b0;
    push_taps.tag = desc_q.tag;
  end

  // Add stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      push_taps_q <= push_taps;
    end
  end

  // Output queue
  tbs_fifo #(
      .WIDTH(TAP_PAIR_W),
      .DEPTH(OUT_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid_q),
      .push_ready(queue_push_ready),
      .push_data (push_taps_q),
      .pop_valid (postcorr_compressor_valid),
      .pop_ready (compressor_postcorr_ready),
      .pop_data  (postcorr_compressor_taps),
      .count     (queue_count)
  );

  assign holding_sequencer_tap_fire = postcorr_compressor_valid && compressor_postcorr_ready;
  assign holding_lanes_shift_next   = pop_copy[CONTROL_COPIES-1:0];

endmodule
