// Assertions for tbs_keystream_bank: slot order, engine results and the reader
module tbs_keystream_bank_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       restart,
    input logic       clear,
    input logic       active,
    input logic [3:0] slot_state,
    input logic       request,
    input logic       grant,
    input logic       issue_slot,
    input logic       result_valid,
    input logic       result_slot,
    input logic [2:0] read_available,
    input logic [2:0] read_count
);

  localparam logic [1:0] SLOT_EMPTY = 2'd0;
  localparam logic [1:0] SLOT_BUSY = 2'd1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic armed;
  logic holds;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  assign holds = !restart && !clear;

  // A block lands only in the slot that waits for it
  result_to_busy_slot_a :
  assert property (@(posedge clk) disable iff (!armed)
      result_valid && holds |-> slot_state[2*result_slot+:2] == SLOT_BUSY)
  else
    $error(
        "tbs_keystream_bank: a block landed in slot %0d, which did not wait for one",
        $sampled(
            result_slot
        )
    );

  grant_on_request_a :
  assert property (@(posedge clk) disable iff (!armed) grant |-> request && holds)
  else $error("tbs_keystream_bank: engine granted without a request");

  request_to_empty_slot_a :
  assert property (@(posedge clk) disable iff (!armed)
      request |-> active && slot_state[2*issue_slot+:2] == SLOT_EMPTY)
  else $error("tbs_keystream_bank: request for a slot that is not empty");

  // The reader never passes the chips it holds
  read_within_available_a :
  assert property (@(posedge clk) disable iff (!armed) read_count <= read_available)
  else
    $error(
        "tbs_keystream_bank: %0d chips read of %0d held",
        $sampled(
            read_count
        ),
        $sampled(
            read_available
        )
    );

  // Chips never leave a buffer in the cycle it restarts or empties
  read_while_held_a :
  assert property (@(posedge clk) disable iff (!armed) read_count != '0 |-> holds)
  else $error("tbs_keystream_bank: chips read from a buffer that restarts or empties");

  // An inactive buffer holds nothing
  inactive_empty_a :
  assert property (@(posedge clk) disable iff (!armed) !active |-> slot_state == '0)
  else $error("tbs_keystream_bank: an inactive buffer holds a slot");

endmodule
