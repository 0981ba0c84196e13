// Assertions for tbs_fifo
module tbs_fifo_checker #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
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

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic push_fire;
  logic pop_fire;
  logic pop_stall_q;
  logic out_of_reset_q;
  logic [WIDTH-1:0] pop_data_q;
  logic [COUNT_W-1:0] count_expected_q;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Reference count and last offered word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_expected_q <= '0;
      pop_stall_q <= 1'b0;
      out_of_reset_q <= 1'b0;
    end else begin
      count_expected_q <= count + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
      pop_stall_q <= pop_valid && !pop_ready;
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    pop_data_q <= pop_data;
  end

  // Known handshakes
  inputs_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({push_valid, pop_ready}))
  else $error("tbs_fifo: unknown push_valid or pop_ready");

  outputs_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({push_ready, pop_valid, count}))
  else $error("tbs_fifo: unknown push_ready, pop_valid or count");

  pop_data_known_a :
  assert property (@(posedge clk) disable iff (!armed) pop_valid |-> !$isunknown(pop_data))
  else $error("tbs_fifo: unknown pop_data while pop_valid");

  // Nothing moves in reset
  // Checked from the first reset the checker has seen. A reset that is already low when the
  // simulation starts has had no falling edge, so the flops only take it at a clock edge.
  idle_in_reset_a :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !push_ready && !pop_valid && count == '0)
  else $error("tbs_fifo: handshake open during reset");

  // Occupancy
  count_bounded_a :
  assert property (@(posedge clk) disable iff (!armed) count <= FULL)
  else $error("tbs_fifo: count %0d past depth %0d", count, DEPTH);

  count_follows_handshakes_a :
  assert property (@(posedge clk) disable iff (!armed) count == count_expected_q)
  else $error("tbs_fifo: count %0d, handshakes give %0d", count, count_expected_q);

  push_ready_means_room_a :
  assert property (@(posedge clk) disable iff (!armed) push_ready |-> count < FULL)
  else $error("tbs_fifo: push_ready with count %0d", count);

  ready_when_room_a :
  assert property (@(posedge clk) disable iff (!armed) out_of_reset_q && count < FULL |-> push_ready)
  else $error("tbs_fifo: push_ready low with room for a word");

  empty_not_valid_a :
  assert property (@(posedge clk) disable iff (!armed) (count == '0) |-> !pop_valid)
  else $error("tbs_fifo: pop_valid with count zero");

  // Offered word held until taken
  pop_held_a :
  assert property (@(posedge clk) disable iff (!armed) pop_stall_q |-> pop_valid && pop_data == pop_data_q)
  else $error("tbs_fifo: pop word dropped or changed before it was taken");

  // Every word held is offered at once, with no bubble after a word came back from the RAM
  pop_progress_a :
  assert property (@(posedge clk) disable iff (!armed) (count != '0) |-> pop_valid)
  else $error("tbs_fifo: a word is held and none is offered");

endmodule
