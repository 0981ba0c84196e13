// Assertions for tbs_firstpath_context
module tbs_firstpath_context_checker
  import tbs_firstpath_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                round_complete,
    input logic [         1:0] round,
    input logic [BISECT_W-1:0] low,
    input logic [         2:0] slope_negative,
    input logic [BISECT_W-1:0] next_low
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

  // Next low bound of the bisection from this round's low bound, slopes and step
  logic [1:0] level;
  logic [BISECT_W-1:0] step;
  logic [BISECT_W-1:0] expected;

  always_comb begin
    level = slope_negative[1] ? (slope_negative[2] ? 2'd3 : 2'd2)
        : (slope_negative[0] ? 2'd1 : 2'd0);
    step = (round == 2'd0) ? BISECT_W'(16) : (round == 2'd1) ? BISECT_W'(4) : BISECT_W'(1);
    expected = low + BISECT_W'(level) * step;
  end

  next_low_a :
  assert property (@(posedge clk) disable iff (!armed) round_complete |-> next_low == expected)
  else $error("tbs_firstpath_context: registered next low bound differs from its round");

endmodule
