// Assertions for tbs_sync
module tbs_sync_checker #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] async_data,
    input logic [WIDTH-1:0] sync_data
);

  // Checks begin at the first reset
  logic reset_seen;
  logic armed;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  localparam int unsigned LATENCY = 2;
  localparam int unsigned HISTORY = LATENCY + 1;

  logic [1:0] edges_out_of_reset_q;
  logic [WIDTH-1:0] async_history_q[HISTORY];
  logic [WIDTH-1:0] sync_data_q;
  logic settled;
  logic [WIDTH-1:0] sync_changed;

  // Clock edges since reset ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_out_of_reset_q <= '0;
    end else if (edges_out_of_reset_q != 2'(LATENCY)) begin
      edges_out_of_reset_q <= edges_out_of_reset_q + 1'b1;
    end
  end

  // Input as sampled at the last three edges
  // Only read once two edges out of reset, so these need no reset.
  always_ff @(posedge clk) begin
    async_history_q[0] <= async_data;
    for (int unsigned stage = 1; stage < HISTORY; stage++) begin
      async_history_q[stage] <= async_history_q[stage-1];
    end
    sync_data_q <= sync_data;
  end

  assign settled = armed && edges_out_of_reset_q == 2'(LATENCY);
  assign sync_changed = sync_data ^ sync_data_q;

  // Reset value
  sync_reset_value_a :
  assert property (@(posedge clk) reset_seen && !rst_n |-> sync_data == RESET_VALUE)
  else $error("tbs_sync: sync_data is not the reset value during reset");

  // Nothing passes before two edges out of reset
  sync_held_after_release_a :
  assert property (@(posedge clk) armed && !settled |-> sync_data == RESET_VALUE)
  else $error("tbs_sync: sync_data left the reset value within two edges of release");

  // A bit only changes to a value its input held two or three edges earlier
  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    sync_change_from_input_a :
    assert property (@(posedge clk) settled && sync_changed[bit_index] |->
        sync_data[bit_index] == async_history_q[LATENCY-1][bit_index] ||
        sync_data[bit_index] == async_history_q[LATENCY][bit_index])
    else $error("tbs_sync: bit %0d changed to a value its input did not hold", bit_index);
  end

  // Fixed latency of two edges
  // Control takes the trigger's edge time from sync_data and subtracts exactly this delay.
  sync_latency_a :
  assert property (@(posedge clk) settled |-> sync_data == async_history_q[LATENCY-1])
  else $error("tbs_sync: sync_data is not the input of two edges before");

  sync_known_a :
  assert property (@(posedge clk) armed |-> !$isunknown(sync_data))
  else $error("tbs_sync: unknown sync_data out of reset");

  sync_output_changes_c :
  cover property (@(posedge clk) settled && sync_changed != '0);

endmodule
