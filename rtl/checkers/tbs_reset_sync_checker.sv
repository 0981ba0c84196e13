// Assertions for tbs_reset_sync
module tbs_reset_sync_checker (
    input logic clk,
    input logic rst_n,
    input logic rst_n_sync
);

  // Checks begin after time zero
  // Edges at time zero only settle the random starting values and reach each module's copy of
  // the clock differently, so they are left out. The release rule looks two edges back, so it
  // waits for three edges.
  logic reset_seen;
  /* verilator lint_off UNUSEDSIGNAL */
  logic armed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] edges_seen_q = '0;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  always @(posedge clk) begin
    if ($time > 0 && edges_seen_q != 2'd3) begin
      edges_seen_q <= edges_seen_q + 1'b1;
    end
  end

  // Assertion follows rst_n at once
  // Checked from the first reset the checker has seen. A reset that is already low when the
  // simulation starts has had no falling edge, so the flops only take it at a clock edge.
  reset_asserts_a :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !rst_n_sync)
  else $error("tbs_reset_sync: rst_n_sync high while rst_n is low");

  // Release takes two clean edges
  reset_release_a :
  assert property (@(posedge clk) disable iff (edges_seen_q != 2'd3) $rose(
      rst_n_sync
  ) |-> $past(
      rst_n, 1
  ) && $past(
      rst_n, 2
  ))
  else $error("tbs_reset_sync: released without two edges of rst_n high");

endmodule
