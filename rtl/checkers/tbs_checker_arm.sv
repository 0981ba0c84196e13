// Start of checking for the bound checkers
module tbs_checker_arm (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen,
    output logic armed
);

  // A simulation can start with the clock and reset at random values, so a clock edge can come
  // before the testbench drives reset. Nothing is checked until a reset has been seen, and
  // edges at time zero do not count, because they only settle the starting values and reach
  // each module's copy of the clock differently.
  logic reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time > 0) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign reset_seen = reset_seen_q;
  assign armed = rst_n && reset_seen_q;

endmodule
