// Assertions for tbs_ram_1r1w, with a shadow copy of the array
module tbs_ram_1r1w_checker #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              write_enable,
    input logic [ADDR_W-1:0] write_addr,
    input logic [ WIDTH-1:0] write_data,
    input logic              read_enable,
    input logic [ADDR_W-1:0] read_addr,
    input logic [ WIDTH-1:0] read_data
);

  // Shadow array
  // The RAM has no reset, so the shadow keeps a written flag per word and we only compare
  // words written once checking has begun. The flags start from an initial block, which is
  // fine here because checkers never reach synthesis.
  logic [WIDTH-1:0] shadow[DEPTH];
  bit written[DEPTH];
  bit expect_valid;
  logic [WIDTH-1:0] expect_data;

  initial begin
    expect_valid = 1'b0;
    for (int word = 0; word < DEPTH; word++) begin
      written[word] = 1'b0;
    end
  end

  // Checks begin once the RAM has been idle
  // The RAM has no reset, and a reset that is already low when the simulation starts makes no
  // falling edge, so the logic that drives the RAM may only take it at a clock edge, with random
  // enables before. Nothing is checked or recorded until an edge after time zero has seen both
  // enables low. We skip writes before that because a random start can give this block a clock
  // edge at time zero that the RAM's flops never see, so the shadow would hold a word the RAM
  // did not take.
  bit idle_seen = 1'b0;

  always @(posedge clk) begin
    if (write_enable === 1'b0 && read_enable === 1'b0 && $time > 0) begin
      idle_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (idle_seen && write_enable === 1'b1 && 32'(write_addr) < DEPTH) begin
      shadow[write_addr]  <= write_data;
      written[write_addr] <= 1'b1;
    end
    if (read_enable === 1'b1) begin
      expect_valid <= (32'(read_addr) < DEPTH) && written[read_addr];
      expect_data  <= shadow[read_addr];
    end else if (read_enable === 1'b0) begin
      expect_valid <= expect_valid;
    end else begin
      expect_valid <= 1'b0;
    end
  end

  // Known controls
  enables_known_a :
  assert property (@(posedge clk) disable iff (!idle_seen) !$isunknown({write_enable, read_enable}))
  else $error("tbs_ram_1r1w: unknown write_enable or read_enable");

  write_addr_known_a :
  assert property (@(posedge clk) disable iff (!idle_seen) write_enable |-> !$isunknown(write_addr))
  else $error("tbs_ram_1r1w: write with an unknown address");

  read_addr_known_a :
  assert property (@(posedge clk) disable iff (!idle_seen) read_enable |-> !$isunknown(read_addr))
  else $error("tbs_ram_1r1w: read with an unknown address");

  // Addresses below DEPTH
  // A depth that is not a power of two leaves address codes past the last word, where the flop
  // array would drop a write and return nothing defined on a read.
  write_addr_in_range_a :
  assert property (@(posedge clk) disable iff (!idle_seen) write_enable |-> 32'(write_addr) < DEPTH)
  else $error("tbs_ram_1r1w: write address %0d past depth %0d", write_addr, DEPTH);

  read_addr_in_range_a :
  assert property (@(posedge clk) disable iff (!idle_seen) read_enable |-> 32'(read_addr) < DEPTH)
  else $error("tbs_ram_1r1w: read address %0d past depth %0d", read_addr, DEPTH);

  // Read data, old word on a collision, held between reads
  read_data_matches_a :
  assert property (@(posedge clk) disable iff (!idle_seen) expect_valid |-> read_data === expect_data)
  else $error("tbs_ram_1r1w: read data %h, expected %h", read_data, expect_data);

endmodule
