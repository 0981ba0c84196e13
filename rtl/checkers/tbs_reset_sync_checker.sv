// Assertions for tbs_reset_sync
module tbs_reset_sync_checker (
    input logic clk,
    input logic rst_n,
    input logic rst_n_sync
);

  // Assertion follows rst_n at once
  // The simulation's first clock edge is left out. A reset that is already low when the
  // simulation starts has had no falling edge, so the flops only take it at that edge.
  reset_asserts_a :
  assert property (@(posedge clk) ##1 !rst_n |-> !rst_n_sync)
  else $error("tbs_reset_sync: rst_n_sync high while rst_n is low");

  // Release takes two clean edges
  reset_release_a :
  assert property (@(posedge clk) $rose(rst_n_sync) |-> $past(rst_n, 1) && $past(rst_n, 2))
  else $error("tbs_reset_sync: released without two edges of rst_n high");

endmodule
