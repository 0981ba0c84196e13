// DC lanes: sums of every on-time and mid-chip bin of a capture
//
// The first pass of a capture's first code streams every bin once, so we sum the root-register
// bins during that pass. The result is copied aside in the cycle after its last add, before the
// next capture's first pass can restart the sums, with the carries the sums still owe added
// in, and the floor removal of all passes of the capture reads that copy.
module tbs_postcorr_dc
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // Only the pass flags of the control word matter to the DC sums
    /* verilator lint_off UNUSEDSIGNAL */
    input  lane_ctrl_t       lanes_dc_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bin_t       [1:0] lanes_dc_ontime,
    input  bin_t       [1:0] lanes_dc_midchip,
    output tap_t             dc_holding_ontime,
    output tap_t             dc_holding_midchip
);

  logic enable;
  logic restart;
  logic done_q;
  tap_t ontime_sum;
  tap_t midchip_sum;
  tap_carry_t ontime_carry;
  tap_carry_t midchip_carry;
  tap_t ontime_q;
  tap_t midchip_q;

  assign enable  = lanes_dc_ctrl.valid && lanes_dc_ctrl.capture_first_pass;
  assign restart = lanes_dc_ctrl.first;

  // On-time sum
  tbs_postcorr_mac u_ontime_i (
      .clk           (clk),
      .enable        (enable),
      .restart       (restart),
      .chip_even_next(CHIP_PLUS),
      .chip_odd_next (CHIP_PLUS),
      .value_even    (lanes_dc_ontime[0].i),
      .value_odd     (lanes_dc_ontime[1].i),
      .sum           (ontime_sum.i),
      .carry         (ontime_carry.i)
  );

  tbs_postcorr_mac u_ontime_q (
      .clk           (clk),
      .enable        (enable),
      .restart       (restart),
      .chip_even_next(CHIP_PLUS),
      .chip_odd_next (CHIP_PLUS),
      .value_even    (lanes_dc_ontime[0].q),
      .value_odd     (lanes_dc_ontime[1].q),
      .sum           (ontime_sum.q),
      .carry         (ontime_carry.q)
  );

  // Mid-chip sum
  tbs_postcorr_mac u_midchip_i (
      .clk           (clk),
      .enable        (enable),
      .restart       (restart),
      .chip_even_next(CHIP_PLUS),
      .chip_odd_next (CHIP_PLUS),
      .value_even    (lanes_dc_midchip[0].i),
      .value_odd     (lanes_dc_midchip[1].i),
      .sum           (midchip_sum.i),
      .carry         (midchip_carry.i)
  );

  tbs_postcorr_mac u_midchip_q (
      .clk           (clk),
      .enable        (enable),
      .restart       (restart),
      .chip_even_next(CHIP_PLUS),
      .chip_odd_next (CHIP_PLUS),
      .value_even    (lanes_dc_midchip[0].q),
      .value_odd     (lanes_dc_midchip[1].q),
      .sum           (midchip_sum.q),
      .carry         (midchip_carry.q)
  );

  // Copy for the capture's floor removal
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= enable && lanes_dc_ctrl.last;
    end
  end

  always_ff @(posedge clk) begin
    if (done_q) begin
      ontime_q  <= settle_tap(ontime_sum, ontime_carry);
      midchip_q <= settle_tap(midchip_sum, midchip_carry);
    end
  end

  assign dc_holding_ontime  = ontime_q;
  assign dc_holding_midchip = midchip_q;

endmodule
