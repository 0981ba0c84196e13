// Types shared by the readout's submodules
package tbs_readout_pkg;

  import tbs_pkg::*;

  // Record table and header store
  localparam int unsigned RECORD_W = 4;
  localparam int unsigned HEADER_BEAT_W = 3;
  // The largest record, raw in half-chip spacing at N = 1024 and K = 4, has 4,608 payload beats
  localparam int unsigned RECORD_BEATS_W = 13;
  localparam int unsigned COUNT_W = 16;

  // Bursts
  localparam int unsigned BEAT_BYTES_LOG2 = 4;
  localparam int unsigned STRIDE_W = 24;
  localparam int unsigned STRIDE_BEATS_W = STRIDE_W - BEAT_BYTES_LOG2;
  localparam int unsigned PAGE_BEATS_LOG2 = 8;
  localparam int unsigned PAGE_ROOM_W = PAGE_BEATS_LOG2 + 1;
  localparam int unsigned BURST_LEN_W = 5;
  localparam int unsigned AXI_IDS = 1 << AXI_ID_W;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // Header beat 0
  typedef struct packed {
    logic [COUNT_W-1:0] dropped;
    logic [KS_BIT_W-1:0] ks_bit;
    logic [8:0] flags;
    logic [MISSED_COUNT_W-1:0] missed_periods;
    logic [PERIOD_W-1:0] periods_done;
    logic [3:0] reserved_60;
    logic match;
    capture_kind_e kind;
    tap_spacing_e tap_spacing;
    mode_e mode;
    logic [1:0] reserved_54;
    format_e format;
    logic reserved_51;
    logic [CODE_COUNT_W-1:0] code_count;
    logic [4:0] reserved_43;
    logic [CODE_LEN_W-1:0] code_length;
    logic [31:0] sequence_number;
  } header_fixed_t;

  // Header beat 1
  typedef struct packed {
    logic [31:0] clip_count;
    logic [COUNT_W-1:0] discarded;
    logic [15:0] slip_count;
    logic [TIME_W-1:0] timestamp;
  } header_counts_t;

  // Statistics of one code, as the compressor sends them on its last beat
  typedef struct packed {
    logic [31:0] peak_power;
    logic [31:0] noise_mean;
  } header_stats_t;

  // Header beat 2 + k
  typedef struct packed {
    header_stats_t stats;
    logic [TIME_W-1:0] toa;
  } header_code_t;

  // One AW command from the tracker
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
  } aw_cmd_t;

  // What the W channel needs of an issued burst
  typedef struct packed {
    logic [BURST_LEN_W-1:0] len;
    logic header;
    logic [RECORD_W-1:0] record;
    logic [HEADER_BEAT_W-1:0] offset;
    logic stub;
  } burst_data_t;

  // Burst length: beats left, room to the 4 KB boundary or the burst limit, whichever is least
  function automatic logic [BURST_LEN_W-1:0] burst_length(
      input logic [PAGE_ROOM_W-1:0] page_room, input logic [RECORD_BEATS_W-1:0] beats_left,
      input logic [BURST_LEN_W-1:0] limit);
    logic [RECORD_BEATS_W-1:0] length;
    length = beats_left;
    if (RECORD_BEATS_W'(page_room) < length) begin
      length = RECORD_BEATS_W'(page_room);
    end
    if (RECORD_BEATS_W'(limit) < length) begin
      length = RECORD_BEATS_W'(limit);
    end
    burst_length = BURST_LEN_W'(length);
  endfunction

endpackage
