// Types shared by the readout's submodules
package tbs_readout_pkg;

  import tbs_pkg::*;

  // Record table and header store
  localparam int unsigned RECORD_W = 4;
  localparam int unsigned HEADER_BEAT_W = 3;
  localparam int unsigned RECORD_BEATS_W = 12;

  // Bursts
  localparam int unsigned BEAT_BYTES_LOG2 = 4;
  localparam int unsigned PAGE_BEATS_LOG2 = 8;
  localparam int unsigned BURST_LEN_W = 5;
  localparam int unsigned AXI_IDS = 1 << AXI_ID_W;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // Header word 3 holds the flags, so flag f is bit 96 + f of beat 0
  localparam int unsigned FLAGS_LSB = 96;

  // One burst from the tracker to the bus
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
    logic header;
    logic [RECORD_W-1:0] record;
    logic [HEADER_BEAT_W-1:0] offset;
    logic stub;
  } burst_cmd_t;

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
      input logic [PAGE_BEATS_LOG2-1:0] page_beat, input logic [RECORD_BEATS_W-1:0] beats_left,
      input logic [BURST_LEN_W-1:0] limit);
    logic [PAGE_BEATS_LOG2:0] page_room;
    logic [ RECORD_BEATS_W:0] length;
    page_room = (PAGE_BEATS_LOG2 + 1)'(1 << PAGE_BEATS_LOG2) - (PAGE_BEATS_LOG2 + 1)'(page_beat);
    length = (RECORD_BEATS_W + 1)'(beats_left);
    if ((RECORD_BEATS_W + 1)'(page_room) < length) begin
      length = (RECORD_BEATS_W + 1)'(page_room);
    end
    if ((RECORD_BEATS_W + 1)'(limit) < length) begin
      length = (RECORD_BEATS_W + 1)'(limit);
    end
    burst_length = BURST_LEN_W'(length);
  endfunction

endpackage
