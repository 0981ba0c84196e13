// Keystream generator of scrambled captures
//
// Three stream buffers share one AES-128 engine. One buffer feeds the live correlator's current
// stream, up to four chips a cycle through a four-chip output register. The other two prepare
// streams that a start may still name: the numberer's next slot under the committed set, a slot
// that the numberer has announced, and across a commit the next slot under the set in force.
// Every stream is named by the position of its next chip, the epoch of its scrambler set and
// whether that set was in force, and a start takes the buffer that holds its name, else runs on
// in the current stream, else restarts the current buffer there, which is late. The current
// stream has the engine first.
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
    input  logic                              control_keystream_epoch,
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

  localparam int unsigned BANKS = 3;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned BANK_SLOTS = 2 ** BANK_W;
  localparam int unsigned EPOCHS = 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned CHIPS_W = KS_CHIPS_PER_CYCLE;
  localparam int unsigned TAG_WIDTH = BANK_W + 1;
  // Longer than any live start comes after its slot start at the numberer
  localparam int unsigned CLAIM_CYCLES = 64;
  localparam int unsigned CLAIM_W = $clog2(CLAIM_CYCLES + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [KS_POS_W-1:0] position_t;
  typedef logic [KS_BLOCK_W-1:0] block_t;
  typedef logic [BANK_W-1:0] bank_t;

  // Name of a buffer's stream. in_force marks a stream of a set that has been in force, which
  // is the only kind a start can name. A stream of the committed set during a hold is not.
  typedef struct packed {
    logic      valid;
    logic      in_force;
    logic      epoch;
    position_t position;
  } tag_t;

  // Scrambler sets by epoch
  // The set of control_scramble_next.epoch is always on the ports, so only the other epoch's key
  // and counter are read back from the registers.
  logic                next_epoch;
  logic                next_epoch_q;
  logic                force_epoch;
  logic                force_epoch_q;
  logic                force_switch;
  logic                load_valid;
  block_t [EPOCHS-1:0] set_key_q;
  block_t [EPOCHS-1:0] set_counter_q;

  assign next_epoch   = control_scramble_next.epoch;
  assign force_epoch  = control_keystream_epoch;
  assign load_valid   = control_scramble_load;
  assign force_switch = force_epoch != force_epoch_q;

  for (genvar epoch = 0; epoch < EPOCHS; epoch++) begin : g_epoch
    always_ff @(posedge clk) begin
      if (next_epoch == 1'(epoch)) begin
        set_key_q[epoch]     <= control_keystream_key;
        set_counter_q[epoch] <= control_scramble_next.counter;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_epoch_q  <= 1'b0;
      force_epoch_q <= 1'b0;
    end else begin
      next_epoch_q  <= next_epoch;
      force_epoch_q <= force_epoch;
    end
  end

  // Names after this cycle's load and end of hold
  // A load supersedes the streams that its epoch's last committed set prepared and that never
  // came into force. The streams of the set in force before it stay nameable through the hold,
  // because a slot decided just before the commit may still start on one. When a hold ends,
  // the streams of the new set come into force and those of the set two commits back go.
  logic      [BANKS-1:0] tag_valid_q;
  logic      [BANKS-1:0] tag_force_q;
  logic      [BANKS-1:0] tag_epoch_q;
  position_t [BANKS-1:0] tag_position_q;
  tag_t      [BANKS-1:0] tag_q;
  tag_t      [BANKS-1:0] tag_now;
  logic      [BANKS-1:0] bank_switched;
  logic      [BANKS-1:0] bank_superseded;
  logic      [BANKS-1:0] bank_retired;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_tag_now
    assign tag_q[bank] = '{
            valid: tag_valid_q[bank],
            in_force: tag_force_q[bank],
            epoch: tag_epoch_q[bank],
            position: tag_position_q[bank]
        };
    assign bank_switched[bank] = force_switch && tag_q[bank].epoch == force_epoch;
    assign bank_superseded[bank] = load_valid && tag_q[bank].epoch == next_epoch &&
        !tag_q[bank].in_force && !bank_switched[bank];
    assign bank_retired[bank] = bank_switched[bank] && tag_q[bank].in_force;

    always_comb begin
      tag_now[bank] = tag_q[bank];
      tag_now[bank].valid = tag_q[bank].valid && !bank_superseded[bank] && !bank_retired[bank];
      tag_now[bank].in_force = tag_q[bank].in_force || bank_switched[bank];
    end
  end

  // Current stream at the output register
  position_t stream_position_q;
  logic      stream_epoch_q;
  logic      stream_valid_q;
  logic      stream_retired;
  position_t stream_position_taken;

  assign stream_retired = force_switch && stream_epoch_q == force_epoch;
  assign stream_position_taken = stream_position_q + KS_POS_W'(livecorr_keystream_take);

  // Start of a capture's stream
  bank_t                 current_q;
  logic                  pulse_valid;
  position_t             pulse_position;
  logic                  pulse_epoch;
  logic      [BANKS-1:0] bank_named;
  logic                  current_named;
  logic                  pulse_taken;
  bank_t                 taken_bank;
  logic                  pulse_late;
  bank_t                 current_next;

  assign pulse_valid = livecorr_keystream_start;
  assign pulse_position = livecorr_keystream_position;
  assign pulse_epoch = livecorr_keystream_epoch;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_named
    assign bank_named[bank] = current_q != BANK_W'(bank) && tag_now[bank].valid &&
        tag_now[bank].in_force && tag_now[bank].epoch == pulse_epoch &&
        tag_now[bank].position == pulse_position;
  end

  always_comb begin
    taken_bank = '0;
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      if (bank_named[bank]) begin
        taken_bank = BANK_W'(bank);
      end
    end
  end

  assign current_named = stream_valid_q && !stream_retired && stream_epoch_q == pulse_epoch &&
      stream_position_taken == pulse_position;

  assign pulse_taken = pulse_valid && |bank_named;
  assign pulse_late = pulse_valid && !pulse_taken && !current_named;
  assign current_next = pulse_taken ? taken_bank : current_q;

  // Claims and the kept stream
  // A stream that the numberer announces is claimed until its start, or for CLAIM_CYCLES. A load
  // keeps the committed set's next slot, which was the slot of the set in force, because a slot
  // that starts in the hold still takes that set. The next announcement settles it: a slot that
  // names the kept stream claims it, and any other slot releases it. A second commit in the hold
  // leaves it kept, and a load that reuses its epoch releases it.
  logic                               announce_valid;
  position_t                          announce_position;
  logic                               announce_epoch;
  position_t                          target_position;
  logic                               target_valid;
  logic                               outgoing_live;
  logic      [BANKS-1:0]              bank_preparing;
  logic      [BANKS-1:0]              announce_named;
  logic      [BANKS-1:0]              keep_named;
  logic      [BANKS-1:0]              claimed_q;
  logic      [BANKS-1:0]              claimed_next;
  logic      [BANKS-1:0]              kept_q;
  logic      [BANKS-1:0]              kept_next;
  logic      [BANKS-1:0]              protect;
  logic      [BANKS-1:0][CLAIM_W-1:0] claim_timer_q;

  assign announce_valid = resampler_livecorr_start.valid;
  assign announce_position = resampler_livecorr_start.position;
  assign announce_epoch = resampler_livecorr_start.epoch;
  assign target_valid = resampler_keystream_next.valid;
  assign target_position = resampler_keystream_next.position;

  assign outgoing_live = load_valid && target_valid && next_epoch != next_epoch_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_protect
    assign bank_preparing[bank] = current_q != BANK_W'(bank) && current_next != BANK_W'(bank);
    assign announce_named[bank] = announce_valid && bank_preparing[bank] &&
        tag_now[bank].valid && tag_now[bank].in_force && tag_now[bank].epoch == announce_epoch &&
        tag_now[bank].position == announce_position;
    assign keep_named[bank] = outgoing_live && bank_preparing[bank] && tag_now[bank].valid &&
        tag_now[bank].in_force && tag_now[bank].epoch == next_epoch_q &&
        tag_now[bank].position == target_position;

    assign claimed_next[bank] = bank_preparing[bank] && tag_now[bank].valid &&
        (announce_named[bank] || (claimed_q[bank] && claim_timer_q[bank] != '0));
    assign kept_next[bank] = bank_preparing[bank] && tag_now[bank].valid && !announce_valid &&
        (keep_named[bank] || (kept_q[bank] && !(load_valid && tag_now[bank].epoch == next_epoch)));
    assign protect[bank] = claimed_next[bank] || kept_next[bank];
  end

  // Preparation of the committed set's next slot
  // After a swap the bank that was current prepares at once. While the numberer shows no
  // position, as after a load, the banks keep their streams, which every start checks by name
  // anyway.
  logic              target_in_force;
  logic  [BANKS-1:0] target_held;
  logic  [BANKS-1:0] bank_free;
  logic              prepared_is_target;
  logic              prepare_restart;
  bank_t             prepare_bank;

  assign target_in_force = next_epoch == force_epoch;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_target
    assign target_held[bank] = bank_preparing[bank] && tag_now[bank].valid &&
        tag_now[bank].in_force == target_in_force && tag_now[bank].epoch == next_epoch &&
        tag_now[bank].position == target_position;
    assign bank_free[bank] = current_next != BANK_W'(bank) && !protect[bank] && !target_held[bank];
  end

  assign prepared_is_target = |target_held;

  always_comb begin
    prepare_bank = '0;
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      if (bank_free[bank]) begin
        prepare_bank = BANK_W'(bank);
      end
    end
  end

  assign prepare_restart = target_valid && !prepared_is_target && |bank_free;

  // Restart inputs
  // A late start restarts the current bank under the set of its own epoch, and the preparation
  // restarts another bank under the committed set in the same cycle.
  block_t target_block;
  block_t late_block;
  block_t late_counter;
  block_t late_key;

  assign late_counter = pulse_epoch == next_epoch ? control_scramble_next.counter :
      set_counter_q[pulse_epoch];
  assign late_key = pulse_epoch == next_epoch ? control_keystream_key : set_key_q[pulse_epoch];

  assign target_block = control_scramble_next.counter +
      KS_BLOCK_W'(target_position[KS_POS_W-1:KS_BIT_W]);
  assign late_block = late_counter + KS_BLOCK_W'(pulse_position[KS_POS_W-1:KS_BIT_W]);

  // Bank restarts, clears and tags
  // The bank that a swap hands back still names the start of a stream that it has partly given
  // out, so it is emptied unless it restarts. A preparing bank whose name goes is emptied too,
  // but the current bank keeps giving out its stream whatever happens to its name.
  logic [     BANKS-1:0]                 bank_late;
  logic [BANK_SLOTS-1:0]                 bank_restart;
  logic [BANK_SLOTS-1:0]                 bank_clear;
  logic [     BANKS-1:0][KS_BLOCK_W-1:0] bank_restart_block;
  logic [     BANKS-1:0][  KS_BIT_W-1:0] bank_restart_bit;
  logic [     BANKS-1:0][KS_BLOCK_W-1:0] bank_restart_key;
  logic [     BANKS-1:0][  KS_POS_W-1:0] bank_restart_position;
  tag_t [     BANKS-1:0]                 bank_restart_tag;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_role
    assign bank_late[bank] = pulse_late && current_q == BANK_W'(bank);
    assign bank_restart[bank] = bank_late[bank] ||
        (prepare_restart && prepare_bank == BANK_W'(bank));
    assign bank_clear[bank] = !bank_restart[bank] &&
        ((pulse_taken && current_q == BANK_W'(bank)) ||
         (bank_preparing[bank] && tag_q[bank].valid && !tag_now[bank].valid));

    assign bank_restart_block[bank] = bank_late[bank] ? late_block : target_block;
    assign bank_restart_bit[bank] = bank_late[bank] ? pulse_position[KS_BIT_W-1:0] :
        target_position[KS_BIT_W-1:0];
    assign bank_restart_key[bank] = bank_late[bank] ? late_key : control_keystream_key;
    assign bank_restart_position[bank] = bank_late[bank] ? pulse_position : target_position;

    always_comb begin
      bank_restart_tag[bank].valid = 1'b1;
      bank_restart_tag[bank].position = bank_restart_position[bank];
      if (bank_late[bank]) begin
        bank_restart_tag[bank].in_force = 1'b1;
        bank_restart_tag[bank].epoch = pulse_epoch;
      end else begin
        bank_restart_tag[bank].in_force = target_in_force;
        bank_restart_tag[bank].epoch = next_epoch;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_valid_q[bank] <= 1'b0;
        tag_force_q[bank] <= 1'b0;
        tag_epoch_q[bank] <= 1'b0;
      end else if (bank_restart[bank]) begin
        tag_valid_q[bank] <= 1'b1;
        tag_force_q[bank] <= bank_restart_tag[bank].in_force;
        tag_epoch_q[bank] <= bank_restart_tag[bank].epoch;
      end else begin
        tag_valid_q[bank] <= tag_now[bank].valid && !bank_clear[bank];
        tag_force_q[bank] <= tag_now[bank].in_force;
      end
    end

    always_ff @(posedge clk) begin
      if (bank_restart[bank]) begin
        tag_position_q[bank] <= bank_restart_position[bank];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        claimed_q[bank]     <= 1'b0;
        kept_q[bank]        <= 1'b0;
        claim_timer_q[bank] <= '0;
      end else begin
        claimed_q[bank] <= claimed_next[bank];
        kept_q[bank]    <= kept_next[bank];
        if (announce_named[bank]) begin
          claim_timer_q[bank] <= CLAIM_W'(CLAIM_CYCLES);
        end else if (claim_timer_q[bank] != '0) begin
          claim_timer_q[bank] <= claim_timer_q[bank] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= '0;
    end else begin
      current_q <= current_next;
    end
  end

  // Banks
  logic  [BANK_SLOTS-1:0]                 bank_request;
  logic  [BANK_SLOTS-1:0][KS_BLOCK_W-1:0] bank_request_block;
  logic  [BANK_SLOTS-1:0][KS_BLOCK_W-1:0] bank_request_key;
  logic  [BANK_SLOTS-1:0]                 bank_request_slot;
  logic  [     BANKS-1:0]                 bank_grant;
  logic  [     BANKS-1:0]                 bank_result;
  logic  [BANK_SLOTS-1:0][           2:0] bank_available;
  logic  [BANK_SLOTS-1:0][   CHIPS_W-1:0] bank_chips;
  logic  [     BANKS-1:0][           2:0] bank_read_count;
  logic  [BANK_SLOTS-1:0]                 bank_full;

  logic                                   engine_idle;
  logic                                   engine_result;
  logic  [KS_BLOCK_W-1:0]                 engine_block;
  logic  [ TAG_WIDTH-1:0]                 engine_tag;
  bank_t                                  engine_bank;
  logic                                   engine_slot;

  assign engine_bank = engine_tag[TAG_WIDTH-1:1];
  assign engine_slot = engine_tag[0];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_result[bank] = engine_result && engine_bank == BANK_W'(bank);

    tbs_keystream_bank u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .restart       (bank_restart[bank]),
        .restart_block (bank_restart_block[bank]),
        .restart_bit   (bank_restart_bit[bank]),
        .restart_key   (bank_restart_key[bank]),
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

  // Spare bank number
  // A bank number of BANKS or more reads as an idle, empty bank. Only the engine's tag could
  // carry one, and only from a state that reset never reaches, but the read stays defined.
  for (genvar bank = BANKS; bank < BANK_SLOTS; bank++) begin : g_spare
    assign bank_restart[bank] = 1'b0;
    assign bank_clear[bank] = 1'b0;
    assign bank_request[bank] = 1'b0;
    assign bank_request_block[bank] = '0;
    assign bank_request_key[bank] = '0;
    assign bank_request_slot[bank] = 1'b0;
    assign bank_available[bank] = '0;
    assign bank_chips[bank] = '0;
    assign bank_full[bank] = 1'b0;
  end

  // Engine arbitration
  // The current stream goes first, then a claimed or kept stream, whose start comes before the
  // committed set's next slot. A block in flight for a bank that restarts or empties is dropped,
  // and the engine is free again in the same cycle, so a new position does not wait for a stale
  // block.
  logic  [BANK_SLOTS-1:0] bank_eligible;
  logic  [     BANKS-1:0] bank_urgent;
  logic                   engine_abort;
  logic                   engine_free;
  logic                   issue_valid;
  bank_t                  issue_bank;

  assign bank_eligible = bank_request & ~bank_restart & ~bank_clear;
  assign bank_urgent   = bank_eligible[BANKS-1:0] & protect;
  assign engine_abort  = !engine_idle && (bank_restart[engine_bank] || bank_clear[engine_bank]);
  assign engine_free   = engine_idle || engine_result || engine_abort;

  always_comb begin
    issue_bank = '0;
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      if (bank_eligible[bank]) begin
        issue_bank = BANK_W'(bank);
      end
    end
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      if (bank_urgent[bank]) begin
        issue_bank = BANK_W'(bank);
      end
    end
    if (bank_eligible[current_next]) begin
      issue_bank = current_next;
    end
  end

  assign issue_valid = engine_free && |bank_eligible;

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
  logic                 new_stream;
  count_t               count_q;
  logic   [CHIPS_W-1:0] chips_q;
  count_t               remaining;
  logic   [CHIPS_W-1:0] kept_chips;
  count_t               room;
  count_t               source_available;
  count_t               loaded;
  logic   [CHIPS_W-1:0] loaded_mask;
  logic   [CHIPS_W-1:0] loaded_chips;
  bank_t                source_bank;

  assign new_stream = pulse_taken || pulse_late;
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
        if (stream_retired) begin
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
  // Ready means the next slot's first two blocks are buffered, in a preparing bank or as the
  // current stream's own continuation. The current stream runs on only into a set in force.
  logic [BANKS-1:0] bank_ready;
  logic             prepared_ready;
  logic             continuation_ready;
  logic             late_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_ready
    assign bank_ready[bank] = current_q != BANK_W'(bank) && bank_full[bank] &&
        tag_q[bank].valid && tag_q[bank].in_force == target_in_force &&
        tag_q[bank].epoch == next_epoch && tag_q[bank].position == target_position;
  end

  assign prepared_ready = |bank_ready;
  assign continuation_ready = bank_full[current_q] && stream_valid_q && target_in_force &&
      stream_epoch_q == next_epoch &&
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
