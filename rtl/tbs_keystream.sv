// Keystream generator of scrambled captures
//
// Two stream buffers share one AES-128 engine. One buffer feeds the live correlator's current
// stream, up to four chips a cycle through a four-chip output register, and the other prepares
// the first two blocks of the next slot from the numberer's position. A start swaps the two, so
// the prepared stream carries on under its own key while the other buffer waits for the next
// position. The current stream has the engine first, because its deadline is a block's worth of
// chips, and the preparation takes every cycle the current stream leaves.
module tbs_keystream
  import tbs_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the counter of the scrambler set acts here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scramble_cfg_t                    control_scramble_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [KS_BLOCK_W-1:0] control_keystream_key,
    input  logic                             control_scramble_load,
    input  keystream_next_t                  resampler_keystream_next,
    input  logic                             livecorr_keystream_start,
    input  logic            [           2:0] livecorr_keystream_take,
    output logic            [           2:0] keystream_livecorr_count,
    output logic            [           3:0] keystream_livecorr_chips,
    output logic                             keystream_control_ready
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned CHIPS_W = KS_CHIPS_PER_CYCLE;
  localparam int unsigned TAG_WIDTH = 2;

  typedef logic [COUNT_W-1:0] count_t;

  // Position changes
  keystream_next_t next_q;
  logic            next_moved;
  logic            prepare_restart;
  logic            prepare_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else begin
      next_q <= resampler_keystream_next;
    end
  end

  assign next_moved = resampler_keystream_next.valid != next_q.valid ||
      (resampler_keystream_next.valid && resampler_keystream_next.position != next_q.position);
  assign prepare_restart = resampler_keystream_next.valid && (next_moved || control_scramble_load);
  assign prepare_clear = !resampler_keystream_next.valid && (next_moved || control_scramble_load);

  // First counter block of the position
  logic [KS_BLOCK_W-1:0] first_block;

  assign first_block = control_scramble_next.counter +
      KS_BLOCK_W'(resampler_keystream_next.position[KS_POS_W-1:KS_BIT_W]);

  // Bank roles
  // The restart always lands on the bank that was preparing at the start of the cycle, also in
  // the cycle of a start, so a position that moves together with a start becomes the current
  // stream, as it stood in that cycle.
  logic current_q;
  logic current_next;
  logic prepare_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= 1'b0;
    end else if (livecorr_keystream_start) begin
      current_q <= !current_q;
    end
  end

  assign prepare_bank = !current_q;
  assign current_next = livecorr_keystream_start ? prepare_bank : current_q;

  // Banks
  logic [     BANKS-1:0]                 bank_restart;
  logic [     BANKS-1:0]                 bank_clear;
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
    assign bank_restart[bank] = prepare_restart && prepare_bank == 1'(bank);
    assign bank_clear[bank] = (prepare_clear && prepare_bank == 1'(bank)) ||
        (livecorr_keystream_start && current_q == 1'(bank));
    assign bank_result[bank] = engine_result && engine_bank == 1'(bank);

    tbs_keystream_bank u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .restart       (bank_restart[bank]),
        .restart_block (first_block),
        .restart_bit   (resampler_keystream_next.position[KS_BIT_W-1:0]),
        .restart_key   (control_keystream_key),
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
  // At a start the register is emptied and refilled from the prepared bank, so the chips of the
  // old stream never follow a start.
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
  assign remaining = livecorr_keystream_start ? '0 : count_q - livecorr_keystream_take;
  assign kept_chips = livecorr_keystream_start ? '0 : chips_q >> livecorr_keystream_take;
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
      count_q <= '0;
      chips_q <= '0;
    end else begin
      count_q <= remaining + loaded;
      chips_q <= kept_chips | loaded_chips;
    end
  end

  assign keystream_livecorr_count = count_q;
  assign keystream_livecorr_chips = chips_q;

  // The prepared bank holds both first blocks of the position as it stands
  assign keystream_control_ready  = bank_full[prepare_bank] && !prepare_restart && !prepare_clear;

endmodule
