// Readout intake: payload beats into the FIFO, header fields into the wait store
//
// Every capture takes a wait entry on its first beat, and an accepted one also asks the tracker
// for a slot and streams its beats into the payload FIFO. The wait entry keeps the header fields,
// statistics and TOAs until the header is built, and answers are matched by order, never by tag.
// When the store runs nearly full, the oldest record still missing answers is given up and its
// late answers are dropped by count. A scrambled capture, as its context status says, is a record
// of one code with a third fixed header beat that holds its keystream block.
module tbs_readout_intake
  import tbs_pkg::*;
  import tbs_readout_pkg::*;
#(
    parameter int unsigned RECORDS = 16,
    parameter int unsigned WAITING = 128,
    parameter int unsigned GIVE_UP_AT = WAITING - 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  capture_cfg_t    [              CONTEXTS-1:0] control_ctx_cfg,
    input  capture_status_t [              CONTEXTS-1:0] control_ctx_status,
    input  logic                                         control_readout_ring_init,
    input  logic            [        STRIDE_BEATS_W-1:0] control_readout_stride_beats,
    input  logic                                         compressor_readout_valid,
    output logic                                         readout_compressor_ready,
    input  payload_beat_t                                compressor_readout_beat,
    input  logic                                         firstpath_readout_valid,
    input  toa_result_t                                  firstpath_readout_toa,
    output capture_mark_t                                readout_control_release,
    // Slot decision and record size
    output logic                                         intake_tracker_start,
    output logic            [          CODE_COUNT_W-1:0] intake_tracker_codes,
    output logic                                         intake_tracker_fits,
    input  logic                                         tracker_intake_room,
    input  logic                                         tracker_intake_accept,
    output logic            [        RECORD_BEATS_W-1:0] intake_tracker_payload_beats,
    // Header buffers and records that were never published
    input  logic                                         tracker_intake_header_room,
    input  logic            [              RECORD_W-1:0] tracker_intake_header_entry,
    output logic                                         intake_tracker_header_done,
    output logic            [              RECORD_W-1:0] intake_tracker_header_record,
    input  logic                                         tracker_intake_lost_valid,
    input  logic            [              RECORD_W-1:0] tracker_intake_lost_record,
    input  logic                                         tracker_intake_lost_counted,
    input  logic                                         tracker_intake_halted,
    output logic                                         intake_discarded,
    // Payload FIFO and header store
    output logic                                         payload_push_valid,
    input  logic                                         payload_push_ready,
    output logic            [            AXI_DATA_W-1:0] payload_push_data,
    output logic                                         header_write_enable,
    output logic            [RECORD_W+HEADER_BEAT_W-1:0] header_write_addr,
    output logic            [            AXI_DATA_W-1:0] header_write_data
);

  localparam int unsigned WAIT_W = $clog2(WAITING);
  localparam int unsigned HELD_W = $clog2(WAITING + 1);
  localparam int unsigned CODE_ADDR_W = WAIT_W + SLOT_IDX_W;
  localparam int unsigned CODE_ENTRIES = WAITING * SLOTS;
  localparam int unsigned SUM_W = COUNT_W + 2;
  localparam int unsigned RECORD_ADDR_W = (RECORDS > 1) ? $clog2(RECORDS) : 1;
  localparam int unsigned TAP_COUNT_W = CODE_LEN_W + 1;

  function automatic logic [COUNT_W-1:0] saturate(input logic [SUM_W-1:0] sum);
    saturate = (sum > SUM_W'({COUNT_W{1'b1}})) ? '1 : COUNT_W'(sum);
  endfunction

  function automatic logic [SLOTS-1:0] code_mask(input logic [CODE_COUNT_W-1:0] codes);
    code_mask = SLOTS'((1 << codes) - 1);
  endfunction

  // Taps of one code: N, 2N in half-chip spacing, and 64 or 128 in a scrambled capture
  function automatic logic [TAP_COUNT_W-1:0] record_taps(
      input logic scrambled, input tap_spacing_e spacing, input logic [CODE_LEN_W-1:0] length);
    logic [CODE_LEN_W-1:0] chips;
    chips = scrambled ? CODE_LEN_W'(LIVE_LANES) : length;
    record_taps = (spacing == SPACING_HALF) ? {chips, 1'b0} : TAP_COUNT_W'(chips);
  endfunction

  // A capture after its last beat, and as it waits in the header queue with its counts
  typedef struct packed {
    logic accepted;
    logic [WAIT_W-1:0] entry;
    logic [TAG_W-1:0] tag;
    logic [CODE_COUNT_W-1:0] codes;
    logic scrambled;
    logic floor_missing;
  } closed_t;

  typedef struct packed {
    closed_t capture;
    logic [COUNT_W-1:0] discarded;
    logic [COUNT_W-1:0] dropped_carry;
  } pending_t;

  // Context fields a header needs, copied on the capture's last beat
  typedef struct packed {
    logic [31:0] sequence_number;
    logic [TIME_W-1:0] timestamp;
    logic [PERIOD_W-1:0] periods_done;
    logic [15:0] slip_count;
    logic [31:0] clip_count;
    logic [15:0] dropped_before;
    logic [MISSED_COUNT_W-1:0] missed_periods;
    logic miss_run;
    logic lock_lost;
    logic sample_gap;
    logic [CODE_LEN_W-1:0] code_length;
    format_e format;
    mode_e mode;
    tap_spacing_e tap_spacing;
    capture_kind_e kind;
    logic match;
    logic [KS_BIT_W-1:0] ks_bit;
    logic [KS_BLOCK_W-1:0] ks_block;
  } header_fields_t;

  // Counts that a record carries, kept until it is published or lost
  typedef struct packed {
    logic [COUNT_W-1:0] dropped;
    logic [COUNT_W-1:0] discarded;
  } carried_t;

  // Capture state
  logic in_capture_q;
  logic accepted_q;
  logic [WAIT_W-1:0] entry_q;
  logic floor_missing_q;

  // Wait entries
  // Taken by every first beat, refused captures too, and given back once the header is built.
  logic [WAIT_W:0] wait_ptr_q;
  logic [WAIT_W-1:0] wait_alloc_q;
  logic [HELD_W-1:0] held_q;
  logic wait_room;
  logic entry_release;

  // Record size by context
  // Every context keeps its payload and whole record sizes in beats, formed in two steps from
  // its configuration, and a flag that the record fits the stride in force, so the slot decision
  // only selects a flag by tag and the payload size goes with the slot request. A context is
  // loaded at its capture start, long before its first beat; the checker asserts that three
  // cycles pass. The flags take a new stride in the RING_INIT cycle itself, because a first beat
  // can follow in the next one. After reset no first beat is taken until the flags have settled.
  localparam int unsigned SETTLE_CYCLES = 3;

  logic [1:0] settle_q;
  logic sizes_settled;
  logic [STRIDE_BEATS_W-1:0] stride_beats_q;
  logic [STRIDE_BEATS_W-1:0] stride_beats_next;
  logic [CONTEXTS-1:0][RECORD_BEATS_W-1:0] context_per_code_q;
  logic [CONTEXTS-1:0][RECORD_BEATS_W-1:0] context_payload_q;
  logic [CONTEXTS-1:0][RECORD_BEATS_W-1:0] context_beats_q;
  logic [CONTEXTS-1:0] context_fits_q;

  assign stride_beats_next = control_readout_ring_init ? control_readout_stride_beats
      : stride_beats_q;

  assign sizes_settled = (settle_q == 2'(SETTLE_CYCLES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!sizes_settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stride_beats_q <= '0;
    end else if (control_readout_ring_init) begin
      stride_beats_q <= stride_beats_next;
    end
  end

  for (
      genvar context_index = 0; context_index < int'(CONTEXTS); context_index++
  ) begin : g_context_size
    // The size reads only some fields of the context
    /* verilator lint_off UNUSEDSIGNAL */
    capture_cfg_t cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    logic scrambled;
    logic [TAP_COUNT_W-1:0] taps;
    logic [RECORD_BEATS_W-1:0] groups;
    logic [RECORD_BEATS_W-1:0] quads;
    logic [RECORD_BEATS_W-1:0] per_code;
    logic [RECORD_BEATS_W-1:0] per_code_q;
    logic [RECORD_BEATS_W-1:0] payload;
    logic [RECORD_BEATS_W-1:0] record;

    assign cfg = control_ctx_cfg[context_index];
    assign scrambled = (control_ctx_status[context_index].kind == KIND_SCRAMBLED);
    assign per_code_q = context_per_code_q[context_index];
    assign taps = record_taps(scrambled, cfg.tap_spacing, cfg.code_length);
    assign groups = RECORD_BEATS_W'(taps[TAP_COUNT_W-1:4]) + RECORD_BEATS_W'(taps[3:0] != '0);
    assign quads = RECORD_BEATS_W'(taps[TAP_COUNT_W-1:2]) + RECORD_BEATS_W'(taps[1:0] != '0);
    assign per_code = (cfg.format == FORMAT_RAW) ? (groups << 3) + groups
        : (cfg.format == FORMAT_TAP_FLOAT) ? quads : groups << 2;

    // K payloads and the 2 + K header beats, or one payload and four header beats
    always_comb begin
      unique case (cfg.code_count)
        CODE_COUNT_W'(2): begin
          payload = per_code_q << 1;
          record  = (per_code_q << 1) + RECORD_BEATS_W'(4);
        end
        CODE_COUNT_W'(3): begin
          payload = (per_code_q << 1) + per_code_q;
          record  = (per_code_q << 1) + per_code_q + RECORD_BEATS_W'(5);
        end
        CODE_COUNT_W'(4): begin
          payload = per_code_q << 2;
          record  = (per_code_q << 2) + RECORD_BEATS_W'(6);
        end
        default: begin
          payload = per_code_q;
          record  = per_code_q + RECORD_BEATS_W'(3);
        end
      endcase
      if (scrambled) begin
        payload = per_code_q;
        record  = per_code_q + RECORD_BEATS_W'(SCRAMBLED_HEADER_FIXED_BEATS + 1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        context_per_code_q[context_index] <= '0;
        context_payload_q[context_index] <= '0;
        context_beats_q[context_index] <= '0;
        context_fits_q[context_index] <= 1'b0;
      end else begin
        context_per_code_q[context_index] <= per_code;
        context_payload_q[context_index] <= payload;
        context_beats_q[context_index] <= record;
        context_fits_q[context_index] <=
            (STRIDE_BEATS_W'(context_beats_q[context_index]) <= stride_beats_next);
      end
    end
  end

  // Acceptance
  // A first beat waits for a free payload entry and wait entry, never meets RING_INIT and comes
  // no earlier than three cycles after reset. The
  // header queue holds only captures that own a wait entry, so a last beat always finds room.
  payload_beat_t beat;
  // A record reads only some fields of its context
  /* verilator lint_off UNUSEDSIGNAL */
  capture_cfg_t beat_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_scrambled;
  logic [CODE_COUNT_W-1:0] beat_codes;
  logic beat_fire;
  logic first_beat;
  logic accepted_now;
  logic floor_missing_now;
  logic last_accepted;
  logic last_discarded;

  assign beat = compressor_readout_beat;
  assign beat_cfg = control_ctx_cfg[beat.tag];
  assign beat_scrambled = (control_ctx_status[beat.tag].kind == KIND_SCRAMBLED);
  assign beat_codes = beat_scrambled ? CODE_COUNT_W'(1) : beat_cfg.code_count;
  assign readout_compressor_ready = payload_push_ready
      && (in_capture_q || (tracker_intake_room && wait_room && !control_readout_ring_init
      && sizes_settled));
  assign beat_fire = compressor_readout_valid && readout_compressor_ready;
  assign first_beat = !in_capture_q;
  assign accepted_now = first_beat ? tracker_intake_accept : accepted_q;
  assign floor_missing_now = (!first_beat && floor_missing_q)
      || (beat_cfg.floor_removal[beat.code] && !beat.floor_applied && !beat_scrambled);

  assign intake_tracker_start = beat_fire && first_beat;
  // The tracker counts the header beats after the first two: K, or two for a scrambled record
  assign intake_tracker_codes = beat_scrambled ? CODE_COUNT_W'(SCRAMBLED_HEADER_FIXED_BEATS
      - HEADER_FIXED_BEATS + 1) : beat_cfg.code_count;
  assign intake_tracker_fits = context_fits_q[beat.tag];
  // The payload size goes with the slot request, so the first burst can be cut at once
  assign intake_tracker_payload_beats = context_payload_q[beat.tag];

  assign payload_push_valid = beat_fire && accepted_now;
  assign payload_push_data = beat.data;

  assign last_accepted = beat_fire && beat.capture_last && accepted_now;
  assign last_discarded = beat_fire && beat.capture_last && !accepted_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_capture_q <= 1'b0;
      accepted_q <= 1'b0;
      entry_q <= '0;
      floor_missing_q <= 1'b0;
    end else if (beat_fire) begin
      in_capture_q <= !beat.capture_last;
      if (first_beat) begin
        accepted_q <= tracker_intake_accept;
        entry_q    <= wait_alloc_q;
      end
      floor_missing_q <= floor_missing_now;
    end
  end

  assign wait_room = (held_q < HELD_W'(WAITING));

  assign wait_alloc_q = wait_ptr_q[WAIT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_ptr_q <= '0;
    end else if (intake_tracker_start) begin
      wait_ptr_q <= wait_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (intake_tracker_start != entry_release) begin
      held_q <= intake_tracker_start ? held_q + 1'b1 : held_q - 1'b1;
    end
  end

  // Code statistics, by wait entry and code
  // Bits 127:64 of a code's header beat, written on the code's last beat.
  logic [WAIT_W-1:0] beat_entry;
  logic stats_read;
  logic [CODE_ADDR_W-1:0] code_read_addr;
  header_stats_t stats_read_data;
  header_stats_t beat_stats;

  assign beat_entry = first_beat ? wait_alloc_q : entry_q;
  assign beat_stats.peak_power = beat.peak_power;
  assign beat_stats.noise_mean = beat.noise_mean;

  tbs_ram_1r1w #(
      .WIDTH($bits(header_stats_t)),
      .DEPTH(CODE_ENTRIES)
  ) u_stats_store (
      .clk         (clk),
      .write_enable(beat_fire && beat.code_last && accepted_now),
      .write_addr  ({beat_entry, beat.code}),
      .write_data  (beat_stats),
      .read_enable (stats_read),
      .read_addr   (code_read_addr),
      .read_data   (stats_read_data)
  );

  // First-path answers
  // Once the ring has halted no header will be written, so every waiting record is given up and
  // the readout soon falls idle for RING_INIT.
  logic [TIME_W-1:0] toa_read_data;
  pending_t pending_head;
  logic [SLOTS-1:0] pending_computed;
  logic [SLOTS-1:0] writer_computed_q;
  logic head_answered;
  logic pending_valid;
  logic pending_pop;
  logic writer_busy_q;
  logic writer_busy_next;
  logic writer_idle_q;
  pending_t writer_q;
  logic crowded;

  assign crowded = (held_q >= HELD_W'(GIVE_UP_AT)) || tracker_intake_halted;

  tbs_readout_answers #(
      .WAITING(WAITING)
  ) u_answers (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .firstpath_readout_valid      (firstpath_readout_valid),
      .firstpath_readout_toa        (firstpath_readout_toa),
      .intake_answers_start         (intake_tracker_start),
      .intake_answers_wait_ptr      (wait_ptr_q),
      .intake_answers_codes         (beat_codes),
      .intake_answers_tag           (beat.tag),
      .intake_answers_crowded       (crowded),
      .intake_answers_head_closed   (pending_valid),
      .intake_answers_builder_busy  (writer_busy_q),
      .intake_answers_taken         (pending_pop),
      .answers_intake_head_answered (head_answered),
      .intake_answers_toa_read      (stats_read),
      .intake_answers_toa_addr      (code_read_addr),
      .answers_intake_toa           (toa_read_data),
      .intake_answers_computed_entry(pending_head.capture.entry),
      .answers_intake_computed      (pending_computed)
  );

  // Counts carried to the next record
  // A record copies both counts when its last beat is one cycle old, which places every discard
  // event, registered here, on the right side of it. A record that is never published gives its
  // counts back (plus itself, when it was discarded rather than the failed one), so the next
  // published header still reports everything since the previous published one.
  logic close_valid_q;
  closed_t close_q;
  logic discard_drop_valid_q;
  logic [COUNT_W-1:0] discard_drop_q;
  logic giveback_valid_q;
  logic giveback_counted_q;
  carried_t giveback;
  logic [COUNT_W-1:0] discarded_count_q;
  logic [COUNT_W-1:0] dropped_carry_q;
  logic take_counts;
  logic take_counts_q;
  logic [SUM_W-1:0] discarded_sum;
  logic [SUM_W-1:0] dropped_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_discarded <= 1'b0;
      take_counts_q <= 1'b0;
      discard_drop_valid_q <= 1'b0;
      giveback_valid_q <= 1'b0;
      giveback_counted_q <= 1'b0;
    end else begin
      intake_discarded <= intake_tracker_start && !tracker_intake_accept;
      take_counts_q <= last_accepted;
      discard_drop_valid_q <= last_discarded;
      giveback_valid_q <= tracker_intake_lost_valid;
      giveback_counted_q <= tracker_intake_lost_valid && tracker_intake_lost_counted;
    end
  end

  always_ff @(posedge clk) begin
    if (last_discarded) begin
      discard_drop_q <= control_ctx_status[beat.tag].dropped_before;
    end
  end

  assign take_counts = take_counts_q;
  assign discarded_sum = SUM_W'(take_counts ? '0 : discarded_count_q)
      + SUM_W'(giveback_valid_q ? giveback.discarded : '0)
      + SUM_W'(intake_discarded) + SUM_W'(giveback_counted_q);
  assign dropped_sum = SUM_W'(take_counts ? '0 : dropped_carry_q)
      + SUM_W'(giveback_valid_q ? giveback.dropped : '0)
      + SUM_W'(discard_drop_valid_q ? discard_drop_q : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discarded_count_q <= '0;
      dropped_carry_q   <= '0;
    end else begin
      discarded_count_q <= saturate(discarded_sum);
      dropped_carry_q   <= saturate(dropped_sum);
    end
  end

  // Header queue
  pending_t pending_entry;
  // The queue holds only captures with a wait entry, so it always has room; the checker watches
  // push_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic pending_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
    end else begin
      close_valid_q <= last_accepted || last_discarded;
    end
  end

  // The context is final on the last beat, so its header fields are copied then and the context
  // is released
  /* verilator lint_off UNUSEDSIGNAL */
  capture_status_t beat_status;
  /* verilator lint_on UNUSEDSIGNAL */
  header_fields_t  close_fields_q;

  assign beat_status = control_ctx_status[beat.tag];

  always_ff @(posedge clk) begin
    if (last_accepted || last_discarded) begin
      close_q.accepted <= accepted_now;
      close_q.entry <= beat_entry;
      close_q.tag <= beat.tag;
      close_q.codes <= beat_codes;
      close_q.scrambled <= beat_scrambled;
      close_q.floor_missing <= floor_missing_now;
    end
    if (last_accepted) begin
      close_fields_q.sequence_number <= beat_status.sequence_number;
      close_fields_q.timestamp <= beat_status.timestamp;
      close_fields_q.periods_done <= beat_status.periods_done;
      close_fields_q.slip_count <= beat_status.slip_count;
      close_fields_q.clip_count <= beat_status.clip_count;
      close_fields_q.dropped_before <= beat_status.dropped_before;
      close_fields_q.missed_periods <= beat_status.missed_periods;
      close_fields_q.miss_run <= beat_status.miss_run;
      close_fields_q.lock_lost <= beat_status.lock_lost;
      close_fields_q.sample_gap <= beat_status.sample_gap;
      close_fields_q.code_length <= beat_cfg.code_length;
      close_fields_q.format <= beat_cfg.format;
      close_fields_q.mode <= beat_cfg.mode;
      close_fields_q.tap_spacing <= beat_cfg.tap_spacing;
      close_fields_q.kind <= beat_status.kind;
      close_fields_q.match <= beat_scrambled && beat.match;
      close_fields_q.ks_bit <= beat_scrambled ? beat_status.ks_bit : '0;
      close_fields_q.ks_block <= beat_status.ks_block;
    end
  end

  // Header fields, by wait entry
  // The store's read enable reaches a macro pin in every column, so it takes a copy of the
  // header pop of its own, formed from the same flops, and the pop's other readers stay off it.
  header_fields_t writer_fields;
  (* dont_touch *)
  logic fields_read;

  assign fields_read = pending_valid && writer_idle_q && head_answered
      && (!pending_head.capture.accepted || tracker_intake_header_room);

  tbs_ram_1r1w #(
      .WIDTH($bits(header_fields_t)),
      .DEPTH(WAITING)
  ) u_fields_store (
      .clk         (clk),
      .write_enable(close_valid_q && close_q.accepted),
      .write_addr  (close_q.entry),
      .write_data  (close_fields_q),
      .read_enable (fields_read),
      .read_addr   (pending_head.capture.entry),
      .read_data   (writer_fields)
  );

  assign pending_entry.capture = close_q;
  assign pending_entry.discarded = discarded_count_q;
  assign pending_entry.dropped_carry = dropped_carry_q;

  // The output stage is sliced so that the header writer's pop reaches the wide pending
  // entries through a gate per slice rather than through one net. The proof's small store stays
  // in one slice. The choice goes by the store's depth, because the entries of the full store
  // (48 bits) are narrower than a width rule of 64 bits would slice.
  localparam int unsigned PENDING_SLICES = (WAITING >= 64) ? 8 : 1;

  tbs_fifo #(
      .WIDTH ($bits(pending_t)),
      .DEPTH (WAITING),
      .SLICES(PENDING_SLICES)
  ) u_pending (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(close_valid_q),
      .push_ready(pending_push_ready),
      .push_data (pending_entry),
      .pop_valid (pending_valid),
      .pop_ready (pending_pop),
      .pop_data  (pending_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Header writer
  // The oldest closed capture is taken once its results are all in (or given up) and, when it
  // was accepted, a header buffer is free. Step s writes header beat s, and the step before each
  // code beat reads that code's stored words. The wait entry is given back after the last step.
  logic [HEADER_BEAT_W-1:0] writer_step_q;
  logic [RECORD_W-1:0] writer_header_q;
  logic toa_computed_q;
  logic writer_last;
  logic header_done_q;
  logic [HEADER_BEAT_W-1:0] writer_code_step;
  logic [HEADER_BEAT_W-1:0] writer_last_step;

  // Code beats start at step 2, or at step 3 after a scrambled record's keystream block
  assign writer_code_step = HEADER_BEAT_W'(HEADER_FIXED_BEATS)
      + HEADER_BEAT_W'(writer_q.capture.scrambled);
  assign writer_last_step = writer_code_step + HEADER_BEAT_W'(writer_q.capture.codes) - 1'b1;

  // The pop reads only flops, so that its wide fan-out starts early in the cycle. The writer's
  // idle flag stands in for its busy and done registers, whose own wide enables would put a
  // buffer tree in front of the pop, and the answered and header room flags are registered a
  // cycle ahead in their own units. The checker asserts that the idle flag matches.
  assign pending_pop = pending_valid && writer_idle_q && head_answered
      && (!pending_head.capture.accepted || tracker_intake_header_room);
  assign writer_last = writer_busy_q && (writer_step_q == writer_last_step);
  assign writer_busy_next = pending_pop ? pending_head.capture.accepted
      : writer_busy_q && !writer_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_busy_q <= 1'b0;
      writer_idle_q <= 1'b1;
    end else begin
      writer_busy_q <= writer_busy_next;
      writer_idle_q <= !writer_busy_next && !writer_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_step_q <= '0;
    end else if (pending_pop) begin
      writer_step_q <= '0;
    end else if (writer_busy_q) begin
      writer_step_q <= writer_step_q + 1'b1;
    end
  end

  // Writer capture
  // These registers take the head on every idle cycle with a valid head, the pop's cycle
  // included, so their wide enable comes from two flops rather than from the pop. Nothing reads
  // them until the writer starts, and they hold while it runs.
  logic writer_take;

  assign writer_take = pending_valid && writer_idle_q;

  always_ff @(posedge clk) begin
    if (writer_take) begin
      writer_q <= pending_head;
      writer_computed_q <= pending_computed;
      writer_header_q <= tracker_intake_header_entry;
    end
    if (stats_read) begin
      toa_computed_q <= writer_computed_q[code_read_addr[SLOT_IDX_W-1:0]];
    end
  end

  assign entry_release = (pending_pop && !pending_head.capture.accepted) || writer_last;

  assign stats_read = writer_busy_q && (writer_step_q + 1'b1 >= writer_code_step)
      && (writer_step_q < writer_last_step);
  assign code_read_addr = {
    writer_q.capture.entry, SLOT_IDX_W'(writer_step_q + 1'b1 - writer_code_step)
  };

  // Header beats
  logic [COUNT_W-1:0] header_dropped;
  header_fixed_t beat_zero;
  header_counts_t beat_one;
  header_code_t beat_code;

  assign header_dropped = saturate(
      SUM_W'(writer_fields.dropped_before) + SUM_W'(writer_q.dropped_carry)
  );

  always_comb begin
    beat_zero = '0;
    beat_zero.sequence_number = writer_fields.sequence_number;
    beat_zero.code_length = writer_fields.code_length;
    beat_zero.code_count = writer_q.capture.codes;
    beat_zero.format = writer_fields.format;
    beat_zero.mode = writer_fields.mode;
    beat_zero.tap_spacing = writer_fields.tap_spacing;
    beat_zero.kind = writer_fields.kind;
    beat_zero.match = writer_fields.match;
    beat_zero.ks_bit = writer_fields.ks_bit;
    beat_zero.periods_done = writer_fields.periods_done;
    beat_zero.missed_periods = writer_fields.missed_periods;
    beat_zero.flags[FLAG_MISS_RUN] = writer_fields.miss_run;
    beat_zero.flags[FLAG_LOCK_LOST] = writer_fields.lock_lost;
    beat_zero.flags[FLAG_SAMPLE_GAP] = writer_fields.sample_gap;
    beat_zero.flags[FLAG_SLIPS] = (writer_fields.slip_count != '0);
    beat_zero.flags[FLAG_CAPTURES_DROPPED] = (header_dropped != '0);
    beat_zero.flags[FLAG_RECORDS_DISCARDED] = (writer_q.discarded != '0);
    beat_zero.flags[FLAG_TOA_NOT_COMPUTED] =
        |(code_mask(writer_q.capture.codes) & ~writer_computed_q);
    beat_zero.flags[FLAG_FLOOR_NOT_APPLIED] = writer_q.capture.floor_missing;
    beat_zero.dropped = header_dropped;

    beat_one.timestamp = writer_fields.timestamp;
    beat_one.slip_count = writer_fields.slip_count;
    beat_one.discarded = writer_q.discarded;
    beat_one.clip_count = writer_fields.clip_count;

    beat_code.stats = stats_read_data;
    beat_code.toa = toa_computed_q ? toa_read_data : '0;
  end

  // Header beats reach the header store a cycle after they are formed, and the tracker hears
  // of the finished header a cycle late as well, so it never reads a beat still on its way.
  logic header_write_q;
  logic [RECORD_W+HEADER_BEAT_W-1:0] header_addr_q;
  logic [AXI_DATA_W-1:0] header_data_q;
  logic [RECORD_W-1:0] header_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_write_q <= 1'b0;
      header_done_q  <= 1'b0;
    end else begin
      header_write_q <= writer_busy_q;
      header_done_q  <= writer_last;
    end
  end

  always_ff @(posedge clk) begin
    if (writer_busy_q) begin
      header_addr_q <= {writer_header_q, writer_step_q};
      header_data_q <= (writer_step_q == '0) ? AXI_DATA_W'(beat_zero)
          : (writer_step_q == HEADER_BEAT_W'(1)) ? AXI_DATA_W'(beat_one)
          : (writer_step_q < writer_code_step) ? writer_fields.ks_block : AXI_DATA_W'(beat_code);
    end
    if (writer_last) begin
      header_record_q <= writer_header_q;
    end
  end

  assign header_write_enable = header_write_q;
  assign header_write_addr   = header_addr_q;
  assign header_write_data   = header_data_q;

  // Counts each record carries, for a give-back if it is never published
  // Written a cycle after step 0, long before the record can retire.
  carried_t carried;
  carried_t carried_q;
  logic carried_write_q;
  logic [RECORD_W-1:0] carried_record_q;

  assign carried.dropped   = header_dropped;
  assign carried.discarded = writer_q.discarded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carried_write_q <= 1'b0;
    end else begin
      carried_write_q <= writer_busy_q && (writer_step_q == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (writer_busy_q && (writer_step_q == '0)) begin
      carried_q <= carried;
      carried_record_q <= writer_header_q;
    end
  end

  tbs_ram_1r1w #(
      .WIDTH($bits(carried_t)),
      .DEPTH(RECORDS)
  ) u_carried_store (
      .clk         (clk),
      .write_enable(carried_write_q),
      .write_addr  (RECORD_ADDR_W'(carried_record_q)),
      .write_data  (carried_q),
      .read_enable (tracker_intake_lost_valid),
      .read_addr   (RECORD_ADDR_W'(tracker_intake_lost_record)),
      .read_data   (giveback)
  );

  // Release, on the last beat
  logic release_now;

  assign release_now = last_accepted || last_discarded;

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
      readout_control_release.tag <= beat.tag;
    end
  end

  assign intake_tracker_header_done   = header_done_q;
  assign intake_tracker_header_record = header_record_q;

endmodule
