// Record beats from formatted tap pairs
//
// Raw pairs are 144 bits in chip spacing and 288 in half-chip spacing. A hold register keeps what
// did not fit the last beat, and while it holds a whole beat it sends that beat and takes no new
// pair, so raw output runs at one beat a cycle and holds the pairs back. Block floats are
// assembled whole and sent as four beats from an emit register while the next block assembles.
// A code's last beat carries its statistics.
module tbs_compressor_packer
  import tbs_pkg::*;
  import tbs_compressor_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          back_packer_pair_valid,
    output logic          packer_back_pair_take,
    input  packer_pair_t  back_packer_pair,
    output logic          compressor_readout_valid,
    input  logic          readout_compressor_ready,
    output payload_beat_t compressor_readout_beat
);

  // Raw sizes in 16-bit slices
  localparam int unsigned FILL_W = 5;
  localparam int unsigned SLICE_W = 16;
  localparam logic [FILL_W-1:0] BEAT_SLICES = FILL_W'(AXI_DATA_W / SLICE_W);
  localparam logic [FILL_W-1:0] CHIP_PAIR_SLICES = FILL_W'(2 * 2 * TAP_W / SLICE_W);
  localparam logic [FILL_W-1:0] HALF_PAIR_SLICES = FILL_W'(PAIR_DATA_W / SLICE_W);
  localparam int unsigned COMBINED_W = AXI_DATA_W + PAIR_DATA_W;
  localparam int unsigned HALF_BLOCK_W = 2 * BLOCK_PAIR_W;
  localparam int unsigned BLOCK_BEATS_W = 3;
  localparam int unsigned EMIT_W = BLOCK_GROUP_BEATS * AXI_DATA_W;

  // Beat source
  typedef enum logic [2:0] {
    SOURCE_NONE,
    SOURCE_EMIT,
    SOURCE_RAW_HOLD,
    SOURCE_RAW_PAD,
    SOURCE_RAW_PAIR,
    SOURCE_FLOAT_PAIR
  } source_e;

  // Marks of the code being packed
  typedef struct packed {
    logic [SLOT_IDX_W-1:0] code;
    logic capture_last;
    logic floor_applied;
    logic [TAG_W-1:0] tag;
    code_stats_t stats;
  } code_mark_t;

  logic out_valid_q;
  payload_beat_t out_beat_q;
  logic skid_valid_q;
  payload_beat_t skid_beat_q;
  logic out_free;

  logic [FILL_W-1:0] raw_fill_q;
  logic [PAIR_DATA_W-1:0] hold_q;
  logic raw_pad_q;
  logic [2:0] raw_pad_pos_q;
  logic raw_done_q;
  code_mark_t raw_mark_q;
  logic raw_half_q;

  logic [BLOCK_W-1:0] assembly_q;
  logic [EMIT_W-1:0] emit_q;
  logic [BLOCK_BEATS_W-1:0] emit_left_q;
  logic emit_code_last_q;
  code_mark_t emit_mark_q;

  code_mark_t pair_mark;
  logic pair_half;
  logic [2:0] pair_pos;
  logic [2:0] pair_last_pos;
  logic [2:0] pad_last_pos;
  logic pair_raw;
  logic pair_float;
  logic pair_block;
  logic block_complete;
  logic raw_idle;
  logic raw_room;
  logic raw_over;
  source_e source;

  assign out_free = !skid_valid_q;

  assign pair_mark.code = back_packer_pair.mark.code;
  assign pair_mark.capture_last = back_packer_pair.mark.capture_last;
  assign pair_mark.floor_applied = back_packer_pair.mark.floor_applied;
  assign pair_mark.tag = back_packer_pair.mark.tag;
  assign pair_mark.stats = back_packer_pair.stats;

  // Position of the pair in its group of 16 taps
  assign pair_half = (back_packer_pair.mark.spacing == SPACING_HALF);
  assign pair_pos = pair_half ? {1'b0, back_packer_pair.mark.index[2:1]}
      : back_packer_pair.mark.index[3:1];
  assign pair_last_pos = pair_half ? 3'(BLOCK_PAIRS_HALF - 1) : 3'(BLOCK_PAIRS - 1);
  assign pad_last_pos = raw_half_q ? 3'(BLOCK_PAIRS_HALF - 1) : 3'(BLOCK_PAIRS - 1);

  assign pair_raw = (back_packer_pair.mark.format == FORMAT_RAW);
  assign pair_float = (back_packer_pair.mark.format == FORMAT_TAP_FLOAT);
  assign pair_block = !pair_raw && !pair_float;
  assign block_complete = back_packer_pair.mark.block_last;
  assign raw_idle = (raw_fill_q == '0) && !raw_pad_q;
  assign raw_room = (raw_fill_q <= BEAT_SLICES);
  assign raw_over = (raw_fill_q > BEAT_SLICES);

  // Arbitration
  // A finished block waits in the emit register while raw beats of an earlier code are still
  // pending, and raw or float pairs wait for the emit register, so beats never reorder. Raw pairs
  // and pads enter only while the hold keeps at most one beat, which caps it at 18 slices.
  always_comb begin
    source = SOURCE_NONE;
    packer_back_pair_take = 1'b0;
    if (emit_left_q != '0) begin
      source = SOURCE_EMIT;
    end else if (raw_pad_q && raw_room) begin
      source = SOURCE_RAW_PAD;
    end else if (raw_over) begin
      source = SOURCE_RAW_HOLD;
    end else if (back_packer_pair_valid && pair_raw) begin
      source = SOURCE_RAW_PAIR;
    end else if (raw_fill_q == BEAT_SLICES) begin
      source = SOURCE_RAW_HOLD;
    end else if (back_packer_pair_valid && pair_float && raw_idle) begin
      source = SOURCE_FLOAT_PAIR;
    end

    if (back_packer_pair_valid) begin
      if (pair_block) begin
        packer_back_pair_take = raw_idle && (!block_complete || (emit_left_q == '0)
            || ((emit_left_q == BLOCK_BEATS_W'(1)) && out_free));
      end else begin
        packer_back_pair_take = out_free && ((source == SOURCE_RAW_PAIR) || (source == SOURCE_FLOAT_PAIR));
      end
    end
  end

  // Raw packing
  // The hold keeps raw_fill_q slices of 16 bits and is zero above them. A new pair or pad lands
  // above them, the low beat leaves and the rest becomes the new hold. Groups of 16 taps fill
  // whole beats, so a beat never holds taps of two codes.
  logic raw_accept;
  logic [FILL_W-1:0] raw_size;
  logic [PAIR_DATA_W-1:0] raw_base;
  logic [PAIR_DATA_W-1:0] raw_incoming;
  logic [COMBINED_W-1:0] raw_combined;

  assign raw_accept = (source == SOURCE_RAW_PAIR) || (source == SOURCE_RAW_PAD);

  always_comb begin
    raw_size = '0;
    if (source == SOURCE_RAW_PAIR) begin
      raw_size = pair_half ? HALF_PAIR_SLICES : CHIP_PAIR_SLICES;
    end else if (source == SOURCE_RAW_PAD) begin
      raw_size = raw_half_q ? HALF_PAIR_SLICES : CHIP_PAIR_SLICES;
    end
  end

  // The hold also carries the first half of a float beat, which an empty raw fill hides
  assign raw_base = (raw_fill_q == '0) ? '0 : hold_q;
  assign raw_incoming = (source == SOURCE_RAW_PAIR) ? back_packer_pair.data : '0;
  // A pair enters at a fill of eight slices at most, so the low four bits place it
  assign raw_combined = COMBINED_W'(raw_base)
      | (COMBINED_W'(raw_incoming) << (raw_fill_q[FILL_W-2:0] * SLICE_W));

  // Beat contents
  logic beat_valid;
  payload_beat_t beat;
  code_mark_t beat_mark;
  logic beat_code_last;
  logic float_first_half;

  assign float_first_half = !pair_half && !back_packer_pair.mark.index[1]
      && !back_packer_pair.mark.code_last;

  always_comb begin
    beat_valid = (source != SOURCE_NONE) && !((source == SOURCE_FLOAT_PAIR) && float_first_half);
    beat_mark = pair_mark;
    beat_code_last = 1'b0;
    beat.data = '0;
    unique case (source)
      SOURCE_EMIT: begin
        beat.data = emit_q[AXI_DATA_W-1:0];
        beat_mark = emit_mark_q;
        beat_code_last = emit_code_last_q && (emit_left_q == BLOCK_BEATS_W'(1));
      end
      SOURCE_RAW_HOLD, SOURCE_RAW_PAD, SOURCE_RAW_PAIR: begin
        beat.data = raw_combined[AXI_DATA_W-1:0];
        if ((source != SOURCE_RAW_PAIR) || (raw_fill_q != '0)) begin
          beat_mark = raw_mark_q;
        end
        beat_code_last = raw_done_q && (raw_fill_q == BEAT_SLICES);
      end
      SOURCE_FLOAT_PAIR: begin
        if (pair_half) begin
          beat.data = back_packer_pair.data[AXI_DATA_W-1:0];
        end else if (back_packer_pair.mark.index[1]) begin
          beat.data = {back_packer_pair.data[2*FLOAT_W-1:0], hold_q[2*FLOAT_W-1:0]};
        end else begin
          beat.data = AXI_DATA_W'(back_packer_pair.data[2*FLOAT_W-1:0]);
        end
        beat_code_last = back_packer_pair.mark.code_last;
      end
      default: ;
    endcase
    beat.code = beat_mark.code;
    beat.code_last = beat_code_last;
    beat.capture_last = beat_code_last && beat_mark.capture_last;
    beat.floor_applied = beat_mark.floor_applied;
    beat.tag = beat_mark.tag;
    beat.noise_mean = beat_code_last ? beat_mark.stats.noise_mean : '0;
    beat.peak_power = beat_code_last ? beat_mark.stats.peak_power : '0;
    beat.match = beat_code_last && beat_mark.stats.match;
  end

  // Output register and skid
  // A beat is made whenever the skid is empty, and one that meets a stalled output waits in the
  // skid. The readout's ready then only moves these two registers, and not the packing state.
  logic out_load;
  logic out_from_skid;

  assign out_from_skid = skid_valid_q && readout_compressor_ready;
  assign out_load = out_from_skid
      || (!skid_valid_q && beat_valid && (!out_valid_q || readout_compressor_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= !readout_compressor_ready;
    end else begin
      if (!out_valid_q || readout_compressor_ready) begin
        out_valid_q <= beat_valid;
      end
      skid_valid_q <= beat_valid && out_valid_q && !readout_compressor_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_beat_q <= out_from_skid ? skid_beat_q : beat;
    end
    if (!skid_valid_q) begin
      skid_beat_q <= beat;
    end
  end

  assign compressor_readout_valid = out_valid_q;
  assign compressor_readout_beat  = out_beat_q;

  // Raw state
  // A code's last pair or pad completes its group, and the group's last beat ends the code.
  logic raw_step;
  logic raw_group_done;

  assign raw_step = out_free && (raw_accept || (source == SOURCE_RAW_HOLD));
  assign raw_group_done = ((source == SOURCE_RAW_PAIR) && back_packer_pair.mark.code_last
      && (pair_pos == pair_last_pos))
      || ((source == SOURCE_RAW_PAD) && (raw_pad_pos_q == pad_last_pos));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_fill_q <= '0;
      raw_pad_q <= 1'b0;
      raw_pad_pos_q <= '0;
      raw_done_q <= 1'b0;
    end else if (raw_step) begin
      raw_fill_q <= raw_fill_q + raw_size - BEAT_SLICES;
      if (raw_group_done) begin
        raw_done_q <= 1'b1;
      end else if (beat_code_last) begin
        raw_done_q <= 1'b0;
      end
      if (source == SOURCE_RAW_PAD) begin
        raw_pad_pos_q <= raw_pad_pos_q + 1'b1;
        raw_pad_q <= (raw_pad_pos_q != pad_last_pos);
      end else if ((source == SOURCE_RAW_PAIR) && back_packer_pair.mark.code_last) begin
        raw_pad_q <= (pair_pos != pair_last_pos);
        raw_pad_pos_q <= pair_pos + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (packer_back_pair_take && pair_raw) begin
      raw_mark_q <= pair_mark;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_half_q <= 1'b0;
    end else if (packer_back_pair_take && pair_raw) begin
      raw_half_q <= pair_half;
    end
  end

  // Hold register, shared by raw slices and the first half of a float beat
  always_ff @(posedge clk) begin
    if (raw_step) begin
      hold_q <= raw_combined[COMBINED_W-1:AXI_DATA_W];
    end else if (packer_back_pair_take && pair_float && float_first_half) begin
      hold_q <= PAIR_DATA_W'(back_packer_pair.data[2*FLOAT_W-1:0]);
    end
  end

  // Block assembly and emission
  // A chip-spacing pair fills two taps of the block and a half-chip pair four.
  logic [BLOCK_W-1:0] assembly_next;
  logic emit_step;
  logic emit_load;

  always_comb begin
    assembly_next = assembly_q;
    if (pair_half) begin
      assembly_next[pair_pos[1:0]*HALF_BLOCK_W+:HALF_BLOCK_W] =
          back_packer_pair.data[HALF_BLOCK_W-1:0];
    end else begin
      assembly_next[pair_pos*BLOCK_PAIR_W+:BLOCK_PAIR_W] = back_packer_pair.data[BLOCK_PAIR_W-1:0];
    end
  end

  assign emit_step = (source == SOURCE_EMIT) && out_free;
  assign emit_load = packer_back_pair_take && pair_block && block_complete;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_q <= '0;
    end else if (packer_back_pair_take && pair_block) begin
      assembly_q <= block_complete ? '0 : assembly_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_left_q <= '0;
    end else if (emit_load) begin
      emit_left_q <= BLOCK_BEATS_W'(BLOCK_GROUP_BEATS);
    end else if (emit_step) begin
      emit_left_q <= emit_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_load) begin
      emit_q <= EMIT_W'({back_packer_pair.mark.exp[0], assembly_next});
      emit_code_last_q <= back_packer_pair.mark.code_last;
      emit_mark_q <= pair_mark;
    end else if (emit_step) begin
      emit_q <= emit_q >> AXI_DATA_W;
    end
  end

endmodule
