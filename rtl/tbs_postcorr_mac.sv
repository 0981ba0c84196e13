// One 36-bit correlator sum that adds two bins times ternary chips a cycle
//
// The running sum and the two products are reduced by one carry-save row and a single carry
// add. A minus chip enters as the inverted bin, and its +1 goes into the free low bit of the
// carry row or into the adder's carry-in, so no negation sits ahead of the add.
module tbs_postcorr_mac
  import tbs_pkg::*;
(
    input  logic                    clk,
    input  logic                    enable,
    input  logic                    restart,
    input  code_chip_e              chip_even,
    input  code_chip_e              chip_odd,
    input  logic signed [BIN_W-1:0] value_even,
    input  logic signed [BIN_W-1:0] value_odd,
    output logic signed [TAP_W-1:0] sum
);

  logic [TAP_W-1:0] sum_q;
  logic [TAP_W-1:0] base;
  logic [TAP_W-1:0] term_even;
  logic [TAP_W-1:0] term_odd;
  logic             carry_in_even;
  logic             carry_in_odd;
  logic [TAP_W-1:0] save_row;
  // The carry out of the top bit falls off, as the sum is taken modulo 2^36
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TAP_W-1:0] majority;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAP_W-1:0] carry_row;
  logic [TAP_W-1:0] sum_next;

  // Product terms
  always_comb begin
    term_even = '0;
    carry_in_even = 1'b0;
    case (chip_even)
      CHIP_PLUS: term_even = TAP_W'(value_even);
      CHIP_MINUS: begin
        term_even = ~TAP_W'(value_even);
        carry_in_even = 1'b1;
      end
      default:   term_even = '0;
    endcase
  end

  always_comb begin
    term_odd = '0;
    carry_in_odd = 1'b0;
    case (chip_odd)
      CHIP_PLUS: term_odd = TAP_W'(value_odd);
      CHIP_MINUS: begin
        term_odd = ~TAP_W'(value_odd);
        carry_in_odd = 1'b1;
      end
      default:   term_odd = '0;
    endcase
  end

  // Carry-save row and carry add
  assign base = restart ? '0 : sum_q;
  assign save_row = base ^ term_even ^ term_odd;
  assign majority = (base & term_even) | (base & term_odd) | (term_even & term_odd);
  assign carry_row = {majority[TAP_W-2:0], carry_in_even};
  assign sum_next = save_row + carry_row + TAP_W'(carry_in_odd);

  always_ff @(posedge clk) begin
    if (enable) begin
      sum_q <= sum_next;
    end
  end

  assign sum = sum_q;

endmodule
