// Two-flop synchronizer
//
// Each bit is synchronized on its own, so a multi-bit async_data must be Gray coded or held
// stable long enough for the receiving side to sample it twice.
module tbs_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_data,
    output logic [WIDTH-1:0] sync_data
);

  logic [WIDTH-1:0] capture_q;
  logic [WIDTH-1:0] stable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= RESET_VALUE;
      stable_q  <= RESET_VALUE;
    end else begin
      capture_q <= async_data;
      stable_q  <= capture_q;
    end
  end

  assign sync_data = stable_q;

endmodule
