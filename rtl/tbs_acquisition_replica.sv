// Replica chip buffer of the acquisition, filled from its code stream
//
// We keep up to 64 chips of slot 0 ahead of the lanes, taking up to three a cycle from the code
// generator while the lanes read at most two. Holding chips locally lets the gap after a dwell
// skip 16 or 32 chips in one cycle, so the skip waits only for the dwell's decision and never
// for the code stream.
module tbs_acquisition_replica
  import tbs_pkg::*;
#(
    localparam int unsigned DEPTH = 64,
    localparam int unsigned POINTER_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = POINTER_W + 1,
    localparam int unsigned TAKE_W = $clog2(CHIP_LANES + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        control_replica_restart,
    input  code_chip_e [CHIP_LANES-1:0] codegen_replica_chip,
    input  logic                        codegen_replica_valid,
    output logic       [    TAKE_W-1:0] replica_codegen_take,
    input  logic       [           1:0] lanes_replica_read,
    input  logic                        control_replica_skip,
    input  logic       [ POINTER_W-1:0] control_replica_skip_chips,
    output code_chip_e [           1:0] replica_lanes_chip,
    output logic       [   COUNT_W-1:0] replica_control_count
);

  code_chip_e chip_q[DEPTH];
  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] room;
  logic [COUNT_W-1:0] skipped;

  // Stream handshake
  assign room = COUNT_W'(DEPTH) - count_q;

  always_comb begin
    replica_codegen_take = '0;
    if (codegen_replica_valid && !control_replica_restart) begin
      replica_codegen_take = (room >= COUNT_W'(CHIP_LANES)) ? TAKE_W'(CHIP_LANES) : TAKE_W'(room);
    end
  end

  assign skipped = control_replica_skip ? COUNT_W'(control_replica_skip_chips) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else if (control_replica_restart) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      write_pointer_q <= write_pointer_q + POINTER_W'(replica_codegen_take);
      read_pointer_q <= read_pointer_q + POINTER_W'(lanes_replica_read) + POINTER_W'(skipped);
      count_q <= count_q + COUNT_W'(replica_codegen_take) - COUNT_W'(lanes_replica_read) - skipped;
    end
  end

  // Chip store
  // The incoming chips are padded to four so that every two-bit offset selects a defined chip.
  code_chip_e incoming[2**TAKE_W];

  always_comb begin
    for (int lane = 0; lane < 2 ** TAKE_W; lane++) begin
      incoming[lane] = (lane < CHIP_LANES) ? codegen_replica_chip[lane] : CHIP_ZERO;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [POINTER_W-1:0] offset;
      offset = POINTER_W'(entry) - write_pointer_q;
      if (POINTER_W'(offset) < POINTER_W'(replica_codegen_take)) begin
        chip_q[entry] <= incoming[offset[TAKE_W-1:0]];
      end
    end
  end

  assign replica_lanes_chip[0] = chip_q[read_pointer_q];
  assign replica_lanes_chip[1] = chip_q[read_pointer_q+POINTER_W'(1)];
  assign replica_control_count = count_q;

endmodule
