// Assertions for the split-carry sums of a post-correlator lane or of the DC lanes
module tbs_postcorr_sums_checker
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             enable,
    input logic             restart,
    input code_chip_e       chip_even_next,
    input code_chip_e       chip_odd_next,
    input bin_t       [1:0] ontime,
    input bin_t       [1:0] midchip,
    input tap_t             ontime_sum,
    input tap_t             midchip_sum,
    input tap_carry_t       ontime_carry,
    input tap_carry_t       midchip_carry
);

  // Checks begin at the first reset
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic armed;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  function automatic logic signed [TAP_W-1:0] product(code_chip_e chip,
                                                      logic signed [BIN_W-1:0] value);
    case (chip)
      CHIP_PLUS: product = TAP_W'(value);
      CHIP_MINUS: product = -TAP_W'(value);
      default: product = '0;
    endcase
  endfunction

  // Plain running sums
  // A sum is followed from a restart for as long as its chips and bins are known. The sums have
  // no reset, and the lanes past a short code take unknown window entries, which is harmless
  // because their taps are never sent.
  code_chip_e chip_even_q;
  code_chip_e chip_odd_q;
  logic       known;
  logic       followed_q;
  tap_t       ontime_q;
  tap_t       midchip_q;
  tap_t       ontime_base;
  tap_t       midchip_base;

  always_ff @(posedge clk) begin
    chip_even_q <= chip_even_next;
    chip_odd_q  <= chip_odd_next;
  end

  assign known = !$isunknown({chip_even_q, chip_odd_q, ontime, midchip});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      followed_q <= 1'b0;
    end else if (enable) begin
      followed_q <= (restart || followed_q) && known;
    end
  end

  assign ontime_base  = restart ? '0 : ontime_q;
  assign midchip_base = restart ? '0 : midchip_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      ontime_q.i <= ontime_base.i + product(
          chip_even_q, ontime[0].i
      ) + product(
          chip_odd_q, ontime[1].i
      );
      ontime_q.q <= ontime_base.q + product(
          chip_even_q, ontime[0].q
      ) + product(
          chip_odd_q, ontime[1].q
      );
      midchip_q.i <= midchip_base.i + product(
          chip_even_q, midchip[0].i
      ) + product(
          chip_odd_q, midchip[1].i
      );
      midchip_q.q <= midchip_base.q + product(
          chip_even_q, midchip[0].q
      ) + product(
          chip_odd_q, midchip[1].q
      );
    end
  end

  // Stored parts and owed carries
  ontime_sum_a :
  assert property (@(posedge clk) disable iff (!armed) followed_q |-> settle_tap(
      ontime_sum, ontime_carry
  ) == ontime_q)
  else
    $error(
        "tbs_postcorr: on-time sum %h with carries %b owed, plain sum %h",
        ontime_sum,
        ontime_carry,
        ontime_q
    );

  midchip_sum_a :
  assert property (@(posedge clk) disable iff (!armed) followed_q |-> settle_tap(
      midchip_sum, midchip_carry
  ) == midchip_q)
  else
    $error(
        "tbs_postcorr: mid-chip sum %h with carries %b owed, plain sum %h",
        midchip_sum,
        midchip_carry,
        midchip_q
    );

endmodule
