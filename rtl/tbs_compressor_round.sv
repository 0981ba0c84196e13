// Mantissa of one value, rne(value / 2^exponent), two pipeline stages
//
// The first stage shifts and keeps the guard bit and the sticky OR of the bits below it, the
// second adds the rounding increment. The caller guarantees that the exponent makes the result
// fit, so the increment never carries out of the mantissa.
module tbs_compressor_round
  import tbs_pkg::*;
(
    input  logic                     clk,
    input  logic                     back_round_advance,
    input  logic signed [ TAP_W-1:0] back_round_value,
    input  logic        [ EXP_W-1:0] back_round_exponent,
    output logic signed [MANT_W-1:0] round_back_mantissa
);

  localparam int unsigned QUOTIENT_W = MANT_W + 1;

  // Shift
  // Above the quotient the shifted value only repeats the sign, because the exponent fits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [TAP_W:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAP_W-1:0] below_guard;
  logic [QUOTIENT_W-1:0] quotient_q;
  logic guard_q;
  logic sticky_q;

  // Bit 0 of shifted is the guard bit (bit exponent-1 of the value)
  assign shifted = $signed({back_round_value, 1'b0}) >>> back_round_exponent;
  assign below_guard = ((TAP_W'(1) << back_round_exponent) - TAP_W'(1)) >> 1;

  always_ff @(posedge clk) begin
    if (back_round_advance) begin
      quotient_q <= shifted[QUOTIENT_W:1];
      guard_q <= shifted[0];
      sticky_q <= |(back_round_value & below_guard);
    end
  end

  // Round to nearest even
  // The top bit of the rounded quotient only repeats the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUOTIENT_W-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic round_up;

  assign round_up = guard_q && (sticky_q || quotient_q[0]);
  assign rounded  = quotient_q + QUOTIENT_W'(round_up);

  always_ff @(posedge clk) begin
    if (back_round_advance) begin
      round_back_mantissa <= rounded[MANT_W-1:0];
    end
  end

endmodule
