// Two-block buffer of one keystream, with its next counter block and its key
//
// A restart sets the stream's first counter block, key and bit offset, and the buffer then asks
// the AES engine for blocks in order, one for each empty slot. A block is stored bit-reversed, so
// that stream bit j of a slot is bit j of the register, and the reader takes up to four chips a
// cycle across the two slots. A slot empties when the reader leaves it, which asks for the block
// after the other slot's.
module tbs_keystream_bank
  import tbs_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  restart,
    input  logic [KS_BLOCK_W-1:0] restart_block,
    input  logic [  KS_BIT_W-1:0] restart_bit,
    input  logic [KS_BLOCK_W-1:0] restart_key,
    input  logic                  clear,
    output logic                  request,
    output logic [KS_BLOCK_W-1:0] request_block,
    output logic [KS_BLOCK_W-1:0] request_key,
    output logic                  request_slot,
    input  logic                  grant,
    input  logic                  result_valid,
    input  logic                  result_slot,
    input  logic [KS_BLOCK_W-1:0] result_block,
    output logic [           2:0] read_available,
    output logic [           3:0] read_chips,
    input  logic [           2:0] read_count,
    output logic                  full
);

  localparam int unsigned SLOTS_HELD = 2;
  localparam int unsigned POINTER_W = KS_BIT_W + 1;
  localparam int unsigned GROUP_W = KS_CHIPS_PER_CYCLE;
  localparam int unsigned GROUPS = SLOTS_HELD * KS_BLOCK_W / GROUP_W;
  localparam int unsigned GROUP_IDX_W = POINTER_W - 2;

  typedef enum logic [1:0] {
    SLOT_EMPTY = 2'd0,
    SLOT_BUSY  = 2'd1,
    SLOT_FULL  = 2'd2
  } slot_state_e;

  logic                                         active_q;
  slot_state_e [SLOTS_HELD-1:0]                 slot_state_q;
  logic                                         issue_slot_q;
  logic        [ POINTER_W-1:0]                 read_pointer_q;
  logic        [KS_BLOCK_W-1:0]                 next_block_q;
  logic        [KS_BLOCK_W-1:0]                 key_q;
  logic        [SLOTS_HELD-1:0][KS_BLOCK_W-1:0] data_q;

  logic                                         read_slot;
  logic        [    KS_BIT_W:0]                 bits_left;
  logic                                         leaving_slot;
  logic        [KS_BLOCK_W-1:0]                 result_reversed;

  // Requests to the engine
  assign request = active_q && slot_state_q[issue_slot_q] == SLOT_EMPTY;
  assign request_block = next_block_q;
  assign request_key = key_q;
  assign request_slot = issue_slot_q;

  assign full = active_q && slot_state_q[0] == SLOT_FULL && slot_state_q[1] == SLOT_FULL;

  // Chips at the read pointer
  assign read_slot = read_pointer_q[POINTER_W-1];
  assign bits_left = (KS_BIT_W + 1)'(KS_BLOCK_W) - {1'b0, read_pointer_q[KS_BIT_W-1:0]};

  always_comb begin
    read_available = '0;
    if (active_q && slot_state_q[read_slot] == SLOT_FULL) begin
      if (slot_state_q[!read_slot] == SLOT_FULL || bits_left >= (KS_BIT_W + 1)'(GROUP_W)) begin
        read_available = 3'(GROUP_W);
      end else begin
        read_available = bits_left[2:0];
      end
    end
  end

  // The window is cut from two neighbouring four-bit groups rather than from single bits
  logic [GROUP_IDX_W-1:0] group_index;
  logic [GROUP_IDX_W-1:0] group_index_next;
  logic [GROUPS-1:0][GROUP_W-1:0] groups;
  logic [2*GROUP_W-1:0] group_pair;

  assign groups = data_q;
  assign group_index = read_pointer_q[POINTER_W-1:2];
  assign group_index_next = group_index + 1'b1;
  assign group_pair = {groups[group_index_next], groups[group_index]};
  assign read_chips = GROUP_W'(group_pair >> read_pointer_q[1:0]);

  assign leaving_slot = {1'b0, read_pointer_q[KS_BIT_W-1:0]} + (KS_BIT_W + 1)'(read_count) >=
      (KS_BIT_W + 1)'(KS_BLOCK_W);

  // Stream order within a slot
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < KS_BLOCK_W; bit_index++) begin
      result_reversed[bit_index] = result_block[KS_BLOCK_W-1-bit_index];
    end
  end

  // Slot states, read pointer and issue order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      slot_state_q   <= {SLOT_EMPTY, SLOT_EMPTY};
      issue_slot_q   <= 1'b0;
      read_pointer_q <= '0;
    end else if (restart) begin
      active_q       <= 1'b1;
      slot_state_q   <= {SLOT_EMPTY, SLOT_EMPTY};
      issue_slot_q   <= 1'b0;
      read_pointer_q <= {1'b0, restart_bit};
    end else if (clear) begin
      active_q     <= 1'b0;
      slot_state_q <= {SLOT_EMPTY, SLOT_EMPTY};
    end else begin
      if (grant) begin
        slot_state_q[issue_slot_q] <= SLOT_BUSY;
        issue_slot_q <= !issue_slot_q;
      end
      if (result_valid) begin
        slot_state_q[result_slot] <= SLOT_FULL;
      end
      if (leaving_slot) begin
        slot_state_q[read_slot] <= SLOT_EMPTY;
      end
      if (read_count != '0) begin
        read_pointer_q <= read_pointer_q + POINTER_W'(read_count);
      end
    end
  end

  // Counter block, key and data
  always_ff @(posedge clk) begin
    if (restart) begin
      next_block_q <= restart_block;
      key_q        <= restart_key;
    end else if (grant) begin
      next_block_q <= next_block_q + 1'b1;
    end
  end

  for (genvar slot = 0; slot < SLOTS_HELD; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (result_valid && result_slot == 1'(slot)) begin
        data_q[slot] <= result_reversed;
      end
    end
  end

endmodule
