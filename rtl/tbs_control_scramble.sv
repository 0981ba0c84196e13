// Scrambler configuration: shadow, committed and in-force sets, derived fields and the hold
//
// We keep the scrambler registers and the key apart from the other capture-level fields, because
// a commit that changes them is held for SCRAMBLE_HOLD_CYCLES before it reaches the set in force.
// During the hold the keystream prepares the new set from control_scramble_next and the key, and
// a capture start still loads the whole previous set. The commit also derives the guard periods
// G = ceil((D0 + 64) / N) with a short restoring division, the pattern length T and the burst
// length in chips, which the hold leaves ample time for.
module tbs_control_scramble
  import tbs_pkg::*;
  import tbs_control_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             regs_scramble_write_valid,
    input  logic           [AXIL_ADDR_W-1:2] regs_scramble_write_addr,
    input  logic           [AXIL_DATA_W-1:0] regs_scramble_write_data,
    input  logic           [AXIL_DATA_W-1:0] regs_scramble_write_mask,
    input  logic           [AXIL_DATA_W-1:0] regs_scramble_write_merged,
    input  mode_e                            regs_scramble_shadow_mode,
    input  logic           [ CODE_LEN_W-1:0] regs_scramble_shadow_code_length,
    input  logic           [   PERIOD_W-1:0] regs_scramble_shadow_periods,
    input  logic           [ CODE_LEN_W-1:0] regs_scramble_committed_code_length,
    input  logic                             regs_scramble_commit_accept,
    input  logic                             regs_scramble_take_shadow,
    input  logic                             regs_scramble_take_committed,
    output scramble_regs_t                   scramble_regs_shadow,
    output logic                             scramble_regs_valid,
    output logic                             scramble_regs_changes,
    output logic                             scramble_regs_hold,
    output logic                             scramble_regs_hold_end,
    output scramble_cfg_t                    scramble_regs_force,
    output scramble_cfg_t                    control_scramble_next,
    output logic           [      KEY_W-1:0] control_keystream_key,
    output logic                             control_scramble_load
);

  localparam int unsigned HOLD_W = $clog2(SCRAMBLE_HOLD_CYCLES + 1);
  localparam int unsigned DIVIDEND_W = CODE_LEN_W + 1;
  localparam int unsigned DIVIDE_STEPS = GUARD_W;
  localparam int unsigned STEP_W = $clog2(DIVIDE_STEPS + 1);
  localparam int unsigned TRIAL_W = CODE_LEN_W + DIVIDE_STEPS - 1;
  localparam int unsigned WINDOW_TAPS = LIVE_LANES;
  localparam int unsigned KEY_WORDS = KEY_W / 32;
  localparam int unsigned COUNT_SPLIT = PATTERN_COUNT_W / 2;
  localparam int unsigned LENGTH_SPLIT = CODE_LEN_W / 2;
  localparam int unsigned BASE_PART_W = PERIOD_W + PATTERN_COUNT_W - COUNT_SPLIT;
  localparam int unsigned BURST_PART_W = PERIOD_W + CODE_LEN_W - LENGTH_SPLIT;

  // Derived fields of the reset set: D0 = 0, N = 255, A = 0, P_S = 1
  localparam logic [GUARD_W-1:0] RESET_GUARD = GUARD_W'(1);
  localparam logic [PATTERN_BASE_W-1:0] RESET_BASE = PATTERN_BASE_W'(1);
  localparam logic [BURST_CHIPS_W-1:0] RESET_BURST_CHIPS = BURST_CHIPS_W'(255);
  localparam logic [BURST_PART_W-1:0] RESET_BURST_LOW =
      BURST_PART_W'(RESET_BURST_CHIPS[LENGTH_SPLIT-1:0]);
  localparam logic [BURST_PART_W-1:0] RESET_BURST_HIGH =
      BURST_PART_W'(RESET_BURST_CHIPS >> LENGTH_SPLIT);

  scramble_regs_t shadow_q;
  scramble_regs_t shadow_next;
  logic [KEY_W-1:0] key_shadow_q;
  logic [KEY_W-1:0] key_shadow_next;
  scramble_regs_t committed_q;
  logic [KEY_W-1:0] key_committed_q;
  logic [PATTERN_BASE_W-1:0] base_committed_q;
  logic [BURST_CHIPS_W-1:0] burst_committed_q;
  logic [GUARD_W-1:0] guard_committed_q;
  logic epoch_committed_q;
  scramble_cfg_t force_q;
  scramble_cfg_t committed_cfg;
  scramble_cfg_t shadow_commit_cfg;

  logic [BASE_PART_W-1:0] base_low_q;
  logic [BASE_PART_W-1:0] base_high_q;
  logic [BURST_PART_W-1:0] burst_low_q;
  logic [BURST_PART_W-1:0] burst_high_q;
  logic [PATTERN_BASE_W-1:0] shadow_base_q;
  logic [BURST_CHIPS_W-1:0] shadow_burst_q;
  logic shadow_differs_q;
  logic length_differs_q;
  logic [HOLD_W-1:0] hold_q;
  logic load_q;

  logic [DIVIDEND_W-1:0] remainder_q;
  logic [TRIAL_W-1:0] trial_q;
  logic [GUARD_W-2:0] quotient_q;
  logic [STEP_W-1:0] step_q;
  logic [TRIAL_W:0] difference;
  logic trial_fits;
  logic [DIVIDEND_W-1:0] dividend;

  logic [WINDOW_TAP_W:0] noise_end;
  logic [AXIL_ADDR_W-1:0] word_addr;

  // Shadow writes
  // The key reads back as zero, so a partial write merges with the stored key word instead of
  // the register view.
  assign word_addr = {regs_scramble_write_addr, 2'b00};

  always_comb begin
    shadow_next = shadow_q;
    key_shadow_next = key_shadow_q;
    if (regs_scramble_write_valid) begin
      unique casez (word_addr)
        ADDR_SCR_CONTROL: begin
          shadow_next.enable = regs_scramble_write_merged[0];
          shadow_next.periodic_count = regs_scramble_write_merged[15:8];
        end
        ADDR_SCR_BURST: shadow_next.burst_periods = regs_scramble_write_merged[PERIOD_W-1:0];
        ADDR_SCR_WINDOW: begin
          shadow_next.window_start = regs_scramble_write_merged[BIN_IDX_W-1:0];
          shadow_next.noise_start  = regs_scramble_write_merged[21:16];
          shadow_next.noise_log2   = regs_scramble_write_merged[26:24];
        end
        ADDR_SCR_MATCH: shadow_next.match_factor = regs_scramble_write_merged[MATCH_W-1:0];
        ADDR_SCR_ANCHOR_LO: shadow_next.anchor[31:0] = regs_scramble_write_merged;
        ADDR_SCR_ANCHOR_HI:
        shadow_next.anchor[RUN_PERIOD_W-1:32] = regs_scramble_write_merged[15:0];
        {
          ADDR_SCR_KEY_BASE[15:4], 4'b??00
        } : begin
          for (int w = 0; w < KEY_WORDS; w++) begin
            if (regs_scramble_write_addr[3:2] == 2'(w)) begin
              key_shadow_next[KEY_W-1-32*w-:32] = (key_shadow_q[KEY_W-1-32*w-:32] &
                  ~regs_scramble_write_mask) |
                  (regs_scramble_write_data & regs_scramble_write_mask);
            end
          end
        end
        {
          ADDR_SCR_COUNTER_BASE[15:4], 4'b??00
        } : begin
          for (int w = 0; w < KEY_WORDS; w++) begin
            if (regs_scramble_write_addr[3:2] == 2'(w)) begin
              shadow_next.counter[KS_BLOCK_W-1-32*w-:32] = regs_scramble_write_merged;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Checks of the shadow set
  // T <= 2^26 - 1 needs no compare of its own, because the other checks bound it by
  // 255 * 65,536 + 65,536 + 73 = 16,777,289. A log2 noise length of 7 never fits the window.
  assign noise_end = (WINDOW_TAP_W + 1)'(shadow_q.noise_start) +
      ((WINDOW_TAP_W + 1)'(1) << shadow_q.noise_log2);
  assign scramble_regs_valid = shadow_q.burst_periods >= PERIOD_W'(1) &&
      shadow_q.burst_periods <= PERIOD_W'(PERIODS_MAX) &&
      shadow_q.noise_log2 != '1 && noise_end <= (WINDOW_TAP_W + 1)'(WINDOW_TAPS) &&
      !(shadow_q.enable && regs_scramble_shadow_mode == MODE_TRACKING &&
        shadow_q.periodic_count == '0);

  // Products of the shadow set and whether a commit of it would start a hold
  // A product takes three flop stages with the shadow register, half products and then their
  // sum. That is just what the three-cycle spacing of register writes allows before a COMMIT.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= SCRAMBLE_REGS_RESET;
      key_shadow_q <= '0;
      base_low_q <= '0;
      base_high_q <= '0;
      burst_low_q <= RESET_BURST_LOW;
      burst_high_q <= RESET_BURST_HIGH;
      shadow_base_q <= RESET_BASE;
      shadow_burst_q <= RESET_BURST_CHIPS;
      shadow_differs_q <= 1'b0;
      length_differs_q <= 1'b0;
    end else begin
      shadow_q <= shadow_next;
      key_shadow_q <= key_shadow_next;

      base_low_q <= BASE_PART_W'(shadow_q.periodic_count[COUNT_SPLIT-1:0]) *
          BASE_PART_W'(regs_scramble_shadow_periods);
      base_high_q <= BASE_PART_W'(shadow_q.periodic_count[PATTERN_COUNT_W-1:COUNT_SPLIT]) *
          BASE_PART_W'(regs_scramble_shadow_periods);
      burst_low_q <= BURST_PART_W'(shadow_q.burst_periods) *
          BURST_PART_W'(regs_scramble_shadow_code_length[LENGTH_SPLIT-1:0]);
      burst_high_q <= BURST_PART_W'(shadow_q.burst_periods) *
          BURST_PART_W'(regs_scramble_shadow_code_length[CODE_LEN_W-1:LENGTH_SPLIT]);

      shadow_base_q <= (PATTERN_BASE_W'(base_high_q) << COUNT_SPLIT) +
          PATTERN_BASE_W'(base_low_q) + PATTERN_BASE_W'(shadow_q.burst_periods);
      shadow_burst_q <= (BURST_CHIPS_W'(burst_high_q) << LENGTH_SPLIT) +
          BURST_CHIPS_W'(burst_low_q);

      shadow_differs_q <= shadow_q != committed_q || key_shadow_q != key_committed_q;
      length_differs_q <= shadow_q.enable &&
          regs_scramble_shadow_code_length != regs_scramble_committed_code_length;
    end
  end

  assign scramble_regs_changes = shadow_differs_q || length_differs_q;

  // Committed set and the hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= SCRAMBLE_REGS_RESET;
      key_committed_q <= '0;
      base_committed_q <= RESET_BASE;
      burst_committed_q <= RESET_BURST_CHIPS;
      hold_q <= '0;
      load_q <= 1'b0;
      epoch_committed_q <= 1'b0;
    end else begin
      if (regs_scramble_commit_accept) begin
        committed_q <= shadow_q;
        key_committed_q <= key_shadow_q;
        base_committed_q <= shadow_base_q;
        burst_committed_q <= shadow_burst_q;
      end
      if (regs_scramble_commit_accept && scramble_regs_changes) begin
        epoch_committed_q <= !force_q.epoch;
      end
      if (regs_scramble_commit_accept && scramble_regs_changes) begin
        hold_q <= HOLD_W'(SCRAMBLE_HOLD_CYCLES);
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
      load_q <= regs_scramble_commit_accept && scramble_regs_changes;
    end
  end

  // A scrambler commit in the hold's last cycle is a second commit of that hold, so it restarts
  // the hold and the set it replaces never comes into force. Letting both happen would put that
  // set in force under the epoch that the new commit takes as well.
  assign scramble_regs_hold = hold_q != '0;
  assign scramble_regs_hold_end = hold_q == HOLD_W'(1) &&
      !(regs_scramble_commit_accept && scramble_regs_changes);

  // Guard periods
  // Every accepted commit divides D0 + 64 + N - 1 by N, one quotient bit a cycle from bit 6.
  // G never exceeds 73, so seven steps cover it, and they end long before the hold.
  assign dividend = DIVIDEND_W'(shadow_q.window_start) + DIVIDEND_W'(WINDOW_TAPS) +
      DIVIDEND_W'(regs_scramble_shadow_code_length) - DIVIDEND_W'(1);
  assign difference = (TRIAL_W + 1)'(remainder_q) - (TRIAL_W + 1)'(trial_q);
  assign trial_fits = !difference[TRIAL_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_q <= '0;
      trial_q <= '0;
      quotient_q <= '0;
      step_q <= '0;
      guard_committed_q <= RESET_GUARD;
    end else begin
      if (regs_scramble_commit_accept) begin
        remainder_q <= dividend;
        trial_q <= TRIAL_W'(regs_scramble_shadow_code_length) << (DIVIDE_STEPS - 1);
        quotient_q <= '0;
        step_q <= STEP_W'(DIVIDE_STEPS);
      end else if (step_q != '0) begin
        if (trial_fits) begin
          remainder_q <= difference[DIVIDEND_W-1:0];
        end
        trial_q <= trial_q >> 1;
        quotient_q <= {quotient_q[GUARD_W-3:0], trial_fits};
        step_q <= step_q - 1'b1;
        if (step_q == STEP_W'(1)) begin
          guard_committed_q <= {quotient_q[GUARD_W-2:0], trial_fits};
        end
      end
    end
  end

  // Committed set as the capture configuration sees it
  // A commit that starts no hold leaves D0 and N alone, so the guard periods already held apply
  // to its new pattern length.
  always_comb begin
    committed_cfg.epoch = epoch_committed_q;
    committed_cfg.enable = committed_q.enable;
    committed_cfg.periodic_count = committed_q.periodic_count;
    committed_cfg.burst_periods = committed_q.burst_periods;
    committed_cfg.guard_periods = guard_committed_q;
    committed_cfg.pattern_periods = PATTERN_PERIOD_W'(base_committed_q) +
        PATTERN_PERIOD_W'(guard_committed_q);
    committed_cfg.burst_chips = burst_committed_q;
    committed_cfg.anchor = committed_q.anchor;
    committed_cfg.window_start = committed_q.window_start;
    committed_cfg.noise_start = committed_q.noise_start;
    committed_cfg.noise_log2 = committed_q.noise_log2;
    committed_cfg.match_factor = committed_q.match_factor;
    committed_cfg.counter = committed_q.counter;
  end

  always_comb begin
    shadow_commit_cfg = committed_cfg;
    shadow_commit_cfg.pattern_periods = PATTERN_PERIOD_W'(shadow_base_q) +
        PATTERN_PERIOD_W'(guard_committed_q);
  end

  // Set in force
  // It follows a commit that starts no hold in the commit cycle, as the other capture fields do,
  // and otherwise takes the committed set with them at the end of the hold or at a run load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_q.epoch <= 1'b0;
      force_q.enable <= SCRAMBLE_REGS_RESET.enable;
      force_q.periodic_count <= SCRAMBLE_REGS_RESET.periodic_count;
      force_q.burst_periods <= SCRAMBLE_REGS_RESET.burst_periods;
      force_q.guard_periods <= RESET_GUARD;
      force_q.pattern_periods <= PATTERN_PERIOD_W'(RESET_BASE) + PATTERN_PERIOD_W'(RESET_GUARD);
      force_q.burst_chips <= RESET_BURST_CHIPS;
      force_q.anchor <= SCRAMBLE_REGS_RESET.anchor;
      force_q.window_start <= SCRAMBLE_REGS_RESET.window_start;
      force_q.noise_start <= SCRAMBLE_REGS_RESET.noise_start;
      force_q.noise_log2 <= SCRAMBLE_REGS_RESET.noise_log2;
      force_q.match_factor <= SCRAMBLE_REGS_RESET.match_factor;
      force_q.counter <= SCRAMBLE_REGS_RESET.counter;
    end else if (regs_scramble_take_shadow) begin
      force_q <= shadow_commit_cfg;
    end else if (regs_scramble_take_committed) begin
      force_q <= committed_cfg;
    end
  end

  // Settling after a hold
  // For SCRAMBLE_SETTLE_CYCLES after a hold ends, the keystream and the numberer's keystream
  // tracker go on seeing the set that has just come into force, and a new commit's load waits.
  // A slot decided in the hold's last cycle moves the numberer's position up to six cycles after
  // the end, and the keystream must see that move before a load, because it keeps the position
  // shown at the load for a slot that starts in the new hold. The hold itself runs from the
  // commit as always, and the preparation loses at most these cycles of it.
  localparam int unsigned SETTLE_W = $clog2(SCRAMBLE_SETTLE_CYCLES + 1);

  logic [SETTLE_W-1:0] settle_q;
  logic settling;
  logic force_switch;
  logic load_pending_q;
  logic [KEY_W-1:0] key_force_q;

  assign force_switch = regs_scramble_take_committed && committed_cfg.epoch != force_q.epoch;
  assign settling = settle_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
      load_pending_q <= 1'b0;
      key_force_q <= '0;
    end else begin
      if (force_switch) begin
        settle_q <= SETTLE_W'(SCRAMBLE_SETTLE_CYCLES);
      end else if (settling) begin
        settle_q <= settle_q - 1'b1;
      end
      if (!settling) begin
        load_pending_q <= 1'b0;
      end else if (load_q) begin
        load_pending_q <= 1'b1;
      end
      if (regs_scramble_take_committed || regs_scramble_take_shadow) begin
        key_force_q <= key_committed_q;
      end
    end
  end

  // Outside a hold the committed set is the one in force, or the one the restarting run will load
  assign scramble_regs_shadow  = shadow_q;
  assign scramble_regs_force   = force_q;
  assign control_scramble_next = settling ? force_q : committed_cfg;
  assign control_keystream_key = settling ? key_force_q : key_committed_q;
  assign control_scramble_load = !settling && (load_q || load_pending_q);

endmodule
