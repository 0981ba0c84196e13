// Readout intake: payload beats into the FIFO, header fields into the header store
//
// The first beat of a capture asks the tracker for a slot. An accepted capture streams its
// beats into the payload FIFO and keeps each code's statistics, and after its last beat the
// header writer copies the context fields into the header store, one beat a cycle, and releases
// the context. A capture the tracker refuses is read and dropped whole, and counted.
module tbs_readout_intake
  import tbs_pkg::*;
  import tbs_readout_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  capture_cfg_t    [              CONTEXTS-1:0] control_ctx_cfg,
    input  capture_status_t [              CONTEXTS-1:0] control_ctx_status,
    input  logic                                         control_readout_ring_init,
    input  logic                                         compressor_readout_valid,
    output logic                                         readout_compressor_ready,
    input  payload_beat_t                                compressor_readout_beat,
    input  logic                                         firstpath_readout_valid,
    input  toa_result_t                                  firstpath_readout_toa,
    output capture_mark_t                                readout_control_release,
    // Slot decision
    output logic                                         intake_tracker_start,
    output logic            [          CODE_COUNT_W-1:0] intake_tracker_codes,
    output logic            [        RECORD_BEATS_W-1:0] intake_tracker_payload_beats,
    input  logic                                         tracker_intake_room,
    input  logic                                         tracker_intake_accept,
    input  logic            [              RECORD_W-1:0] tracker_intake_record,
    output logic                                         intake_tracker_header_done,
    output logic            [              RECORD_W-1:0] intake_tracker_header_record,
    input  logic                                         tracker_intake_retired_discard,
    output logic                                         intake_discarded,
    // Payload FIFO and header store
    output logic                                         payload_push_valid,
    input  logic                                         payload_push_ready,
    output logic            [            AXI_DATA_W-1:0] payload_push_data,
    output logic                                         header_write_enable,
    output logic            [RECORD_W+HEADER_BEAT_W-1:0] header_write_addr,
    output logic            [            AXI_DATA_W-1:0] header_write_data
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned FLOAT_W = 32;

  function automatic logic [COUNT_W-1:0] saturating_add(input logic [COUNT_W-1:0] left,
                                                        input logic [COUNT_W-1:0] right);
    logic [COUNT_W:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    saturating_add = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // Payload beats of a record
  function automatic logic [RECORD_BEATS_W-1:0] record_payload(input logic [CODE_LEN_W-1:0] length,
                                                               input logic [CODE_COUNT_W-1:0] codes,
                                                               input format_e format);
    logic [RECORD_BEATS_W-1:0] groups;
    logic [RECORD_BEATS_W-1:0] per_code;
    logic [RECORD_BEATS_W-1:0] total;
    groups = RECORD_BEATS_W'((length + 11'd15) >> 4);
    unique case (format)
      FORMAT_RAW: per_code = (groups << 3) + groups;
      FORMAT_TAP_FLOAT: per_code = RECORD_BEATS_W'((length + 11'd3) >> 2);
      default: per_code = groups << 2;
    endcase
    total = '0;
    for (int bit_index = 0; bit_index < int'(CODE_COUNT_W); bit_index++) begin
      if (codes[bit_index]) begin
        total = total + (per_code << bit_index);
      end
    end
    record_payload = total;
  endfunction

  // Header writer state
  logic writer_busy_q;
  logic [HEADER_BEAT_W-1:0] writer_step_q;
  logic [RECORD_W-1:0] writer_record_q;
  logic [TAG_W-1:0] writer_tag_q;
  logic [CODE_COUNT_W-1:0] writer_codes_q;
  logic [COUNT_W-1:0] writer_discarded_q;
  logic [COUNT_W-1:0] writer_dropped_carry_q;
  logic writer_floor_missing_q;
  logic [SLOTS-1:0] writer_toa_ok_q;

  // Capture state
  logic in_capture_q;
  logic accepted_q;
  logic [RECORD_W-1:0] record_q;
  logic floor_missing_q;
  logic [SLOTS-1:0][FLOAT_W-1:0] noise_q;
  logic [SLOTS-1:0][FLOAT_W-1:0] peak_q;
  logic [SLOTS-1:0][TIME_W-1:0] toa_q;
  logic [SLOTS-1:0][TAG_W-1:0] toa_tag_q;
  logic [SLOTS-1:0] toa_valid_q;
  logic [COUNT_W-1:0] discarded_count_q;
  logic [COUNT_W-1:0] dropped_carry_q;

  // Acceptance
  // A first beat waits for a free record entry and never meets RING_INIT. While the header
  // writer runs, a code's last beat waits too, because it would overwrite the statistics and
  // the release the writer still needs.
  payload_beat_t beat;
  logic [CODE_COUNT_W-1:0] beat_codes;
  logic [SLOTS-1:0] beat_floor_removal;
  logic beat_fire;
  logic first_beat;
  logic accepted_now;
  logic start_writer;
  logic discard_end;

  assign beat = compressor_readout_beat;
  assign beat_codes = control_ctx_cfg[beat.tag].code_count;
  assign beat_floor_removal = control_ctx_cfg[beat.tag].floor_removal;
  assign readout_compressor_ready = payload_push_ready
      && (in_capture_q || (tracker_intake_room && !control_readout_ring_init))
      && !(writer_busy_q && compressor_readout_valid && beat.code_last);
  assign beat_fire = compressor_readout_valid && readout_compressor_ready;
  assign first_beat = !in_capture_q;
  assign accepted_now = first_beat ? tracker_intake_accept : accepted_q;

  assign intake_tracker_start = beat_fire && first_beat;
  assign intake_tracker_codes = beat_codes;
  assign intake_tracker_payload_beats = record_payload(
      control_ctx_cfg[beat.tag].code_length, beat_codes, control_ctx_cfg[beat.tag].format
  );

  assign payload_push_valid = beat_fire && accepted_now;
  assign payload_push_data = beat.data;

  assign start_writer = beat_fire && beat.capture_last && accepted_now;
  assign discard_end = beat_fire && beat.capture_last && !accepted_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_capture_q <= 1'b0;
      accepted_q <= 1'b0;
      record_q <= '0;
      floor_missing_q <= 1'b0;
    end else if (beat_fire) begin
      in_capture_q <= !beat.capture_last;
      if (first_beat) begin
        accepted_q <= tracker_intake_accept;
        record_q   <= tracker_intake_record;
      end
      floor_missing_q <= (!first_beat && floor_missing_q)
          || (beat_floor_removal[beat.code] && !beat.floor_applied);
    end
  end

  // Code statistics
  always_ff @(posedge clk) begin
    if (beat_fire && beat.code_last) begin
      noise_q[beat.code] <= beat.noise_mean;
      peak_q[beat.code]  <= beat.peak_power;
    end
  end

  // Arrival times
  // A TOA counts for the capture whose tag it carries if it arrives before that capture's
  // last payload beat. Later ones are dropped, and the header flags the code.
  logic [SLOTS-1:0] toa_ok;

  for (genvar code = 0; code < int'(SLOTS); code++) begin : g_toa
    logic toa_arrives;
    assign toa_arrives = firstpath_readout_valid
        && (firstpath_readout_toa.code == SLOT_IDX_W'(code));
    assign toa_ok[code] = toa_valid_q[code] && (toa_tag_q[code] == beat.tag)
        && (CODE_COUNT_W'(code) < beat_codes);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        toa_valid_q[code] <= 1'b0;
      end else if (toa_arrives || start_writer) begin
        toa_valid_q[code] <= toa_arrives;
      end
    end

    always_ff @(posedge clk) begin
      if (toa_arrives) begin
        toa_q[code] <= firstpath_readout_toa.toa;
        toa_tag_q[code] <= firstpath_readout_toa.tag;
      end
    end
  end

  // Discard count and dropped captures carried to the next header
  logic intake_discard;
  logic count_discard;

  assign intake_discard = intake_tracker_start && !tracker_intake_accept;
  assign count_discard  = intake_discard || tracker_intake_retired_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discarded_count_q <= '0;
    end else if (start_writer || count_discard) begin
      discarded_count_q <=
          saturating_add(start_writer ? '0 : discarded_count_q, COUNT_W'(count_discard));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_carry_q <= '0;
    end else if (start_writer) begin
      dropped_carry_q <= '0;
    end else if (discard_end) begin
      dropped_carry_q <=
          saturating_add(dropped_carry_q, control_ctx_status[beat.tag].dropped_before);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_discarded <= 1'b0;
    end else begin
      intake_discarded <= intake_discard;
    end
  end

  // Header writer
  logic writer_last;

  assign writer_last = writer_busy_q
      && (writer_step_q == HEADER_BEAT_W'(HEADER_FIXED_BEATS - 1) + HEADER_BEAT_W'(writer_codes_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_busy_q <= 1'b0;
      writer_step_q <= '0;
    end else if (start_writer) begin
      writer_busy_q <= 1'b1;
      writer_step_q <= '0;
    end else if (writer_busy_q) begin
      writer_busy_q <= !writer_last;
      writer_step_q <= writer_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_writer) begin
      writer_record_q <= record_q;
      writer_tag_q <= beat.tag;
      writer_codes_q <= beat_codes;
      writer_discarded_q <= discarded_count_q;
      writer_dropped_carry_q <= dropped_carry_q;
      writer_floor_missing_q <= (!first_beat && floor_missing_q)
          || (beat_floor_removal[beat.code] && !beat.floor_applied);
      writer_toa_ok_q <= toa_ok;
    end
  end

  // Header beats
  logic [COUNT_W-1:0] header_dropped;
  logic [7:0] header_flags;
  logic [SLOT_IDX_W-1:0] writer_code;
  logic [AXI_DATA_W-1:0] beat_zero;
  logic [AXI_DATA_W-1:0] beat_one;
  logic [AXI_DATA_W-1:0] beat_code;

  assign header_dropped = saturating_add(
      control_ctx_status[writer_tag_q].dropped_before, writer_dropped_carry_q
  );
  assign writer_code = writer_step_q[SLOT_IDX_W-1:0] - SLOT_IDX_W'(HEADER_FIXED_BEATS);

  always_comb begin
    header_flags = '0;
    header_flags[FLAG_LOCK_LOST] = control_ctx_status[writer_tag_q].lock_lost;
    header_flags[FLAG_SAMPLE_GAP] = control_ctx_status[writer_tag_q].sample_gap;
    header_flags[FLAG_SLIPS] = (control_ctx_status[writer_tag_q].slip_count != '0);
    header_flags[FLAG_CAPTURES_DROPPED] = (header_dropped != '0);
    header_flags[FLAG_RECORDS_DISCARDED] = (writer_discarded_q != '0);
    header_flags[FLAG_TOA_NOT_COMPUTED] = !(&(writer_toa_ok_q
        | ~((SLOTS)'((1 << writer_codes_q) - 1))));
    header_flags[FLAG_FLOOR_NOT_APPLIED] = writer_floor_missing_q;

    beat_zero = '0;
    beat_zero[31:0] = control_ctx_status[writer_tag_q].sequence_number;
    beat_zero[32+:CODE_LEN_W] = control_ctx_cfg[writer_tag_q].code_length;
    beat_zero[48+:CODE_COUNT_W] = control_ctx_cfg[writer_tag_q].code_count;
    beat_zero[52+:2] = control_ctx_cfg[writer_tag_q].format;
    beat_zero[56] = control_ctx_cfg[writer_tag_q].mode;
    beat_zero[64+:PERIOD_W] = control_ctx_status[writer_tag_q].periods_done;
    beat_zero[FLAGS_LSB+:8] = header_flags;
    beat_zero[112+:COUNT_W] = header_dropped;

    beat_one = {
      control_ctx_status[writer_tag_q].clip_count,
      writer_discarded_q,
      control_ctx_status[writer_tag_q].slip_count,
      control_ctx_status[writer_tag_q].timestamp
    };

    beat_code = {
      peak_q[writer_code],
      noise_q[writer_code],
      writer_toa_ok_q[writer_code] ? toa_q[writer_code] : TIME_W'(0)
    };
  end

  assign header_write_enable = writer_busy_q;
  assign header_write_addr = {writer_record_q, writer_step_q};
  assign header_write_data = (writer_step_q == '0) ? beat_zero
      : (writer_step_q == HEADER_BEAT_W'(1)) ? beat_one : beat_code;

  // Release once both fixed beats have copied the context
  logic release_now;

  assign release_now = discard_end || (writer_busy_q && (writer_step_q == HEADER_BEAT_W'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_control_release.valid <= 1'b0;
    end else begin
      readout_control_release.valid <= release_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_control_release.tag <= '0;
    end else if (release_now) begin
      readout_control_release.tag <= discard_end ? beat.tag : writer_tag_q;
    end
  end

  assign intake_tracker_header_done   = writer_last;
  assign intake_tracker_header_record = writer_record_q;

endmodule
