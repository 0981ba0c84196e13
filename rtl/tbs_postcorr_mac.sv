// One 36-bit correlator sum that adds two bins times ternary chips a cycle
//
// The running sum and the two products are reduced by one carry-save row, and the two rows are
// added in three 12-bit parts. The carry out of each lower part is held in a flop and enters
// the next part one cycle later, so the stored sum is short of those pending carries, which the
// reader adds at bits 12 and 24. A minus chip enters as the inverted bin, and its +1 goes into
// the free low bit of the carry row or into the low part's carry-in. The two chips arrive a
// cycle early and are kept here, decoded, in this sum's own flops.
module tbs_postcorr_mac
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input  logic                        clk,
    input  logic                        enable,
    input  logic                        restart,
    input  code_chip_e                  chip_even_next,
    input  code_chip_e                  chip_odd_next,
    input  logic signed [    BIN_W-1:0] value_even,
    input  logic signed [    BIN_W-1:0] value_odd,
    output logic signed [    TAP_W-1:0] sum,
    output logic        [SUM_PARTS-2:0] carry
);

  // Chip copies
  // Each sum keeps its own decoded copy of the two window entries, so a window flop never
  // fans out to the product terms of the eight sums that read it. Synthesis must not join the
  // copies again.
  (* keep *)logic                 use_even_q;
  (* keep *)logic                 negate_even_q;
  (* keep *)logic                 use_odd_q;
  (* keep *)logic                 negate_odd_q;

  logic [    TAP_W-1:0] sum_q;
  logic [SUM_PARTS-2:0] carry_q;
  logic [    TAP_W-1:0] sum_next;
  logic [SUM_PARTS-2:0] carry_next;
  logic [    TAP_W-1:0] base;
  logic [    TAP_W-1:0] term_even;
  logic [    TAP_W-1:0] term_odd;
  logic                 carry_in_even;
  logic                 carry_in_odd;
  logic [    TAP_W-1:0] save_row;
  // The top bit of the row falls off, as the sum is taken modulo 2^36
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    TAP_W-1:0] majority;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    TAP_W-1:0] carry_row;

  // Chip decode
  always_ff @(posedge clk) begin
    use_even_q    <= (chip_even_next == CHIP_PLUS) || (chip_even_next == CHIP_MINUS);
    negate_even_q <= (chip_even_next == CHIP_MINUS);
    use_odd_q     <= (chip_odd_next == CHIP_PLUS) || (chip_odd_next == CHIP_MINUS);
    negate_odd_q  <= (chip_odd_next == CHIP_MINUS);
  end

  // Product terms
  assign term_even = (TAP_W'(value_even) & {TAP_W{use_even_q}}) ^ {TAP_W{negate_even_q}};
  assign carry_in_even = negate_even_q;
  assign term_odd = (TAP_W'(value_odd) & {TAP_W{use_odd_q}}) ^ {TAP_W{negate_odd_q}};
  assign carry_in_odd = negate_odd_q;

  // Carry-save row
  assign base = restart ? '0 : sum_q;
  assign save_row = base ^ term_even ^ term_odd;
  assign majority = (base & term_even) | (base & term_odd) | (term_even & term_odd);
  assign carry_row = {majority[TAP_W-2:0], carry_in_even};

  // Split carry add
  // Each part adds {save, 1} and {carry, carry-in}, and bit 0 of the result is dropped. A
  // restart drops the carries still owed to the old sum.
  for (genvar part = 0; part < SUM_PARTS; part++) begin : g_part
    localparam int unsigned LOW = part * SUM_PART_W;
    logic carry_in;
    // The carry out of the top part falls off, as does bit 0 of every part
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUM_PART_W+1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */

    if (part == 0) begin : g_low
      assign carry_in = carry_in_odd;
    end else begin : g_upper
      assign carry_in = !restart && carry_q[part-1];
    end

    assign total = {1'b0, save_row[LOW+:SUM_PART_W], 1'b1}
        + {1'b0, carry_row[LOW+:SUM_PART_W], carry_in};
    assign sum_next[LOW+:SUM_PART_W] = total[SUM_PART_W:1];

    if (part < SUM_PARTS - 1) begin : g_carry
      assign carry_next[part] = total[SUM_PART_W+1];
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      sum_q   <= sum_next;
      carry_q <= carry_next;
    end
  end

  assign sum   = sum_q;
  assign carry = carry_q;

endmodule
