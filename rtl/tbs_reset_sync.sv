// Reset synchronizer: asynchronous assertion, deassertion two clock edges after rst_n rises
module tbs_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  logic capture_q;
  logic stable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
      stable_q  <= 1'b0;
    end else begin
      capture_q <= 1'b1;
      stable_q  <= capture_q;
    end
  end

  assign rst_n_sync = stable_q;

endmodule
