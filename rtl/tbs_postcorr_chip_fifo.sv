// Small chip queue between a code stream engine and the code window
//
// Up to three chips enter and up to two leave a cycle. The two oldest chips are always on
// the head outputs, and the writer never pushes more than the room seen at the start of the
// cycle, so a simultaneous pop never matters for overflow. A flush empties the queue and wins
// over a push or pop in the same cycle.
module tbs_postcorr_chip_fifo
  import tbs_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned ADDR_W  = $clog2(DEPTH)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic       [           1:0] push_count,
    input  code_chip_e [CHIP_LANES-1:0] push_chip,
    input  logic       [           1:0] pop_count,
    output code_chip_e [           1:0] head_chip,
    output logic       [   COUNT_W-1:0] count
);

  code_chip_e [  DEPTH-1:0] slot_q;
  logic       [  DEPTH-1:0] slot_write;
  code_chip_e [  DEPTH-1:0] slot_data;
  logic       [ ADDR_W-1:0] write_q;
  logic       [ ADDR_W-1:0] read_q;
  logic       [COUNT_W-1:0] count_q;

  // Writes
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      logic [ADDR_W-1:0] offset;
      offset = ADDR_W'(slot) - write_q;
      slot_write[slot] = offset < ADDR_W'(push_count);
      case (offset[1:0])
        2'd1: slot_data[slot] = push_chip[1];
        2'd2: slot_data[slot] = push_chip[2];
        default: slot_data[slot] = push_chip[0];
      endcase
    end
  end

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (slot_write[slot]) begin
        slot_q[slot] <= slot_data[slot];
      end
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
    end else if (flush) begin
      write_q <= '0;
    end else if (push_count != '0) begin
      write_q <= write_q + ADDR_W'(push_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (flush) begin
      read_q <= '0;
    end else if (pop_count != '0) begin
      read_q <= read_q + ADDR_W'(pop_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else if (push_count != '0 || pop_count != '0) begin
      count_q <= count_q + COUNT_W'(push_count) - COUNT_W'(pop_count);
    end
  end

  assign head_chip[0] = slot_q[read_q];
  assign head_chip[1] = slot_q[read_q+1'b1];
  assign count = count_q;

endmodule
