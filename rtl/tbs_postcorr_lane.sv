// One correlator lane with its holding register
//
// The lane builds the on-time and mid-chip complex sums of one tap. At the end of a pass they
// are copied into the lane's own holding register, which then shifts down the lane array by two
// lanes a cycle while the next pass accumulates. The lane registers its own enable, restart,
// capture and shift one cycle ahead, so each of these drives only the lane's 144 sum bits. Its
// two window chips come a cycle ahead as well, and every sum keeps a decoded copy of them.
module tbs_postcorr_lane
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              enable_next,
    input  logic              restart_next,
    input  code_chip_e        chip_even_next,
    input  code_chip_e        chip_odd_next,
    input  bin_t        [1:0] ontime,
    input  bin_t        [1:0] midchip,
    input  logic              capture_next,
    input  logic              shift_next,
    input  hold_entry_t       hold_in,
    output hold_entry_t       hold_out
);

  // Copies of the group control, one set per lane. Synthesis must not merge them with the
  // other lanes' copies, or the fan-out they cut comes back.
  (* keep *)logic        enable_q;
  (* keep *)logic        restart_q;
  (* keep *)logic        capture_q;
  (* keep *)logic        shift_q;

  tap_t        ontime_sum;
  tap_t        midchip_sum;
  tap_carry_t  ontime_carry;
  tap_carry_t  midchip_carry;
  hold_entry_t hold_q;

  // Lane control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q  <= 1'b0;
      restart_q <= 1'b0;
      capture_q <= 1'b0;
      shift_q   <= 1'b0;
    end else begin
      enable_q  <= enable_next;
      restart_q <= restart_next;
      capture_q <= capture_next;
      shift_q   <= shift_next;
    end
  end

  tbs_postcorr_mac u_ontime_i (
      .clk           (clk),
      .enable        (enable_q),
      .restart       (restart_q),
      .chip_even_next(chip_even_next),
      .chip_odd_next (chip_odd_next),
      .value_even    (ontime[0].i),
      .value_odd     (ontime[1].i),
      .sum           (ontime_sum.i),
      .carry         (ontime_carry.i)
  );

  tbs_postcorr_mac u_ontime_q (
      .clk           (clk),
      .enable        (enable_q),
      .restart       (restart_q),
      .chip_even_next(chip_even_next),
      .chip_odd_next (chip_odd_next),
      .value_even    (ontime[0].q),
      .value_odd     (ontime[1].q),
      .sum           (ontime_sum.q),
      .carry         (ontime_carry.q)
  );

  tbs_postcorr_mac u_midchip_i (
      .clk           (clk),
      .enable        (enable_q),
      .restart       (restart_q),
      .chip_even_next(chip_even_next),
      .chip_odd_next (chip_odd_next),
      .value_even    (midchip[0].i),
      .value_odd     (midchip[1].i),
      .sum           (midchip_sum.i),
      .carry         (midchip_carry.i)
  );

  tbs_postcorr_mac u_midchip_q (
      .clk           (clk),
      .enable        (enable_q),
      .restart       (restart_q),
      .chip_even_next(chip_even_next),
      .chip_odd_next (chip_odd_next),
      .value_even    (midchip[0].q),
      .value_odd     (midchip[1].q),
      .sum           (midchip_sum.q),
      .carry         (midchip_carry.q)
  );

  // Holding register
  always_ff @(posedge clk) begin
    if (capture_q) begin
      hold_q.ontime        <= ontime_sum;
      hold_q.midchip       <= midchip_sum;
      hold_q.ontime_carry  <= ontime_carry;
      hold_q.midchip_carry <= midchip_carry;
    end else if (shift_q) begin
      hold_q <= hold_in;
    end
  end

  assign hold_out = hold_q;

endmodule
