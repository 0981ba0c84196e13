// Assertions for the readout's burst plan flags
module tbs_readout_plan_checker
  import tbs_pkg::*;
  import tbs_readout_pkg::*;
#(
    parameter int unsigned SHORT_FLIGHT = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      aw_sized,
    input logic [               7:0] unclaimed,
    input logic [   BURST_LEN_W-1:0] aw_len,
    input logic [RECORD_BEATS_W-1:0] aw_left,
    input logic [   PAGE_ROOM_W-1:0] aw_room,
    input logic                      payload_complete,
    input logic                      payload_short,
    input logic [   BURST_LEN_W-1:0] short_len,
    input logic [               4:0] flight,
    input logic [               2:0] aw_queue_count,
    input logic [               4:0] outstanding,
    input logic                      short_room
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

  // Registered flags against the expressions they stand for
  payload_complete_ahead_a :
  assert property (@(posedge clk) disable iff (!armed)
      payload_complete == (aw_sized && !unclaimed[7] && unclaimed >= 8'(aw_len)))
  else
    $error(
        "readout: complete flag %0b with %0d beats unclaimed for a burst of %0d",
        payload_complete,
        $signed(
            unclaimed
        ),
        aw_len
    );

  flight_count_a :
  assert property (@(posedge clk) disable iff (!armed)
      5'(flight) == 5'(aw_queue_count) + outstanding)
  else
    $error(
        "readout: %0d bursts in flight, %0d queued and %0d outstanding",
        flight,
        aw_queue_count,
        outstanding
    );

  short_room_ahead_a :
  assert property (@(posedge clk) disable iff (!armed) short_room == (32'(flight) < SHORT_FLIGHT))
  else $error("readout: short-burst room flag %0b with %0d bursts in flight", short_room, flight);

  // A short burst takes beats that are in, and stays inside the full burst it shortens
  short_burst_inside_a :
  assert property (@(posedge clk) disable iff (!armed)
      payload_short |-> aw_sized && short_len != '0 && 8'(short_len) == unclaimed
      && short_len < aw_len && RECORD_BEATS_W'(short_len) < aw_left
      && PAGE_ROOM_W'(short_len) < aw_room)
  else
    $error(
        "readout: short burst of %0d beats with %0d unclaimed, %0d left, room %0d, full %0d",
        short_len,
        $signed(
            unclaimed
        ),
        aw_left,
        aw_room,
        aw_len
    );

endmodule
