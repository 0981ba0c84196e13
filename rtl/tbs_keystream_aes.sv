// AES-128 encryption, one round a cycle
//
// A block is taken with its key, the initial AddRoundKey is applied on the way into the state
// register, and the ten rounds follow on the next ten cycles. The round key schedule runs one
// round ahead of the state, so the round key register already holds the key of the round that
// the state is about to do, and the schedule's S-boxes never sit in series with the state's.
// The result is held in the state register for one cycle (result_valid), and a new block can be
// taken in that same cycle.
module tbs_keystream_aes
  import tbs_pkg::*;
  import tbs_keystream_sbox_pkg::*;
#(
    parameter int unsigned TAG_WIDTH = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  issue_valid,
    input  logic [KS_BLOCK_W-1:0] issue_block,
    input  logic [KS_BLOCK_W-1:0] issue_key,
    input  logic [ TAG_WIDTH-1:0] issue_tag,
    input  logic                  abort,
    output logic                  idle,
    output logic                  result_valid,
    output logic [KS_BLOCK_W-1:0] result_block,
    output logic [ TAG_WIDTH-1:0] result_tag
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BLOCK_WORDS = KS_BLOCK_W / WORD_W;
  localparam int unsigned ROUND_W = 4;
  localparam int unsigned ROUNDS = 10;
  localparam logic [BYTE_W-1:0] FIRST_ROUND_CONSTANT = 8'h01;

  typedef logic [BYTE_W-1:0] byte_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [KS_BLOCK_W-1:0] block_t;

  // Round counter: 0 idle, 1..10 the round to do, 11 result held
  typedef enum logic [ROUND_W-1:0] {
    ROUND_IDLE  = 4'd0,
    ROUND_FIRST = 4'd1,
    ROUND_LAST  = 4'(ROUNDS),
    ROUND_DONE  = 4'(ROUNDS + 1)
  } round_e;

  // Byte k of a block, byte 0 the most significant, as FIPS-197 numbers the input
  function automatic byte_t block_byte(input block_t block, input int unsigned index);
    return block[KS_BLOCK_W-1-BYTE_W*index-:BYTE_W];
  endfunction

  function automatic byte_t xtime(input byte_t value);
    return {value[BYTE_W-2:0], 1'b0} ^ (value[BYTE_W-1] ? 8'h1b : 8'h00);
  endfunction

  function automatic block_t sub_shift(input block_t state);
    block_t shifted;
    // Byte r + 4c of the result comes from row r of column c + r
    for (int unsigned column = 0; column < BLOCK_WORDS; column++) begin
      for (int unsigned row = 0; row < BLOCK_WORDS; row++) begin
        shifted[KS_BLOCK_W-1-BYTE_W*(row+BLOCK_WORDS*column)-:BYTE_W] =
            sbox(block_byte(state, row + BLOCK_WORDS * ((column + row) % BLOCK_WORDS)));
      end
    end
    return shifted;
  endfunction

  function automatic word_t mix_column(input word_t column);
    byte_t a0, a1, a2, a3;
    byte_t d0, d1, d2, d3;
    a0 = column[31:24];
    a1 = column[23:16];
    a2 = column[15:8];
    a3 = column[7:0];
    d0 = xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3;
    d1 = a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3;
    d2 = a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3;
    d3 = xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3);
    return {d0, d1, d2, d3};
  endfunction

  function automatic block_t mix_columns(input block_t state);
    block_t mixed;
    for (int unsigned column = 0; column < BLOCK_WORDS; column++) begin
      mixed[KS_BLOCK_W-1-WORD_W*column-:WORD_W] =
          mix_column(state[KS_BLOCK_W-1-WORD_W*column-:WORD_W]);
    end
    return mixed;
  endfunction

  // Next round key of the AES-128 schedule
  function automatic block_t next_round_key(input block_t key, input byte_t round_constant);
    word_t  last;
    word_t  mixed;
    block_t next;
    last = key[WORD_W-1:0];
    mixed = {
      sbox(last[23:16]) ^ round_constant, sbox(last[15:8]), sbox(last[7:0]), sbox(last[31:24])
    };
    next[127:96] = key[127:96] ^ mixed;
    next[95:64] = key[95:64] ^ next[127:96];
    next[63:32] = key[63:32] ^ next[95:64];
    next[31:0] = key[31:0] ^ next[63:32];
    return next;
  endfunction

  round_e                 round_q;
  block_t                 state_q;
  block_t                 round_key_q;
  byte_t                  round_constant_q;
  logic   [TAG_WIDTH-1:0] tag_q;
  block_t                 substituted;
  block_t                 round_output;
  logic                   in_round;

  assign in_round = round_q != ROUND_IDLE && round_q != ROUND_DONE;

  // Round datapath
  assign substituted = sub_shift(state_q);
  assign round_output = (round_q == ROUND_LAST ? substituted : mix_columns(
      substituted
  )) ^ round_key_q;

  // Round counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= ROUND_IDLE;
    end else if (issue_valid) begin
      round_q <= ROUND_FIRST;
    end else if (abort || round_q == ROUND_DONE) begin
      round_q <= ROUND_IDLE;
    end else if (in_round) begin
      round_q <= round_e'(round_q + 1'b1);
    end
  end

  // State, round key and tag
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      state_q          <= issue_block ^ issue_key;
      round_key_q      <= next_round_key(issue_key, FIRST_ROUND_CONSTANT);
      round_constant_q <= xtime(FIRST_ROUND_CONSTANT);
      tag_q            <= issue_tag;
    end else if (in_round) begin
      state_q          <= round_output;
      round_key_q      <= next_round_key(round_key_q, round_constant_q);
      round_constant_q <= xtime(round_constant_q);
    end
  end

  assign idle = round_q == ROUND_IDLE;
  assign result_valid = round_q == ROUND_DONE;
  assign result_block = state_q;
  assign result_tag = tag_q;

endmodule
