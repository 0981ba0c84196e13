// Assertions for tbs_compressor
module tbs_compressor_checker
  import tbs_pkg::*;
  import tbs_compressor_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input capture_cfg_t     [CONTEXTS-1:0] control_ctx_cfg,
    input logic                            postcorr_compressor_valid,
    input logic                            compressor_postcorr_ready,
    input tap_pair_t                       postcorr_compressor_taps,
    input logic                            compressor_readout_valid,
    input logic                            readout_compressor_ready,
    input payload_beat_t                   compressor_readout_beat,
    input logic                            compressor_firstpath_noise_valid,
    input noise_result_t                   compressor_firstpath_noise,
    input logic             [         4:0] raw_fill,
    input logic                            raw_pad,
    input logic             [         2:0] emit_left,
    input logic                            back_advance,
    input logic                            pair_pop,
    // The head pair comes whole, and only its marks and lanes 2 and 3 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input compressor_pair_t                pair_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            pair_block,
    input logic                            exp_valid,
    input logic                            delay_valid,
    input logic                            delay_half,
    input logic                            half_valid,
    input logic                            half_full,
    input logic                            front_active,
    input logic                            front_empty,
    input logic             [         3:0] delay_count,
    input logic                            back_valid,
    input logic                            stats_push,
    input logic                            stats_push_ready,
    input logic                            packer_code_last,
    input logic                            stats_valid,
    input logic                            packer_pair_valid,
    input logic                            packer_pair_block,
    input logic                            packer_take,
    input logic                            packer_out_free
);

  // Checks begin at the first reset
  logic reset_seen;
  logic armed;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  localparam longint unsigned NOISE_LATENCY_MAX = 64;

  // Known handshakes
  handshake_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {
        postcorr_compressor_valid,
        compressor_postcorr_ready,
        compressor_readout_valid,
        readout_compressor_ready,
        compressor_firstpath_noise_valid
      }
  ))
  else $error("tbs_compressor: unknown handshake");

  beat_known_a :
  assert property (@(posedge clk) disable iff (!armed) compressor_readout_valid |-> !$isunknown(
      compressor_readout_beat
  ))
  else $error("tbs_compressor: unknown beat while valid");

  // Nothing is offered or taken in reset
  // Checked from the first reset the checker has seen. A reset that is already low when the
  // simulation starts has had no falling edge, so the flops only take it at a clock edge.
  idle_in_reset_a :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !compressor_readout_valid && !compressor_postcorr_ready
      && !compressor_firstpath_noise_valid)
  else $error("tbs_compressor: handshake open during reset");

  // Both streams hold an offer until it is taken
  taps_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_compressor_valid && !compressor_postcorr_ready
      |=> postcorr_compressor_valid && $stable(
      postcorr_compressor_taps
  ))
  else $error("tbs_compressor: tap pair withdrawn or changed before it was taken");

  beat_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      compressor_readout_valid && !readout_compressor_ready
      |=> compressor_readout_valid && $stable(
      compressor_readout_beat
  ))
  else $error("tbs_compressor: beat withdrawn or changed before it was taken");

  // Statistics only on a code's last beat, capture_last only with code_last
  stats_on_last_beat_a :
  assert property (@(posedge clk) disable iff (!armed)
      compressor_readout_valid && !compressor_readout_beat.code_last
      |-> compressor_readout_beat.noise_mean == '0 && compressor_readout_beat.peak_power == '0)
  else $error("tbs_compressor: statistics on a beat that does not end a code");

  capture_last_ends_code_a :
  assert property (@(posedge clk) disable iff (!armed)
      compressor_readout_valid && compressor_readout_beat.capture_last
      |-> compressor_readout_beat.code_last)
  else $error("tbs_compressor: capture_last without code_last");

  // Packer state in range
  // Pairs and pads enter while the hold keeps at most one beat, so it never passes 18 slices
  raw_fill_bounded_a :
  assert property (@(posedge clk) disable iff (!armed) raw_fill <= 5'(PAIR_DATA_W / 16))
  else $error("tbs_compressor: raw hold past a half-chip pair");

  emit_bounded_a :
  assert property (@(posedge clk) disable iff (!armed) emit_left <= 3'(BLOCK_GROUP_BEATS))
  else $error("tbs_compressor: more than a block queued for emission");

  // A block-float pair leaves the delay line only with its exponent
  block_has_exponent_a :
  assert property (@(posedge clk) disable iff (!armed)
      pair_pop && pair_block |-> exp_valid && back_advance)
  else $error("tbs_compressor: block pair released without its exponent");

  // Tap spacing
  // Every pair keeps the spacing of its context, and chip spacing leaves lanes 2 and 3 empty.
  spacing_of_context_a :
  assert property (@(posedge clk) disable iff (!armed)
      pair_pop |-> pair_head.spacing == control_ctx_cfg[pair_head.tag].tap_spacing)
  else $error("tbs_compressor: pair spacing differs from its context");

  chip_lanes_empty_a :
  assert property (@(posedge clk) disable iff (!armed)
      pair_pop && pair_head.spacing == SPACING_CHIP |-> pair_head.tap[3:2] == '0
      && pair_head.tap_exp[3:2] == '0)
  else $error("tbs_compressor: taps in lanes 2 or 3 of a chip-spacing pair");

  // The shorter delay line of lanes 2 and 3 never holds a half-chip pair back
  half_line_in_step_a :
  assert property (@(posedge clk) disable iff (!armed) delay_valid && delay_half |-> half_valid)
  else $error("tbs_compressor: half-chip lanes behind their pair");

  // Block tap counts
  // Pairs of a block are counted as they leave the delay line: eight in chip spacing and four
  // in half-chip spacing make a whole block of 16 taps, and only a code's last block is shorter.
  int unsigned block_pairs;
  int unsigned block_limit;

  assign block_limit = (pair_head.spacing == SPACING_HALF) ? BLOCK_PAIRS_HALF : BLOCK_PAIRS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_pairs <= 0;
    end else if (pair_pop && pair_block) begin
      block_pairs <= pair_head.block_last ? 0 : block_pairs + 1;
    end
  end

  block_length_a :
  assert property (@(posedge clk) disable iff (!armed)
      pair_pop && pair_block |-> block_pairs < block_limit
      && pair_head.block_last == (pair_head.code_last || block_pairs + 1 == block_limit))
  else
    $error(
        "tbs_compressor: block pair %0d of %0d, block_last %0d",
        block_pairs + 1,
        block_limit,
        pair_head.block_last
    );

  block_starts_code_a :
  assert property (@(posedge clk) disable iff (!armed)
      pair_pop && pair_block && pair_head.index == '0 |-> block_pairs == 0)
  else $error("tbs_compressor: a code's first block does not start with the code");

  // Input ready
  // The compressor holds the taps back only for raw output, after the readout has refused a
  // beat until it has drained, and for the two short waits below. Per-tap float otherwise
  // takes a pair every cycle.
  logic backlog_q;
  logic raw_entering;
  logic empty;

  assign empty = front_empty && delay_count == '0 && !back_valid && emit_left == '0
      && raw_fill == '0 && !raw_pad && !compressor_readout_valid;

  assign raw_entering = postcorr_compressor_valid && compressor_postcorr_ready
      && control_ctx_cfg[postcorr_compressor_taps.tag].format == FORMAT_RAW;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_q <= 1'b0;
    end else if (raw_entering || (compressor_readout_valid && !readout_compressor_ready)
                 || raw_fill != '0 || raw_pad) begin
      backlog_q <= 1'b1;
    end else if (empty) begin
      backlog_q <= 1'b0;
    end
  end

  // Short waits
  // A block's last pair is taken only as the previous group's last beat leaves, and any other
  // pair only once the whole group has left, so after a short last block the back stops for up
  // to three cycles. And where half-chip pairs follow chip-spacing block floats, the five-entry
  // line of lanes 2 and 3 can fill while its oldest pair still waits behind chip pairs in the
  // main line. Either stop reaches the input ready within two cycles.
  localparam int unsigned WAIT_REACH = 2;
  localparam int unsigned WAIT_W = 3;

  logic emit_wait;
  logic half_wait;
  logic [WAIT_W-1:0] emit_wait_cycles_q;
  logic [WAIT_W-1:0] emit_wait_limit;
  logic [1:0] since_wait_q;
  logic wait_recent;

  assign emit_wait = packer_pair_valid && !packer_take && emit_left != '0 && raw_fill == '0
      && !raw_pad;
  assign half_wait = half_full && delay_valid && !delay_half;
  assign emit_wait_limit = packer_pair_block ? WAIT_W'(BLOCK_GROUP_BEATS - 1)
      : WAIT_W'(BLOCK_GROUP_BEATS);
  assign wait_recent = since_wait_q < 2'(WAIT_REACH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_wait_cycles_q <= '0;
      since_wait_q <= 2'(WAIT_REACH);
    end else begin
      if (!emit_wait) begin
        emit_wait_cycles_q <= '0;
      end else if (packer_out_free) begin
        emit_wait_cycles_q <= emit_wait_cycles_q + 1'b1;
      end
      if (emit_wait || half_wait) begin
        since_wait_q <= '0;
      end else if (wait_recent) begin
        since_wait_q <= since_wait_q + 1'b1;
      end
    end
  end

  // The emit register steps whenever the output is free, so a wait ends with its beats
  emit_wait_bounded_a :
  assert property (@(posedge clk) disable iff (!armed)
      emit_wait && packer_out_free |-> emit_wait_cycles_q < emit_wait_limit)
  else $error("tbs_compressor: pair held at the packer past the emit register's beats");

  // The chip pairs ahead of a full half line belong to whole blocks, so each leaves as soon as
  // the back moves, and the wait ends within the main line's length
  half_wait_drains_a :
  assert property (@(posedge clk) disable iff (!armed) half_wait && back_advance |-> pair_pop)
  else $error("tbs_compressor: chip pair held ahead of a full half-chip line");

  ready_held_only_for_cause_a :
  assert property (@(posedge clk) disable iff (!armed)
      front_active && !compressor_postcorr_ready |-> backlog_q || wait_recent)
  else $error("tbs_compressor: taps held back with no raw output, readout stall or short wait");

  // Statistics queue
  stats_queue_room_a :
  assert property (@(posedge clk) disable iff (!armed) stats_push |-> stats_push_ready)
  else $error("tbs_compressor: statistics queue refused a result");

  // The queue result is ready by the time its code's last pair reaches the packer, so the
  // wait at the packer never costs a cycle
  stats_in_time_a :
  assert property (@(posedge clk) disable iff (!armed) packer_code_last |-> stats_valid)
  else $error("tbs_compressor: code's last pair reached the packer before its statistics");

  // Noise means for the first-path estimator
  // Every code's mean follows its last tap pair, in order and within 64 cycles.
  typedef struct {
    longint unsigned cycle;
    logic [TAG_W-1:0] tag;
    logic [SLOT_IDX_W-1:0] code;
  } code_end_t;

  code_end_t code_ends[$];
  longint unsigned cycle;
  bit noise_unexpected;
  bit noise_mismatch;
  bit noise_late;

  // The reference queue runs in simulation only and updates in order within the clock, so it
  // uses blocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    noise_unexpected = 1'b0;
    noise_mismatch = 1'b0;
    noise_late = 1'b0;
    if (!rst_n) begin
      code_ends.delete();
      cycle = 0;
    end else begin
      cycle++;
      if (compressor_firstpath_noise_valid) begin
        if (code_ends.size() == 0) begin
          noise_unexpected = 1'b1;
        end else begin
          noise_mismatch = (code_ends[0].tag != compressor_firstpath_noise.tag)
              || (code_ends[0].code != compressor_firstpath_noise.code);
          void'(code_ends.pop_front());
        end
      end
      if (code_ends.size() != 0 && cycle - code_ends[0].cycle > NOISE_LATENCY_MAX) begin
        noise_late = 1'b1;
      end
      if (postcorr_compressor_valid && compressor_postcorr_ready && postcorr_compressor_taps.code_last)
      begin
        code_ends.push_back('{cycle, postcorr_compressor_taps.tag, postcorr_compressor_taps.code});
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  noise_known_a :
  assert property (@(posedge clk) disable iff (!armed)
      compressor_firstpath_noise_valid |-> !$isunknown(
      compressor_firstpath_noise
  ))
  else $error("tbs_compressor: unknown noise mean while valid");

  noise_expected_a :
  assert property (@(posedge clk) disable iff (!armed) !noise_unexpected)
  else $error("tbs_compressor: noise mean with no code ended");

  noise_order_a :
  assert property (@(posedge clk) disable iff (!armed) !noise_mismatch)
  else $error("tbs_compressor: noise mean of another code than the oldest ended one");

  noise_in_time_a :
  assert property (@(posedge clk) disable iff (!armed) !noise_late)
  else $error("tbs_compressor: noise mean more than 64 cycles after the code's last tap pair");

  // Beats per code
  // Every code of the capture must leave as exactly the beats its format, N and spacing call
  // for, and codes must follow each other in order.
  int unsigned beats_seen;
  logic [SLOT_IDX_W-1:0] next_code;
  logic beat_fire;
  int unsigned expected_beats;
  int unsigned length;
  int unsigned code_taps;
  format_e format;

  // Kind of every capture that has entered and not yet left, in order. A scrambled capture is one
  // code of 64 taps whatever N is.
  bit capture_kinds[$];
  bit input_inside;
  bit output_scrambled;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_kinds.delete();
      input_inside = 1'b0;
    end else begin
      if (beat_fire && compressor_readout_beat.capture_last && capture_kinds.size() != 0) begin
        void'(capture_kinds.pop_front());
      end
      if (postcorr_compressor_valid && compressor_postcorr_ready) begin
        if (!input_inside) begin
          capture_kinds.push_back(postcorr_compressor_taps.scrambled);
        end
        input_inside = !postcorr_compressor_taps.capture_last;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always_comb begin
    output_scrambled = (capture_kinds.size() != 0) && capture_kinds[0];
  end

  assign beat_fire = compressor_readout_valid && readout_compressor_ready;
  assign code_taps = output_scrambled ? 64
      : 32'(control_ctx_cfg[compressor_readout_beat.tag].code_length);
  assign length = (control_ctx_cfg[compressor_readout_beat.tag].tap_spacing == SPACING_HALF)
      ? 2 * code_taps : code_taps;
  assign format = control_ctx_cfg[compressor_readout_beat.tag].format;

  always_comb begin
    unique case (format)
      FORMAT_RAW: expected_beats = RAW_GROUP_BEATS * ((length + 15) / 16);
      FORMAT_TAP_FLOAT: expected_beats = (length + 3) / 4;
      default: expected_beats = BLOCK_GROUP_BEATS * ((length + 15) / 16);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_seen <= 0;
      next_code  <= '0;
    end else if (beat_fire) begin
      beats_seen <= compressor_readout_beat.code_last ? 0 : beats_seen + 1;
      if (compressor_readout_beat.code_last) begin
        next_code <= compressor_readout_beat.capture_last ? '0 : compressor_readout_beat.code + 1'b1;
      end
    end
  end

  beats_per_code_a :
  assert property (@(posedge clk) disable iff (!armed)
      beat_fire && compressor_readout_beat.code_last |-> beats_seen + 1 == expected_beats)
  else
    $error(
        "tbs_compressor: code ended after %0d beats, expected %0d", beats_seen + 1, expected_beats
    );

  code_overrun_a :
  assert property (@(posedge clk) disable iff (!armed)
      beat_fire && !compressor_readout_beat.code_last |-> beats_seen + 1 < expected_beats)
  else $error("tbs_compressor: code runs past %0d beats", expected_beats);

  match_on_scrambled_end_a :
  assert property (@(posedge clk) disable iff (!armed)
      compressor_readout_valid && compressor_readout_beat.match
      |-> compressor_readout_beat.code_last && output_scrambled)
  else $error("tbs_compressor: match flag outside the last beat of a scrambled capture");

  code_order_a :
  assert property (@(posedge clk) disable iff (!armed)
      beat_fire |-> compressor_readout_beat.code == next_code)
  else
    $error(
        "tbs_compressor: beat of code %0d, expected code %0d",
        compressor_readout_beat.code,
        next_code
    );

endmodule
