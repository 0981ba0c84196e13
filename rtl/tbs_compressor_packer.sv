// Record beats from formatted tap pairs
//
// Raw pairs are 144 bits, so a hold register collects what does not fit the current beat and
// every ninth beat of a group is sent from it alone. Block floats are assembled whole and sent
// as four beats from an emit register while the next block assembles. A code's last beat carries
// its statistics.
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

  localparam int unsigned FILL_W = 4;
  localparam int unsigned SLICE_W = 16;
  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(RAW_GROUP_BEATS - 1);
  localparam int unsigned BLOCK_BEATS_W = 3;
  localparam int unsigned COMBINED_W = 2 * AXI_DATA_W;
  localparam int unsigned EMIT_W = BLOCK_GROUP_BEATS * AXI_DATA_W;

  // Beat source
  typedef enum logic [2:0] {
    SOURCE_NONE,
    SOURCE_EMIT,
    SOURCE_RAW_FLUSH,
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
  logic [AXI_DATA_W-1:0] hold_q;
  logic raw_pad_q;
  logic [2:0] raw_pad_pos_q;
  logic raw_done_q;
  code_mark_t raw_mark_q;

  logic [BLOCK_W-1:0] assembly_q;
  logic [EMIT_W-1:0] emit_q;
  logic [BLOCK_BEATS_W-1:0] emit_left_q;
  logic emit_code_last_q;
  code_mark_t emit_mark_q;

  code_mark_t pair_mark;
  logic [2:0] pair_pos;
  logic pair_raw;
  logic pair_float;
  logic pair_block;
  logic block_complete;
  logic raw_idle;
  source_e source;

  assign out_free = !skid_valid_q;

  assign pair_mark.code = back_packer_pair.mark.code;
  assign pair_mark.capture_last = back_packer_pair.mark.capture_last;
  assign pair_mark.floor_applied = back_packer_pair.mark.floor_applied;
  assign pair_mark.tag = back_packer_pair.mark.tag;
  assign pair_mark.stats = back_packer_pair.stats;

  assign pair_pos = back_packer_pair.mark.index[3:1];
  assign pair_raw = (back_packer_pair.mark.format == FORMAT_RAW);
  assign pair_float = (back_packer_pair.mark.format == FORMAT_TAP_FLOAT);
  assign pair_block = !pair_raw && !pair_float;
  assign block_complete = back_packer_pair.mark.code_last || (pair_pos == 3'(BLOCK_PAIRS - 1));
  assign raw_idle = (raw_fill_q == '0) && !raw_pad_q;

  // Arbitration
  // A finished block waits in the emit register while raw beats of an earlier code are still
  // pending, and raw or float pairs wait for the emit register, so beats never reorder.
  always_comb begin
    source = SOURCE_NONE;
    packer_back_pair_take = 1'b0;
    if (emit_left_q != '0) begin
      source = SOURCE_EMIT;
    end else if (raw_fill_q == FILL_FULL) begin
      source = SOURCE_RAW_FLUSH;
    end else if (raw_pad_q) begin
      source = SOURCE_RAW_PAD;
    end else if (back_packer_pair_valid && pair_raw) begin
      source = SOURCE_RAW_PAIR;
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
  // The hold register keeps raw_fill_q slices of 16 bits. A new pair lands above them, the low
  // beat leaves and the rest becomes the new hold.
  logic [ COMBINED_W-1:0] raw_combined;
  logic [PAIR_DATA_W-1:0] raw_incoming;
  logic [ AXI_DATA_W-1:0] hold_mask;

  assign raw_incoming = (source == SOURCE_RAW_PAIR) ? back_packer_pair.data : '0;
  assign hold_mask = (AXI_DATA_W'(1) << (raw_fill_q * SLICE_W)) - AXI_DATA_W'(1);
  assign raw_combined = {AXI_DATA_W'(0), hold_q & hold_mask}
      | (COMBINED_W'(raw_incoming) << (raw_fill_q * SLICE_W));

  // Beat contents
  logic beat_valid;
  payload_beat_t beat;
  code_mark_t beat_mark;
  logic beat_code_last;

  always_comb begin
    beat_valid = (source != SOURCE_NONE) && !((source == SOURCE_FLOAT_PAIR)
        && !back_packer_pair.mark.index[1] && !back_packer_pair.mark.code_last);
    beat_mark = pair_mark;
    beat_code_last = 1'b0;
    beat.data = '0;
    unique case (source)
      SOURCE_EMIT: begin
        beat.data = emit_q[AXI_DATA_W-1:0];
        beat_mark = emit_mark_q;
        beat_code_last = emit_code_last_q && (emit_left_q == BLOCK_BEATS_W'(1));
      end
      SOURCE_RAW_FLUSH: begin
        beat.data = hold_q;
        beat_mark = raw_mark_q;
        beat_code_last = raw_done_q;
      end
      SOURCE_RAW_PAD, SOURCE_RAW_PAIR: begin
        beat.data = raw_combined[AXI_DATA_W-1:0];
        beat_mark = (source == SOURCE_RAW_PAD) ? raw_mark_q : pair_mark;
      end
      SOURCE_FLOAT_PAIR: begin
        beat.data = back_packer_pair.mark.index[1] ? {back_packer_pair.data[2*FLOAT_W-1:0], hold_q[2*FLOAT_W-1:0]}
            : AXI_DATA_W'(back_packer_pair.data[2*FLOAT_W-1:0]);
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
  logic raw_step;

  assign raw_step = out_free && ((source == SOURCE_RAW_PAD) || (source == SOURCE_RAW_PAIR));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_fill_q <= '0;
      raw_pad_q <= 1'b0;
      raw_pad_pos_q <= '0;
      raw_done_q <= 1'b0;
    end else if (out_free) begin
      if (source == SOURCE_RAW_FLUSH) begin
        raw_fill_q <= '0;
        raw_done_q <= 1'b0;
      end else if (raw_step) begin
        raw_fill_q <= raw_fill_q + 1'b1;
        if (source == SOURCE_RAW_PAD) begin
          raw_pad_pos_q <= raw_pad_pos_q + 1'b1;
          raw_pad_q <= (raw_pad_pos_q != 3'(BLOCK_PAIRS - 1));
        end else if (back_packer_pair.mark.code_last) begin
          raw_done_q <= 1'b1;
          raw_pad_q <= (pair_pos != 3'(BLOCK_PAIRS - 1));
          raw_pad_pos_q <= pair_pos + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (packer_back_pair_take && pair_raw) begin
      raw_mark_q <= pair_mark;
    end
  end

  // Hold register, shared by raw slices and the first half of a float beat
  always_ff @(posedge clk) begin
    if (raw_step) begin
      hold_q <= raw_combined[COMBINED_W-1:AXI_DATA_W];
    end else if (packer_back_pair_take && pair_float && !back_packer_pair.mark.index[1]) begin
      hold_q <= AXI_DATA_W'(back_packer_pair.data[2*FLOAT_W-1:0]);
    end
  end

  // Block assembly and emission
  logic [BLOCK_W-1:0] assembly_next;
  logic emit_step;
  logic emit_load;

  always_comb begin
    assembly_next = assembly_q;
    assembly_next[pair_pos*BLOCK_PAIR_W+:BLOCK_PAIR_W] = back_packer_pair.data[BLOCK_PAIR_W-1:0];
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
