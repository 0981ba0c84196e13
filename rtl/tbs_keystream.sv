// Keystream generator of scrambled captures
//
// Two stream buffers share one AES-128 engine. One buffer feeds the live correlator's current
// stream, up to four chips a cycle through a four-chip output register, and the other prepares
// the first two blocks of the numberer's next slot. Every stream is named by the position of its
// next chip and the epoch of its scrambler set, and a start names the stream it wants: the
// prepared buffer if it holds it, else the current stream if it runs on into it, else the current
// buffer restarts there, which is late. The current stream has the engine first.
module tbs_keystream
  import tbs_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // Only the counter and the epoch of the scrambler set act here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scramble_cfg_t                     control_scramble_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [KS_BLOCK_W-1:0] control_keystream_key,
    input  logic                              control_scramble_load,
    input  keystream_next_t                   resampler_keystream_next,
    // Only the position and the epoch of a slot start act here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scrambled_start_t                  resampler_livecorr_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              livecorr_keystream_start,
    input  logic             [  KS_POS_W-1:0] livecorr_keystream_position,
    input  logic                              livecorr_keystream_epoch,
    input  logic             [           2:0] livecorr_keystream_take,
    output logic             [           2:0] keystream_livecorr_count,
    output logic             [           3:0] keystream_livecorr_chips,
    output logic                              keystream_control_ready,
    output logic                              keystream_control_late
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned EPOCHS = 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned CHIPS_W = KS_CHIPS_PER_CYCLE;
  localparam int unsigned TAG_WIDTH = 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [KS_POS_W-1:0] position_t;
  typedef logic [KS_BLOCK_W-1:0] block_t;

  // Scrambler sets by epoch
  // The set of control_scramble_next.epoch is always on the ports, so only the other epoch's key
  // and counter are read back from the registers. A load names a new set, and streams tagged with
  // its epoch belong to an older set of the same epoch.
  logic                next_epoch;
  block_t [EPOCHS-1:0] set_key_q;
  block_t [EPOCHS-1:0] set_counter_q;
  logic                load_valid;
  logic   [EPOCHS-1:0] epoch_stale;

  assign next_epoch = control_scramble_next.epoch;
  assign load_valid = control_scramble_load;

  for (genvar epoch = 0; epoch < EPOCHS; epoch++) begin : g_epoch
    assign epoch_stale[epoch] = load_valid && next_epoch == 1'(epoch);

    always_ff @(posedge clk) begin
      if (next_epoch == 1'(epoch)) begin
        set_key_q[epoch]     <= control_keystream_key;
        set_counter_q[epoch] <= control_scramble_next.counter;
      end
    end
  end

  // Bank roles and tags
  // A bank's tag is the position and epoch it restarted at. Only the prepared bank's tag is
  // compared, because the current stream keeps its own position at the output register.
  logic                  current_q;
  logic                  prepare_bank;
  logic                  claim_q;
  position_t [BANKS-1:0] tag_position_q;
  logic      [BANKS-1:0] tag_epoch_q;
  logic      [BANKS-1:0] tag_valid_q;
  logic      [BANKS-1:0] tag_live;

  assign prepare_bank = !current_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_tag_live
    assign tag_live[bank] = tag_valid_q[bank] && !epoch_stale[tag_epoch_q[bank]];
  end

  // Current stream at the output register
  position_t stream_position_q;
  logic      stream_epoch_q;
  logic      stream_valid_q;
  logic      stream_live;
  position_t stream_position_taken;

  assign stream_live = stream_valid_q && !epoch_stale[stream_epoch_q];
  assign stream_position_taken = stream_position_q + KS_POS_W'(livecorr_keystream_take);

  // Start of a capture's stream
  logic      pulse_valid;
  position_t pulse_position;
  logic      pulse_epoch;
  logic      prepared_named;
  logic      current_named;
  logic      pulse_prepared;
  logic      pulse_late;

  assign pulse_valid = livecorr_keystream_start;
  assign pulse_position = livecorr_keystream_position;
  assign pulse_epoch = livecorr_keystream_epoch;

  assign prepared_named = tag_live[prepare_bank] && tag_epoch_q[prepare_bank] == pulse_epoch &&
      tag_position_q[prepare_bank] == pulse_position;
  assign current_named = stream_live && stream_epoch_q == pulse_epoch &&
      stream_position_taken == pulse_position;

  assign pulse_prepared = pulse_valid && prepared_named;
  assign pulse_late = pulse_valid && !prepared_named && !current_named;

  // Slot announcements and claims
  // A slot that the prepared bank already holds claims it, and the bank keeps that stream until
  // the slot's start even though the numberer has moved on to the slot after.
  logic      announce_valid;
  position_t announce_position;
  logic      announce_epoch;
  logic      target_valid;
  logic      prepared_is_target;
  logic      claim_held;
  logic      claim_old;
  logic      claim_new;
  logic      prepare_keep;
  logic      prepare_restart;
  logic      prepare_clear;

  assign announce_valid = resampler_livecorr_start.valid;
  assign announce_position = resampler_livecorr_start.position;
  assign announce_epoch = resampler_livecorr_start.epoch;
  assign target_valid = resampler_keystream_next.valid;

  assign prepared_is_target = tag_live[prepare_bank] && tag_epoch_q[prepare_bank] == next_epoch &&
      tag_position_q[prepare_bank] == resampler_keystream_next.position;

  assign claim_held = claim_q && !pulse_prepared && tag_live[prepare_bank];
  assign claim_old = announce_valid && !pulse_prepared && tag_live[prepare_bank] &&
      tag_epoch_q[prepare_bank] == announce_epoch && tag_position_q[prepare_bank] == announce_position;
  assign claim_new = announce_valid && pulse_prepared && target_valid &&
      next_epoch == announce_epoch && resampler_keystream_next.position == announce_position;
  assign prepare_keep = claim_held || claim_old;

  // After a swap the bank that was current prepares at once. A late start restarts the current
  // bank and takes the shared restart inputs, so the preparation waits for the next cycle.
  // While the numberer shows no position, as after a load, the prepared bank keeps its stream,
  // which every start checks by name anyway. Only the bank that a swap hands back is emptied
  // then, because its tag still names the start of a stream that it has partly given out.
  assign prepare_restart = !prepare_keep && !pulse_late && target_valid &&
      (pulse_prepared || !prepared_is_target);
  assign prepare_clear = pulse_prepared && !target_valid;

  // Restart inputs
  logic      restart_epoch;
  position_t restart_position;
  block_t    restart_key;
  block_t    restart_block;
  block_t    target_block;
  block_t    late_block;
  block_t    late_counter;
  block_t    late_key;

  assign late_counter = pulse_epoch == next_epoch ? control_scramble_next.counter :
      set_counter_q[pulse_epoch];
  assign late_key = pulse_epoch == next_epoch ? control_keystream_key : set_key_q[pulse_epoch];

  assign target_block = control_scramble_next.counter +
      KS_BLOCK_W'(resampler_keystream_next.position[KS_POS_W-1:KS_BIT_W]);
  assign late_block = late_counter + KS_BLOCK_W'(pulse_position[KS_POS_W-1:KS_BIT_W]);

  assign restart_epoch = pulse_late ? pulse_epoch : next_epoch;
  assign restart_position = pulse_late ? pulse_position : resampler_keystream_next.position;
  assign restart_key = pulse_late ? late_key : control_keystream_key;
  assign restart_block = pulse_late ? late_block : target_block;

  // Role changes and bank tags
  logic             current_next;
  logic             new_stream;
  logic [BANKS-1:0] bank_restart;
  logic [BANKS-1:0] bank_clear;

  assign current_next = pulse_prepared ? prepare_bank : current_q;
  assign new_stream   = pulse_prepared || pulse_late;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_role
    assign bank_restart[bank] = (prepare_restart && !current_next == 1'(bank)) ||
        (pulse_late && current_q == 1'(bank));
    assign bank_clear[bank] = prepare_clear && !current_next == 1'(bank);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_valid_q[bank] <= 1'b0;
        tag_epoch_q[bank] <= 1'b0;
      end else if (bank_restart[bank]) begin
        tag_valid_q[bank] <= 1'b1;
        tag_epoch_q[bank] <= restart_epoch;
      end else if (bank_clear[bank] || epoch_stale[tag_epoch_q[bank]]) begin
        tag_valid_q[bank] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (bank_restart[bank]) begin
        tag_position_q[bank] <= restart_position;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= 1'b0;
      claim_q   <= 1'b0;
    end else begin
      current_q <= current_next;
      claim_q   <= claim_held || claim_old || claim_new;
    end
  end

  // Banks
  logic [     BANKS-1:0]                 bank_request;
  logic [     BANKS-1:0][KS_BLOCK_W-1:0] bank_request_block;
  logic [     BANKS-1:0][KS_BLOCK_W-1:0] bank_request_key;
  logic [     BANKS-1:0]                 bank_request_slot;
  logic [     BANKS-1:0]                 bank_grant;
  logic [     BANKS-1:0]                 bank_result;
  logic [     BANKS-1:0][           2:0] bank_available;
  logic [     BANKS-1:0][   CHIPS_W-1:0] bank_chips;
  logic [     BANKS-1:0][           2:0] bank_read_count;
  logic [     BANKS-1:0]                 bank_full;

  logic                                  engine_idle;
  logic                                  engine_result;
  logic [KS_BLOCK_W-1:0]                 engine_block;
  logic [ TAG_WIDTH-1:0]                 engine_tag;
  logic                                  engine_bank;
  logic                                  engine_slot;

  assign engine_bank = engine_tag[1];
  assign engine_slot = engine_tag[0];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_result[bank] = engine_result && engine_bank == 1'(bank);

    tbs_keystream_bank u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .restart       (bank_restart[bank]),
        .restart_block (restart_block),
        .restart_bit   (restart_position[KS_BIT_W-1:0]),
        .restart_key   (restart_key),
        .clear         (bank_clear[bank]),
        .request       (bank_request[bank]),
        .request_block (bank_request_block[bank]),
        .request_key   (bank_request_key[bank]),
        .request_slot  (bank_request_slot[bank]),
        .grant         (bank_grant[bank]),
        .result_valid  (bank_result[bank]),
        .result_slot   (engine_slot),
        .result_block  (engine_block),
        .read_available(bank_available[bank]),
        .read_chips    (bank_chips[bank]),
        .read_count    (bank_read_count[bank]),
        .full          (bank_full[bank])
    );
  end

  // Engine arbitration
  // A block in flight for a bank that restarts or empties is dropped, and the engine is free
  // again in the same cycle, so a new position does not wait for a stale block.
  logic [BANKS-1:0] bank_eligible;
  logic             engine_abort;
  logic             engine_free;
  logic             issue_valid;
  logic             issue_bank;

  assign bank_eligible = bank_request & ~bank_restart & ~bank_clear;
  assign engine_abort = !engine_idle && (bank_restart[engine_bank] || bank_clear[engine_bank]);
  assign engine_free = engine_idle || engine_result || engine_abort;
  assign issue_bank = bank_eligible[current_next] ? current_next : !current_next;
  assign issue_valid = engine_free && bank_eligible[issue_bank];

  always_comb begin
    bank_grant = '0;
    bank_grant[issue_bank] = issue_valid;
  end

  tbs_keystream_aes #(
      .TAG_WIDTH(TAG_WIDTH)
  ) u_aes (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (issue_valid),
      .issue_block (bank_request_block[issue_bank]),
      .issue_key   (bank_request_key[issue_bank]),
      .issue_tag   ({issue_bank, bank_request_slot[issue_bank]}),
      .abort       (engine_abort),
      .idle        (engine_idle),
      .result_valid(engine_result),
      .result_block(engine_block),
      .result_tag  (engine_tag)
  );

  // Output register
  // A new stream empties the register and refills it from its bank, so the chips of the old
  // stream never follow it. A stream that continues keeps its chips.
  count_t               count_q;
  logic   [CHIPS_W-1:0] chips_q;
  count_t               remaining;
  logic   [CHIPS_W-1:0] kept_chips;
  count_t               room;
  count_t               source_available;
  count_t               loaded;
  logic   [CHIPS_W-1:0] loaded_mask;
  logic   [CHIPS_W-1:0] loaded_chips;
  logic                 source_bank;

  assign source_bank = current_next;
  assign remaining = new_stream ? '0 : count_q - livecorr_keystream_take;
  assign kept_chips = new_stream ? '0 : chips_q >> livecorr_keystream_take;
  assign room = count_t'(CHIPS_W) - remaining;
  assign source_available = bank_restart[source_bank] || bank_clear[source_bank] ? '0 :
      bank_available[source_bank];
  assign loaded = source_available < room ? source_available : room;
  assign loaded_mask = CHIPS_W'((1 << loaded) - 1);
  assign loaded_chips = (bank_chips[source_bank] & loaded_mask) << remaining;

  always_comb begin
    bank_read_count = '0;
    bank_read_count[source_bank] = loaded;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q           <= '0;
      chips_q           <= '0;
      stream_valid_q    <= 1'b0;
      stream_epoch_q    <= 1'b0;
      stream_position_q <= '0;
    end else begin
      count_q <= remaining + loaded;
      chips_q <= kept_chips | loaded_chips;
      if (new_stream) begin
        stream_valid_q    <= 1'b1;
        stream_epoch_q    <= pulse_epoch;
        stream_position_q <= pulse_position;
      end else begin
        if (epoch_stale[stream_epoch_q]) begin
          stream_valid_q <= 1'b0;
        end
        if (livecorr_keystream_take != '0) begin
          stream_position_q <= stream_position_taken;
        end
      end
    end
  end

  assign keystream_livecorr_count = count_q;
  assign keystream_livecorr_chips = chips_q;

  // Status
  // Ready means the next slot's first two blocks are buffered, in the prepared bank or as the
  // current stream's own continuation.
  logic prepared_ready;
  logic continuation_ready;
  logic late_q;

  assign prepared_ready = bank_full[prepare_bank] && prepared_is_target;
  assign continuation_ready = bank_full[current_q] && stream_live && stream_epoch_q == next_epoch &&
      stream_position_q == resampler_keystream_next.position;
  assign keystream_control_ready = target_valid && (prepared_ready || continuation_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
    end else begin
      late_q <= pulse_late;
    end
  end

  assign keystream_control_late = late_q;

endmodule
