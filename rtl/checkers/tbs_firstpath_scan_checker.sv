// Assertions for tbs_firstpath_scan
module tbs_firstpath_scan_checker
  import tbs_pkg::*;
  import tbs_firstpath_pkg::*;
#(
    parameter int unsigned AGE_W   = 8,
    parameter int unsigned CHUNK_W = 5,
    parameter int unsigned REL_W   = 9
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      busy,
    input logic        [  AGE_W-1:0] age,
    input logic        [       15:0] factor,
    input logic        [2*TAP_W-1:0] noise,
    input logic        [SHIFT_W-1:0] shift,
    input logic        [POWER_W-1:0] capped,
    input logic signed [  REL_W-1:0] lead_rel,
    input logic        [CHUNK_W-1:0] stage4_chunk
);

  localparam int unsigned LIMIT_W = 2 * TAP_W + 16;
  localparam int unsigned LIMIT_READY = 6;
  localparam int unsigned STAGE4_FIRST = 4;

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

  // Noise limit F x noise >> (2s + 8) in one product and one shift, held at the largest power.
  // A power never exceeds a limit that was held, so the hold leaves every comparison exact.
  logic [LIMIT_W-1:0] limit;
  logic [LIMIT_W-1:0] scaled;
  logic [POWER_W-1:0] expected;

  always_comb begin
    limit = LIMIT_W'(factor) * LIMIT_W'(noise);
    scaled = limit >> (2 * int'(shift) + 8);
    expected = (scaled > LIMIT_W'({POWER_W{1'b1}})) ? '1 : POWER_W'(scaled);
  end

  limit_capped_a :
  assert property (@(posedge clk) disable iff (!armed)
      busy && (age >= AGE_W'(LIMIT_READY)) |-> capped == expected)
  else $error("tbs_firstpath_scan: capped noise limit is not F x noise >> (2s + 8)");

  // A chunk whose earliest lane lies two or more half-chips before the peak can hold a
  // candidate, and its test in stage 5 needs the limit
  logic signed [REL_W+CHUNK_W+1:0] earliest_rel;

  assign earliest_rel = (REL_W + CHUNK_W + 2)'(lead_rel)
      - (REL_W + CHUNK_W + 2)'(stage4_chunk) * (REL_W + CHUNK_W + 2)'(SCAN_LANES)
      - (REL_W + CHUNK_W + 2)'(SCAN_LANES - 1);

  limit_in_time_a :
  assert property (@(posedge clk) disable iff (!armed)
      busy && (age >= AGE_W'(STAGE4_FIRST)) && (earliest_rel <= -2) |-> age >= AGE_W'(LIMIT_READY))
  else $error("tbs_firstpath_scan: a chunk that can hold a candidate is tested before the limit");

  // Limits over the largest power, which the cap holds
  cover property (@(posedge clk) disable iff (!armed)
      busy && (age == AGE_W'(LIMIT_READY)) && (&capped));

endmodule
