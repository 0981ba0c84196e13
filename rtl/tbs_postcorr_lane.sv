// One correlator lane with its holding register
//
// The lane builds the on-time and mid-chip complex sums of one tap. At the end of a pass they
// are copied into the lane's own holding register, which then shifts down the lane array by two
// lanes a cycle while the next pass accumulates.
module tbs_postcorr_lane
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input  logic              clk,
    input  logic              enable,
    input  logic              restart,
    input  code_chip_e        chip_even,
    input  code_chip_e        chip_odd,
    input  bin_t        [1:0] ontime,
    input  bin_t        [1:0] midchip,
    input  logic              capture,
    input  logic              shift,
    input  hold_entry_t       hold_in,
    output hold_entry_t       hold_out
);

  tap_t        ontime_sum;
  tap_t        midchip_sum;
  hold_entry_t hold_q;

  tbs_postcorr_mac u_ontime_i (
      .clk       (clk),
      .enable    (enable),
      .restart   (restart),
      .chip_even (chip_even),
      .chip_odd  (chip_odd),
      .value_even(ontime[0].i),
      .value_odd (ontime[1].i),
      .sum       (ontime_sum.i)
  );

  tbs_postcorr_mac u_ontime_q (
      .clk       (clk),
      .enable    (enable),
      .restart   (restart),
      .chip_even (chip_even),
      .chip_odd  (chip_odd),
      .value_even(ontime[0].q),
      .value_odd (ontime[1].q),
      .sum       (ontime_sum.q)
  );

  tbs_postcorr_mac u_midchip_i (
      .clk       (clk),
      .enable    (enable),
      .restart   (restart),
      .chip_even (chip_even),
      .chip_odd  (chip_odd),
      .value_even(midchip[0].i),
      .value_odd (midchip[1].i),
      .sum       (midchip_sum.i)
  );

  tbs_postcorr_mac u_midchip_q (
      .clk       (clk),
      .enable    (enable),
      .restart   (restart),
      .chip_even (chip_even),
      .chip_odd  (chip_odd),
      .value_even(midchip[0].q),
      .value_odd (midchip[1].q),
      .sum       (midchip_sum.q)
  );

  // Holding register
  always_ff @(posedge clk) begin
    if (capture) begin
      hold_q.ontime  <= ontime_sum;
      hold_q.midchip <= midchip_sum;
    end else if (shift) begin
      hold_q <= hold_in;
    end
  end

  assign hold_out = hold_q;

endmodule
