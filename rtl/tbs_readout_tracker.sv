// Readout ring and publication tracker
//
// A payload entry is held from a capture's first beat until every payload burst of it has its B
// response, and the record then moves on, in order, through the done queue. The header scheduler
// pairs each header built by the intake with its done-queue entry and writes it, as a stub when a
// payload burst failed, and header entries retire strictly in order. The first failed header
// halts the ring until RING_INIT, and records retired while it is halted are discarded.
module tbs_readout_tracker
  import tbs_pkg::*;
  import tbs_readout_pkg::*;
#(
    parameter int unsigned RECORDS = 16,
    parameter int unsigned WAITING = 128,
    parameter int unsigned OUTSTANDING = 16,
    parameter int unsigned MAX_BURST = 16,
    parameter int unsigned FIFO_DEPTH = 64
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  ring_cfg_t                        control_readout_ring,
    input  logic                             control_readout_ring_init,
    // Intake
    input  logic                             intake_tracker_start,
    // Header beats after the first two: K, or two for a scrambled record
    input  logic        [  CODE_COUNT_W-1:0] intake_tracker_codes,
    input  logic                             intake_tracker_fits,
    output logic                             tracker_intake_room,
    output logic                             tracker_intake_accept,
    input  logic        [RECORD_BEATS_W-1:0] intake_tracker_payload_beats,
    output logic                             tracker_intake_header_room,
    output logic        [      RECORD_W-1:0] tracker_intake_header_entry,
    input  logic                             intake_tracker_header_done,
    input  logic        [      RECORD_W-1:0] intake_tracker_header_record,
    output logic                             tracker_intake_lost_valid,
    output logic        [      RECORD_W-1:0] tracker_intake_lost_record,
    output logic                             tracker_intake_lost_counted,
    output logic                             tracker_intake_halted,
    input  logic                             payload_pushed,
    // Writer
    output logic                             tracker_writer_cmd_valid,
    input  logic                             writer_tracker_cmd_ready,
    output aw_cmd_t                          tracker_writer_cmd,
    output logic                             tracker_writer_burst_valid,
    input  logic                             writer_tracker_burst_ready,
    input  logic                             writer_tracker_lull,
    input  logic        [               1:0] writer_tracker_aw_held,
    output burst_data_t                      tracker_writer_burst,
    input  logic                             writer_tracker_b_valid,
    input  logic        [      AXI_ID_W-1:0] writer_tracker_b_id,
    input  logic                             writer_tracker_b_error,
    // Control
    output logic        [              15:0] readout_control_producer,
    output logic                             readout_control_published,
    output logic                             readout_control_bus_error,
    output logic                             readout_control_fatal,
    output logic                             tracker_busy
);

  localparam int unsigned POINTER_W = (RECORDS > 1) ? $clog2(RECORDS) : 1;
  localparam int unsigned UNCLAIMED_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned SLOT_W = 16;
  localparam int unsigned HIGH_W = AXI_ADDR_W - STRIDE_W;
  localparam int unsigned PAGE_LOW_W = BEAT_BYTES_LOG2 + PAGE_BEATS_LOG2;
  localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_LOW_W;
  localparam int unsigned PAGE_HALF_W = PAGE_W / 2;

  // Page plus one, as two half-width increments so that the carry chain stays short
  function automatic logic [PAGE_W-1:0] page_plus_one(input logic [PAGE_W-1:0] page);
    logic [PAGE_HALF_W-1:0] low_half;
    logic [PAGE_W-PAGE_HALF_W-1:0] high_half;
    low_half  = page[PAGE_HALF_W-1:0] + 1'b1;
    high_half = page[PAGE_W-1:PAGE_HALF_W] + (PAGE_W - PAGE_HALF_W)'(&page[PAGE_HALF_W-1:0]);
    return {high_half, low_half};
  endfunction

  // Ring
  logic [AXI_ADDR_W-1:0] base_q;
  logic [HIGH_W-1:0] base_high_next_q;
  logic [STRIDE_W-1:0] stride_q;
  logic [SLOT_W-1:0] count_q;
  logic [AXI_ADDR_W-1:0] alloc_addr_q;
  logic [HIGH_W-1:0] alloc_high_next_q;
  logic [SLOT_W-1:0] producer_q;
  logic halted_q;

  // Payload entries
  logic [RECORDS-1:0] entry_valid_q;
  logic [RECORDS-1:0] payload_issued_q;
  logic [RECORDS-1:0] payload_error_q;
  logic [RECORDS-1:0][AXI_ADDR_W-1:0] slot_addr_q;
  logic [RECORDS-1:0][CODE_COUNT_W-1:0] codes_q;
  logic [RECORDS-1:0][RECORD_BEATS_W-1:0] payload_beats_q;
  logic [RECORDS-1:0][OUTSTANDING_W-1:0] payload_outstanding_q;
  logic [POINTER_W-1:0] alloc_ptr_q;
  logic [POINTER_W-1:0] aw_ptr_q;
  logic [POINTER_W-1:0] done_ptr_q;

  // Header entries, one per header buffer
  logic [RECORDS-1:0] header_valid_q;
  logic [RECORDS-1:0] header_issued_q;
  logic [RECORDS-1:0] header_stub_q;
  logic [RECORDS-1:0] header_error_q;
  logic [RECORDS-1:0][OUTSTANDING_W-1:0] header_outstanding_q;
  logic [POINTER_W-1:0] build_ptr_q;
  logic [POINTER_W-1:0] hdr_ptr_q;
  logic [POINTER_W-1:0] pub_ptr_q;

  // Slot decision
  // The ring is full when the next slot to allocate is the one before the consumer, so every
  // record in flight already owns its slot. A ring of zero slots takes nothing, and neither does
  // a slot smaller than the record.
  // The slot after the current one is kept in next_slot_q, so that the full test is a compare
  // of registers and the slot increment stays off the allocation path.
  logic [SLOT_W-1:0] next_slot_q;
  logic next_slot_wraps_q;
  logic [SLOT_W-1:0] following_slot;
  logic following_wraps;
  logic ring_full;
  logic allocate;
  logic intake_discard;

  assign following_wraps = (next_slot_q + 1'b1 == count_q);
  assign following_slot = following_wraps ? '0 : next_slot_q + 1'b1;
  assign ring_full = (count_q == '0) || (next_slot_q == control_readout_ring.consumer);
  assign tracker_intake_accept = !halted_q && !ring_full && intake_tracker_fits;
  assign tracker_intake_room = !entry_valid_q[alloc_ptr_q];
  assign allocate = intake_tracker_start && tracker_intake_accept;
  assign intake_discard = intake_tracker_start && !tracker_intake_accept;

  // Slot address
  // The stride is added to the low 24 bits only. The upper bits take a copy of themselves plus
  // one, held in alloc_high_next_q, when that add carries, so no 40-bit carry chain is needed.
  logic [STRIDE_W:0] alloc_low_sum;
  logic [HIGH_W-1:0] ring_base_high;

  assign alloc_low_sum  = {1'b0, alloc_addr_q[STRIDE_W-1:0]} + {1'b0, stride_q};
  assign ring_base_high = control_readout_ring.base[AXI_ADDR_W-1:STRIDE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
      base_high_next_q <= '0;
      stride_q <= '0;
      count_q <= '0;
      next_slot_q <= '0;
      next_slot_wraps_q <= 1'b0;
      alloc_addr_q <= '0;
      alloc_high_next_q <= '0;
    end else if (control_readout_ring_init) begin
      base_q <= control_readout_ring.base;
      base_high_next_q <= ring_base_high + 1'b1;
      stride_q <= control_readout_ring.stride;
      count_q <= control_readout_ring.count;
      next_slot_q <= (control_readout_ring.count == SLOT_W'(1)) ? '0 : SLOT_W'(1);
      next_slot_wraps_q <= control_readout_ring.count == SLOT_W'(1);
      alloc_addr_q <= control_readout_ring.base;
      alloc_high_next_q <= ring_base_high + 1'b1;
    end else if (allocate) begin
      next_slot_q <= following_slot;
      next_slot_wraps_q <= following_wraps;
      if (next_slot_wraps_q) begin
        alloc_addr_q <= base_q;
        alloc_high_next_q <= base_high_next_q;
      end else begin
        alloc_addr_q[STRIDE_W-1:0] <= alloc_low_sum[STRIDE_W-1:0];
        if (alloc_low_sum[STRIDE_W]) begin
          alloc_addr_q[AXI_ADDR_W-1:STRIDE_W] <= alloc_high_next_q;
          alloc_high_next_q <= alloc_high_next_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
    end else if (allocate) begin
      alloc_ptr_q <= alloc_ptr_q + 1'b1;
    end
  end

  // Unclaimed payload beats
  // Beats reach the FIFO in record order, so the oldest unissued record owns the oldest
  // unclaimed beats.
  logic [UNCLAIMED_W:0] unclaimed_q;
  logic unclaimed_any_q;

  // Payload scheduler
  // A record's payload address is formed when it is loaded and its first burst length a cycle
  // later. After each burst the next length comes from registered counts alone. A record that
  // arrives while the scheduler is idle skips both steps: its first burst is taken from values
  // formed ahead for the next slot, one for each header size, so W can carry its first beat as
  // soon as a later burst's.
  // Bursts never cross a 4 KB page, so a burst adds only to the low 12 address bits, and the
  // page takes aw_page_next_q when a burst ends exactly on a boundary. aw_page_next_q is formed
  // from the registered page every cycle, so it lags a page change by one cycle. That is safe
  // because two crossings are at least 16 bursts apart, a load is always followed by its sizing
  // cycle, an idle start loads aw_page_next_q with its own page plus one, and a payload pushed
  // past a boundary by the header offset starts at most 96 bytes into the page. That carry of
  // the header offset is applied in the sizing cycle, or by the idle start itself.
  logic aw_loaded_q;
  logic aw_sized_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [PAGE_W-1:0] aw_page_next_q;
  logic [PAGE_W-1:0] aw_slot_next_q;
  logic aw_load_carry_q;
  logic [AXI_ADDR_W-1:0] aw_slot_addr;
  logic [PAGE_LOW_W:0] aw_load_low;
  logic [PAGE_LOW_W:0] aw_step_low;
  logic [PAGE_W-1:0] aw_page;
  logic [RECORD_BEATS_W-1:0] aw_left_q;
  logic [PAGE_ROOM_W-1:0] aw_room_q;
  logic [BURST_LEN_W-1:0] aw_len_q;
  logic aw_load;
  logic aw_start;
  logic payload_issue;
  logic payload_full;
  logic payload_short;
  logic payload_last;
  logic [BURST_LEN_W-1:0] short_len;
  logic [PAGE_LOW_W-1:0] aw_short_low;
  logic [RECORD_BEATS_W-1:0] aw_short_left;
  logic [PAGE_ROOM_W-1:0] aw_short_room;
  logic [RECORD_BEATS_W-1:0] aw_left_next;
  logic [PAGE_ROOM_W-1:0] aw_room_next;
  logic [PAGE_ROOM_W-1:0] aw_room_first;

  assign aw_load = !aw_loaded_q && entry_valid_q[aw_ptr_q] && !payload_issued_q[aw_ptr_q];
  assign payload_last = (aw_left_q == RECORD_BEATS_W'(aw_len_q));
  assign aw_room_first = PAGE_ROOM_W'(1 << PAGE_BEATS_LOG2)
      - PAGE_ROOM_W'(aw_addr_q[BEAT_BYTES_LOG2+:PAGE_BEATS_LOG2]);
  assign aw_left_next = aw_left_q - RECORD_BEATS_W'(aw_len_q);
  assign aw_slot_addr = slot_addr_q[aw_ptr_q];
  assign aw_load_low = {1'b0, aw_slot_addr[PAGE_LOW_W-1:0]}
      + ((PAGE_LOW_W + 1)'(HEADER_FIXED_BEATS + codes_q[aw_ptr_q]) << BEAT_BYTES_LOG2);
  assign aw_step_low = {1'b0, aw_addr_q[PAGE_LOW_W-1:0]}
      + ((PAGE_LOW_W + 1)'(aw_len_q) << BEAT_BYTES_LOG2);
  assign aw_page = aw_addr_q[AXI_ADDR_W-1:PAGE_LOW_W];
  assign aw_short_low = aw_addr_q[PAGE_LOW_W-1:0] + (PAGE_LOW_W'(short_len) << BEAT_BYTES_LOG2);
  assign aw_short_left = aw_left_q - RECORD_BEATS_W'(short_len);
  assign aw_short_room = aw_room_q - PAGE_ROOM_W'(short_len);
  assign aw_room_next = (aw_room_q == PAGE_ROOM_W'(aw_len_q)) ? PAGE_ROOM_W'(1 << PAGE_BEATS_LOG2)
      : aw_room_q - PAGE_ROOM_W'(aw_len_q);

  // First burst of the next slot, by header size
  // Formed a cycle after the allocation address moves, so a start waits for ahead_valid_q.
  localparam int unsigned HEADER_SIZES = 4;
  localparam int unsigned PAGE_BEATS = 1 << PAGE_BEATS_LOG2;

  logic ahead_valid_q;
  logic [HEADER_SIZES-1:0] ahead_carry_q;
  logic [HEADER_SIZES-1:0][PAGE_BEATS_LOG2-1:0] ahead_beat_q;
  logic [HEADER_SIZES-1:0][PAGE_ROOM_W-1:0] ahead_room_q;
  logic [PAGE_W-1:0] alloc_page_next_q;
  logic [PAGE_BEATS_LOG2-1:0] alloc_beat;
  logic [1:0] start_size;
  logic start_carry;
  logic [PAGE_ROOM_W-1:0] start_room;

  assign alloc_beat = alloc_addr_q[BEAT_BYTES_LOG2+:PAGE_BEATS_LOG2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_valid_q <= 1'b0;
      alloc_page_next_q <= '0;
    end else begin
      ahead_valid_q <= !(allocate || control_readout_ring_init);
      alloc_page_next_q <= page_plus_one(alloc_addr_q[AXI_ADDR_W-1:PAGE_LOW_W]);
    end
  end

  for (genvar size = 0; size < int'(HEADER_SIZES); size++) begin : g_ahead
    localparam int unsigned HEADER = HEADER_FIXED_BEATS + 1 + size;
    logic carry;

    assign carry = (alloc_beat >= PAGE_BEATS_LOG2'(PAGE_BEATS - HEADER));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ahead_carry_q[size] <= 1'b0;
        ahead_beat_q[size]  <= '0;
        ahead_room_q[size]  <= '0;
      end else begin
        ahead_carry_q[size] <= carry;
        ahead_beat_q[size] <= alloc_beat + PAGE_BEATS_LOG2'(HEADER);
        ahead_room_q[size] <= (carry ? PAGE_ROOM_W'(2 * PAGE_BEATS - HEADER)
            : PAGE_ROOM_W'(PAGE_BEATS - HEADER)) - PAGE_ROOM_W'(alloc_beat);
      end
    end
  end

  // An idle start: the scheduler holds no record and the new one is next in line
  assign aw_start = allocate && ahead_valid_q && !aw_loaded_q && (aw_ptr_q == alloc_ptr_q);
  assign start_size = 2'(intake_tracker_codes - 1'b1);
  assign start_carry = ahead_carry_q[start_size];
  assign start_room = ahead_room_q[start_size];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_loaded_q <= 1'b0;
      aw_sized_q <= 1'b0;
      aw_addr_q <= '0;
      aw_load_carry_q <= 1'b0;
      aw_left_q <= '0;
      aw_room_q <= '0;
      aw_len_q <= '0;
    end else if (aw_start) begin
      aw_loaded_q <= 1'b1;
      aw_sized_q <= 1'b1;
      aw_addr_q <= {
        start_carry ? alloc_page_next_q : alloc_addr_q[AXI_ADDR_W-1:PAGE_LOW_W],
        ahead_beat_q[start_size],
        alloc_addr_q[BEAT_BYTES_LOG2-1:0]
      };
      aw_load_carry_q <= 1'b0;
      aw_left_q <= intake_tracker_payload_beats;
      aw_room_q <= start_room;
      aw_len_q <= burst_length(start_room, intake_tracker_payload_beats, BURST_LEN_W'(MAX_BURST));
    end else if (aw_load) begin
      aw_loaded_q <= 1'b1;
      aw_addr_q <= {aw_slot_addr[AXI_ADDR_W-1:PAGE_LOW_W], aw_load_low[PAGE_LOW_W-1:0]};
      aw_load_carry_q <= aw_load_low[PAGE_LOW_W];
      aw_left_q <= payload_beats_q[aw_ptr_q];
    end else if (aw_loaded_q && !aw_sized_q) begin
      aw_sized_q <= 1'b1;
      if (aw_load_carry_q) begin
        aw_addr_q[AXI_ADDR_W-1:PAGE_LOW_W] <= aw_slot_next_q;
      end
      aw_room_q <= aw_room_first;
      aw_len_q  <= burst_length(aw_room_first, aw_left_q, BURST_LEN_W'(MAX_BURST));
    end else if (payload_full) begin
      aw_loaded_q <= !payload_last;
      aw_sized_q <= !payload_last;
      aw_addr_q[PAGE_LOW_W-1:0] <= aw_step_low[PAGE_LOW_W-1:0];
      if (aw_step_low[PAGE_LOW_W]) begin
        aw_addr_q[AXI_ADDR_W-1:PAGE_LOW_W] <= aw_page_next_q;
      end
      aw_left_q <= aw_left_next;
      aw_room_q <= aw_room_next;
      aw_len_q  <= burst_length(aw_room_next, aw_left_next, BURST_LEN_W'(MAX_BURST));
    end else if (payload_short) begin
      // A short burst is shorter than the full one, so it ends inside the page and before the
      // record's end. Its steps are formed from registers alone.
      aw_addr_q[PAGE_LOW_W-1:0] <= aw_short_low;
      aw_left_q <= aw_short_left;
      aw_room_q <= aw_short_room;
      aw_len_q <= burst_length(aw_short_room, aw_short_left, BURST_LEN_W'(MAX_BURST));
    end
  end

  // The record pointer moves on its own enable, out of the load's priority chain, because the
  // load's entry lookup is too slow to gate it. A payload burst issues only while the record
  // is loaded and sized, never together with a load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ptr_q <= '0;
    end else if (payload_full && payload_last) begin
      aw_ptr_q <= aw_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_page_next_q <= '0;
      aw_slot_next_q <= '0;
    end else begin
      aw_page_next_q <= aw_start ? alloc_page_next_q : page_plus_one(aw_page);
      aw_slot_next_q <= page_plus_one(aw_slot_addr[AXI_ADDR_W-1:PAGE_LOW_W]);
    end
  end

  // A full burst normally waits until all its beats are in, and a short burst takes exactly the
  // beats that are in. Only the early burst of a busy ID table claims beats still to come, so
  // the count goes below zero by up to a burst less one beat. The flags beside it are formed
  // from the next state, so that the plan waits for no compare.
  logic [UNCLAIMED_W:0] unclaimed_next;
  logic [UNCLAIMED_W:0] unclaimed_kept;
  logic [UNCLAIMED_W:0] unclaimed_spent;
  logic [UNCLAIMED_W:0] unclaimed_pushed;
  logic payload_complete_q;
  logic payload_complete_next;

  // The count covers a burst of the least of three lengths when it reaches any of them
  function automatic logic covers(input logic [UNCLAIMED_W:0] count,
                                  input logic [PAGE_ROOM_W-1:0] room,
                                  input logic [RECORD_BEATS_W-1:0] left);
    logic [RECORD_BEATS_W-1:0] beats;
    beats = RECORD_BEATS_W'(count[UNCLAIMED_W-1:0]);
    covers = !count[UNCLAIMED_W] && (beats >= RECORD_BEATS_W'(room) || beats >= left
        || beats >= RECORD_BEATS_W'(MAX_BURST));
  endfunction

  assign short_len = BURST_LEN_W'(unclaimed_q);
  assign unclaimed_pushed = (UNCLAIMED_W + 1)'(payload_pushed);
  assign unclaimed_kept = unclaimed_q + unclaimed_pushed;
  assign unclaimed_spent = unclaimed_kept - (UNCLAIMED_W + 1)'(aw_len_q);
  assign unclaimed_next = payload_short ? unclaimed_pushed
      : payload_full ? unclaimed_spent : unclaimed_kept;

  // In the order of the burst scheduler's own steps
  always_comb begin
    if (aw_start) begin
      payload_complete_next = covers(unclaimed_kept, start_room, intake_tracker_payload_beats);
    end else if (aw_load) begin
      payload_complete_next = 1'b0;
    end else if (aw_loaded_q && !aw_sized_q) begin
      payload_complete_next = covers(unclaimed_kept, aw_room_first, aw_left_q);
    end else if (payload_full) begin
      payload_complete_next = !payload_last && covers(unclaimed_spent, aw_room_next, aw_left_next);
    end else if (payload_short) begin
      payload_complete_next = covers(unclaimed_pushed, aw_short_room, aw_short_left);
    end else begin
      payload_complete_next = aw_sized_q && !unclaimed_kept[UNCLAIMED_W]
          && (unclaimed_kept[UNCLAIMED_W-1:0] >= UNCLAIMED_W'(aw_len_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unclaimed_q <= '0;
      unclaimed_any_q <= 1'b0;
      payload_complete_q <= 1'b0;
    end else begin
      unclaimed_q <= unclaimed_next;
      unclaimed_any_q <= !unclaimed_next[UNCLAIMED_W] && (unclaimed_next != '0);
      payload_complete_q <= payload_complete_next;
    end
  end

  // Payload done
  // The oldest payload entry leaves once all its bursts are issued and answered. A record in the
  // done queue either still holds a wait entry of the intake or a built header entry, so the
  // queue never fills.
  localparam int unsigned DONE_DEPTH = WAITING + RECORDS;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] slot_addr;
    logic [CODE_COUNT_W-1:0] codes;
    logic payload_error;
  } done_t;

  done_t done_entry;
  done_t done_head;
  done_t done_queue_head;
  logic  done_queue_valid;
  logic  done_hold_q;
  logic  done_ready;
  logic  done_valid;
  logic  done_pop;
  // The queue has room by construction; the checker watches push_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic  done_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign done_ready = entry_valid_q[done_ptr_q] && payload_issued_q[done_ptr_q]
      && (payload_outstanding_q[done_ptr_q] == '0);
  assign done_entry.slot_addr = slot_addr_q[done_ptr_q];
  assign done_entry.codes = codes_q[done_ptr_q];
  assign done_entry.payload_error = payload_error_q[done_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ptr_q <= '0;
    end else if (done_ready) begin
      done_ptr_q <= done_ptr_q + 1'b1;
    end
  end

  tbs_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(done_ready),
      .push_ready(done_push_ready),
      .push_data (done_entry),
      .pop_valid (done_queue_valid),
      .pop_ready (!done_hold_q),
      .pop_data  (done_queue_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The queue's head moves into a hold register whenever that is empty, so the header
  // scheduler's pop never reaches into the queue. A header takes at least three cycles, so the
  // refill cycle costs nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_hold_q <= 1'b0;
    end else if (!done_hold_q) begin
      done_hold_q <= done_queue_valid;
    end else if (done_pop) begin
      done_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!done_hold_q) begin
      done_head <= done_queue_head;
    end
  end

  assign done_valid = done_hold_q;

  // Header buffers, taken by the intake in order
  logic [POINTER_W-1:0] build_ptr_next;

  assign build_ptr_next = intake_tracker_header_done ? build_ptr_q + 1'b1 : build_ptr_q;
  assign tracker_intake_header_entry = RECORD_W'(build_ptr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_ptr_q <= '0;
    end else if (intake_tracker_header_done) begin
      build_ptr_q <= build_ptr_q + 1'b1;
    end
  end

  // Header scheduler
  // A built header goes out with the done-queue entry of its record, so only once every payload
  // burst of the record has its B response. The original header and the stub are therefore
  // never both on the bus, and nothing of the record can land after its header. Lengths are
  // formed a cycle ahead, and the address is split at the page as for the payload. A header of
  // at most six beats crosses a page once at most, and never in the cycle after its sizing.
  logic hdr_active_q;
  logic hdr_sized_q;
  // A copy of hdr_sized_q steers the wide burst plan, so the issue logic keeps a light flag
  (* keep *) logic hdr_sized_plan_q;
  // The rest of a header that a page boundary cut goes right behind its first part
  logic hdr_continue_q;
  logic [AXI_ADDR_W-1:0] hdr_addr_q;
  logic [PAGE_W-1:0] hdr_page_next_q;
  logic [PAGE_LOW_W:0] hdr_step_low;
  logic [HEADER_BEAT_W-1:0] hdr_left_q;
  logic [HEADER_BEAT_W-1:0] hdr_offset_q;
  logic [PAGE_ROOM_W-1:0] hdr_room_q;
  logic [BURST_LEN_W-1:0] hdr_len_q;
  logic hdr_stub_q;
  logic hdr_eligible;
  logic hdr_load;
  logic hdr_skip;
  logic header_issue;
  logic header_last;
  logic [HEADER_BEAT_W-1:0] hdr_left_next;
  logic [PAGE_ROOM_W-1:0] hdr_room_next;
  logic [PAGE_ROOM_W-1:0] hdr_room_first;

  assign hdr_eligible = !hdr_active_q && header_valid_q[hdr_ptr_q] && !header_issued_q[hdr_ptr_q]
      && done_valid;
  assign hdr_load = hdr_eligible && !halted_q;
  assign hdr_skip = hdr_eligible && halted_q;
  assign done_pop = hdr_eligible;
  assign header_last = (hdr_left_q == HEADER_BEAT_W'(hdr_len_q));
  assign hdr_room_first = PAGE_ROOM_W'(1 << PAGE_BEATS_LOG2)
      - PAGE_ROOM_W'(hdr_addr_q[BEAT_BYTES_LOG2+:PAGE_BEATS_LOG2]);
  assign hdr_left_next = hdr_left_q - HEADER_BEAT_W'(hdr_len_q);
  assign hdr_step_low = {1'b0, hdr_addr_q[PAGE_LOW_W-1:0]}
      + ((PAGE_LOW_W + 1)'(hdr_len_q) << BEAT_BYTES_LOG2);
  assign hdr_room_next = (hdr_room_q == PAGE_ROOM_W'(hdr_len_q)) ? PAGE_ROOM_W'(1 << PAGE_BEATS_LOG2)
      : hdr_room_q - PAGE_ROOM_W'(hdr_len_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_active_q <= 1'b0;
      hdr_sized_q <= 1'b0;
      hdr_sized_plan_q <= 1'b0;
      hdr_continue_q <= 1'b0;
      hdr_addr_q <= '0;
      hdr_left_q <= '0;
      hdr_offset_q <= '0;
      hdr_room_q <= '0;
      hdr_len_q <= '0;
      hdr_stub_q <= 1'b0;
      hdr_ptr_q <= '0;
    end else if (hdr_load) begin
      hdr_active_q <= 1'b1;
      hdr_addr_q   <= done_head.slot_addr;
      hdr_left_q   <= HEADER_BEAT_W'(HEADER_FIXED_BEATS) + HEADER_BEAT_W'(done_head.codes);
      hdr_offset_q <= '0;
      hdr_stub_q   <= done_head.payload_error;
    end else if (hdr_skip) begin
      hdr_ptr_q <= hdr_ptr_q + 1'b1;
    end else if (hdr_active_q && !hdr_sized_q) begin
      hdr_sized_q <= 1'b1;
      hdr_sized_plan_q <= 1'b1;
      hdr_room_q <= hdr_room_first;
      hdr_len_q <= burst_length(
          hdr_room_first, RECORD_BEATS_W'(hdr_left_q), BURST_LEN_W'(MAX_BURST)
      );
    end else if (header_issue) begin
      hdr_active_q <= !header_last;
      hdr_sized_q <= !header_last;
      hdr_sized_plan_q <= !header_last;
      hdr_continue_q <= !header_last;
      hdr_addr_q[PAGE_LOW_W-1:0] <= hdr_step_low[PAGE_LOW_W-1:0];
      if (hdr_step_low[PAGE_LOW_W]) begin
        hdr_addr_q[AXI_ADDR_W-1:PAGE_LOW_W] <= hdr_page_next_q;
      end
      hdr_left_q <= hdr_left_next;
      hdr_offset_q <= hdr_offset_q + HEADER_BEAT_W'(hdr_len_q);
      hdr_room_q <= hdr_room_next;
      hdr_len_q <= burst_length(
          hdr_room_next, RECORD_BEATS_W'(hdr_left_next), BURST_LEN_W'(MAX_BURST)
      );
      if (header_last) begin
        hdr_ptr_q <= hdr_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_page_next_q <= '0;
    end else begin
      hdr_page_next_q <= page_plus_one(hdr_addr_q[AXI_ADDR_W-1:PAGE_LOW_W]);
    end
  end

  // Burst plan
  // A burst is issued to the W side and to the AW queue in one cycle, without waiting for its
  // ID. The AW queue's head then waits for the ID, so W can keep playing planned bursts while
  // an older burst holds the next ID. The queue and the writer's two AW registers together hold
  // at most W_LEAD bursts, which is how far W may lead AW. The queue alone can hold all of them,
  // so with awready high W still runs W_LEAD bursts ahead while every ID waits for its B.
  localparam int unsigned W_LEAD = 6;
  localparam int unsigned AW_QUEUE = W_LEAD;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
    logic header;
    logic [POINTER_W-1:0] record;
  } aw_entry_t;

  aw_entry_t plan_entry;
  aw_entry_t aw_head;
  // The lead limit keeps the queue from filling; the checker watches push_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic aw_queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lead_room;
  logic aw_queue_valid;
  logic plan_valid;
  logic plan_fire;
  logic cmd_fire;
  logic [$clog2(AW_QUEUE+1)-1:0] aw_queue_count;

  // Every ready W cycle left empty at the rule's share is lost for good, and AXI4 W cannot
  // interleave, so W is never committed to beats still to come while something else could go.
  // A payload burst goes once all its beats are in. When the writer is down to its last planned
  // burst (the lull), a sized header goes if no full burst is ready, and with no header a short
  // burst takes exactly the beats that are in. Short bursts are planned only while fewer than
  // SHORT_FLIGHT bursts are planned and unanswered, so they cannot take the IDs and the lead
  // that full bursts need. Past that the full burst goes on its first beat, the one case in
  // which W waits for payload.
  // The rest of a header cut at a page boundary goes right behind its first part, and so does a
  // header that has waited HEADER_PATIENCE cycles. While half the header buffers hold unsent
  // headers, a sized header goes first at the lull. If the full payload burst is then shorter
  // than eight beats, full bursts also wait for the lull, and headers and payload bursts take
  // turns. A burst can start only about 70 cycles after the burst 22 places earlier ended, when
  // its ID and a place in the lead come back, so a block of short payload bursts followed by a
  // run of 3-beat headers would leave W short of IDs (block float at N = 16, K = 1 with B at 64
  // cycles). Longer bursts never bind the IDs and are still planned ahead, so that a backlog of
  // late headers does not keep payload in the FIFO when a refusal starts.
  localparam int unsigned HEADER_PATIENCE = 256;
  localparam int unsigned PATIENCE_W = $clog2(HEADER_PATIENCE + 1);
  // Half the buffers, or all of them in the proof's store of two
  localparam int unsigned HEADER_CROWD = (RECORDS >= 8) ? RECORDS / 2 : RECORDS;
  localparam int unsigned UNSENT_W = $clog2(RECORDS + 1);
  localparam int unsigned SHORT_FLIGHT = OUTSTANDING;
  localparam int unsigned FLIGHT_W = $clog2(OUTSTANDING + AW_QUEUE + 1);

  logic [PATIENCE_W-1:0] hdr_wait_q;
  logic hdr_overdue_q;
  logic [UNSENT_W-1:0] hdr_unsent_q;
  logic [UNSENT_W-1:0] hdr_unsent_next;
  logic hdr_crowded_q;
  logic header_gone;
  logic short_full;
  logic crowd_turns;
  logic header_turn;
  logic header_pick;
  logic header_select;
  logic full_pick;
  logic partial_pick;
  logic short_pick;
  logic after_payload_q;
  logic [FLIGHT_W-1:0] flight_q;
  logic [FLIGHT_W-1:0] flight_next;
  logic short_room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_wait_q    <= '0;
      hdr_overdue_q <= 1'b0;
    end else if (!hdr_sized_q || header_issue) begin
      hdr_wait_q    <= '0;
      hdr_overdue_q <= 1'b0;
    end else if (!hdr_overdue_q) begin
      hdr_wait_q    <= hdr_wait_q + 1'b1;
      hdr_overdue_q <= (hdr_wait_q == PATIENCE_W'(HEADER_PATIENCE - 1));
    end
  end

  // Built headers not yet handed to the bus
  assign header_gone = (header_issue && header_last) || hdr_skip;
  assign hdr_unsent_next = hdr_unsent_q + UNSENT_W'(intake_tracker_header_done)
      - UNSENT_W'(header_gone);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_unsent_q  <= '0;
      hdr_crowded_q <= 1'b0;
    end else begin
      hdr_unsent_q  <= hdr_unsent_next;
      hdr_crowded_q <= (hdr_unsent_next >= UNSENT_W'(HEADER_CROWD));
    end
  end

  // Bursts planned and not yet answered, the AW queue's and the outstanding ones
  assign flight_next = flight_q + FLIGHT_W'(plan_fire) - FLIGHT_W'(writer_tracker_b_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
      short_room_q <= 1'b1;
    end else begin
      flight_q <= flight_next;
      short_room_q <= (flight_next < FLIGHT_W'(SHORT_FLIGHT));
    end
  end

  // Kind of the last planned burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_payload_q <= 1'b0;
    end else if (plan_fire) begin
      after_payload_q <= !header_issue;
    end
  end

  // Burst choice
  assign short_full = !aw_len_q[4] && !aw_len_q[3];
  assign crowd_turns = hdr_crowded_q && short_full;
  assign header_turn = hdr_crowded_q && (after_payload_q || !short_full);
  assign header_pick = hdr_sized_q && (hdr_continue_q || hdr_overdue_q || (writer_tracker_lull
      && (!payload_complete_q || header_turn)));
  assign header_select = hdr_sized_plan_q && (hdr_continue_q || hdr_overdue_q
      || (writer_tracker_lull && (!payload_complete_q || header_turn)));
  assign full_pick = payload_complete_q && (writer_tracker_lull || !crowd_turns);
  assign partial_pick = writer_tracker_lull && !hdr_sized_q && aw_sized_q && unclaimed_any_q
      && !payload_complete_q;
  assign short_pick = partial_pick && short_room_q;
  assign lead_room = (32'(aw_queue_count) + 32'(writer_tracker_aw_held)) < W_LEAD;
  assign plan_valid = (header_pick || full_pick || partial_pick) && lead_room;
  assign plan_fire = plan_valid && writer_tracker_burst_ready;
  assign header_issue = plan_fire && header_pick;
  assign payload_issue = plan_fire && !header_pick;
  assign payload_short = plan_fire && short_pick;
  assign payload_full = payload_issue && !short_pick;
  assign tracker_writer_burst_valid = plan_valid;

  always_comb begin
    if (header_select) begin
      plan_entry.addr = hdr_addr_q;
      plan_entry.len = hdr_len_q;
      plan_entry.header = 1'b1;
      plan_entry.record = hdr_ptr_q;
      tracker_writer_burst.offset = hdr_offset_q;
      tracker_writer_burst.stub = hdr_stub_q;
    end else begin
      plan_entry.addr = aw_addr_q;
      plan_entry.len = short_pick ? short_len : aw_len_q;
      plan_entry.header = 1'b0;
      plan_entry.record = aw_ptr_q;
      tracker_writer_burst.offset = '0;
      tracker_writer_burst.stub = 1'b0;
    end
    tracker_writer_burst.len = plan_entry.len;
    tracker_writer_burst.header = plan_entry.header;
    tracker_writer_burst.record = RECORD_W'(plan_entry.record);
  end

  tbs_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_QUEUE)
  ) u_aw_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(plan_fire),
      .push_ready(aw_queue_push_ready),
      .push_data (plan_entry),
      .pop_valid (aw_queue_valid),
      .pop_ready (cmd_fire),
      .pop_data  (aw_head),
      .count     (aw_queue_count)
  );

  // Burst IDs
  // IDs follow AW order modulo 16, and an ID is reused only after its B response, so no two
  // outstanding bursts share one.
  logic [AXI_IDS-1:0] id_busy_q;
  logic [AXI_IDS-1:0][POINTER_W-1:0] id_record_q;
  logic [AXI_IDS-1:0] id_header_q;
  logic [AXI_ID_W-1:0] next_id_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic id_free;
  logic [POINTER_W-1:0] b_record;
  logic b_header;

  // Whether the next ID is free is kept in a register, formed from the next state of the ID
  // table, so that a command's valid waits for no table lookup
  logic id_free_q;
  logic [AXI_IDS-1:0] id_busy_next;
  logic [AXI_ID_W-1:0] next_id_next;
  logic [OUTSTANDING_W-1:0] outstanding_next;

  assign id_free = id_free_q;

  always_comb begin
    for (int id = 0; id < int'(AXI_IDS); id++) begin
      if (cmd_fire && (next_id_q == AXI_ID_W'(id))) begin
        id_busy_next[id] = 1'b1;
      end else if (writer_tracker_b_valid && (writer_tracker_b_id == AXI_ID_W'(id))) begin
        id_busy_next[id] = 1'b0;
      end else begin
        id_busy_next[id] = id_busy_q[id];
      end
    end
    next_id_next = cmd_fire ? next_id_q + 1'b1 : next_id_q;
    outstanding_next = outstanding_q + OUTSTANDING_W'(cmd_fire)
        - OUTSTANDING_W'(writer_tracker_b_valid);
  end

  assign tracker_writer_cmd_valid = id_free && aw_queue_valid;
  assign cmd_fire = tracker_writer_cmd_valid && writer_tracker_cmd_ready;
  assign tracker_writer_cmd.id = next_id_q;
  assign tracker_writer_cmd.addr = aw_head.addr;
  assign tracker_writer_cmd.len = aw_head.len;
  assign b_record = id_record_q[writer_tracker_b_id];
  assign b_header = id_header_q[writer_tracker_b_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
      next_id_q <= '0;
      outstanding_q <= '0;
      id_free_q <= 1'b0;
    end else begin
      id_busy_q <= id_busy_next;
      next_id_q <= next_id_next;
      outstanding_q <= outstanding_next;
      id_free_q <= !id_busy_next[next_id_next] && (outstanding_next < OUTSTANDING_W'(OUTSTANDING));
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      id_record_q[next_id_q] <= aw_head.record;
      id_header_q[next_id_q] <= aw_head.header;
    end
  end

  // Retirement, strictly in order
  // The first failed header is the fatal event. From then on every record is discarded as it
  // retires, its own header failed or not, until RING_INIT.
  logic retire_ready;
  logic retire_failed;
  logic retire_discard;
  logic retire;
  logic publish;
  logic fatal;

  assign retire_ready = header_valid_q[pub_ptr_q] && header_issued_q[pub_ptr_q]
      && (header_outstanding_q[pub_ptr_q] == '0);
  assign retire_failed = header_error_q[pub_ptr_q];
  assign retire_discard = retire_ready && halted_q;
  // A discard event of the intake takes the cycle, because control counts one event a cycle
  assign retire = retire_ready && !(retire_discard && intake_discard);
  assign publish = retire && !retire_failed && !halted_q;
  assign fatal = retire && retire_failed && !halted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_ptr_q  <= '0;
      producer_q <= '0;
      halted_q   <= 1'b0;
    end else begin
      if (retire) begin
        pub_ptr_q <= pub_ptr_q + 1'b1;
      end
      if (control_readout_ring_init) begin
        producer_q <= '0;
        halted_q   <= 1'b0;
      end else begin
        if (publish) begin
          producer_q <= (producer_q + 1'b1 == count_q) ? '0 : producer_q + 1'b1;
        end
        if (fatal) begin
          halted_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_control_published <= 1'b0;
      readout_control_bus_error <= 1'b0;
      readout_control_fatal <= 1'b0;
      tracker_intake_lost_valid <= 1'b0;
      tracker_intake_lost_counted <= 1'b0;
    end else begin
      readout_control_published <= publish;
      readout_control_bus_error <= publish && header_stub_q[pub_ptr_q];
      readout_control_fatal <= fatal;
      tracker_intake_lost_valid <= retire && !publish;
      tracker_intake_lost_counted <= retire && retire_discard;
    end
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      tracker_intake_lost_record <= RECORD_W'(pub_ptr_q);
    end
  end

  // Header room, a cycle ahead
  // The intake's header pop and its wide enables wait on this flag, so we register it from the
  // next state of the build pointer and of its entry rather than look the entry up after the
  // edge. The retire term goes last because it arrives late, behind the intake's discard.
  logic header_room_q;
  logic build_entry_built;
  logic build_entry_held;
  logic build_entry_retires;

  assign build_entry_built = intake_tracker_header_done
      && (intake_tracker_header_record == RECORD_W'(build_ptr_next));
  assign build_entry_held = header_valid_q[build_ptr_next];
  assign build_entry_retires = retire && (pub_ptr_q == build_ptr_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_room_q <= 1'b1;
    end else begin
      header_room_q <= !build_entry_built && !(build_entry_held && !build_entry_retires);
    end
  end

  assign tracker_intake_header_room = header_room_q;

  assign readout_control_producer = producer_q;
  assign tracker_intake_halted = halted_q;
  assign tracker_busy = |entry_valid_q || done_queue_valid || done_hold_q || |header_valid_q;

  // Payload entries
  for (genvar entry = 0; entry < int'(RECORDS); entry++) begin : g_entry
    logic here_alloc;
    logic here_payload_issue;
    logic here_payload_last;
    logic here_b;
    logic here_done;

    assign here_alloc = allocate && (alloc_ptr_q == POINTER_W'(entry));
    assign here_payload_issue = payload_issue && (aw_ptr_q == POINTER_W'(entry));
    assign here_payload_last = here_payload_issue && !short_pick && payload_last;
    assign here_b = writer_tracker_b_valid && !b_header && (b_record == POINTER_W'(entry));
    assign here_done = done_ready && (done_ptr_q == POINTER_W'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[entry] <= 1'b0;
        payload_issued_q[entry] <= 1'b0;
        payload_error_q[entry] <= 1'b0;
        payload_outstanding_q[entry] <= '0;
      end else if (here_alloc) begin
        entry_valid_q[entry] <= 1'b1;
        payload_issued_q[entry] <= 1'b0;
        payload_error_q[entry] <= 1'b0;
        payload_outstanding_q[entry] <= '0;
      end else begin
        if (here_done) begin
          entry_valid_q[entry] <= 1'b0;
        end
        if (here_payload_last) begin
          payload_issued_q[entry] <= 1'b1;
        end
        if (here_b && writer_tracker_b_error) begin
          payload_error_q[entry] <= 1'b1;
        end
        if (here_payload_issue != here_b) begin
          payload_outstanding_q[entry] <= here_payload_issue
              ? payload_outstanding_q[entry] + 1'b1 : payload_outstanding_q[entry] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (here_alloc) begin
        slot_addr_q[entry] <= alloc_addr_q;
        codes_q[entry] <= intake_tracker_codes;
        payload_beats_q[entry] <= intake_tracker_payload_beats;
      end
    end
  end

  // Header entries
  for (genvar entry = 0; entry < int'(RECORDS); entry++) begin : g_header
    logic here_built;
    logic here_load;
    logic here_header_issue;
    logic here_b;
    logic here_retire;

    assign here_built = intake_tracker_header_done
        && (intake_tracker_header_record == RECORD_W'(entry));
    assign here_load = hdr_eligible && (hdr_ptr_q == POINTER_W'(entry));
    assign here_header_issue = header_issue && (hdr_ptr_q == POINTER_W'(entry));
    assign here_b = writer_tracker_b_valid && b_header && (b_record == POINTER_W'(entry));
    assign here_retire = retire && (pub_ptr_q == POINTER_W'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        header_valid_q[entry] <= 1'b0;
        header_issued_q[entry] <= 1'b0;
        header_stub_q[entry] <= 1'b0;
        header_error_q[entry] <= 1'b0;
        header_outstanding_q[entry] <= '0;
      end else if (here_built) begin
        header_valid_q[entry] <= 1'b1;
        header_issued_q[entry] <= 1'b0;
        header_stub_q[entry] <= 1'b0;
        header_error_q[entry] <= 1'b0;
        header_outstanding_q[entry] <= '0;
      end else begin
        if (here_retire) begin
          header_valid_q[entry] <= 1'b0;
        end
        if (here_load) begin
          header_stub_q[entry] <= done_head.payload_error;
        end
        if ((here_header_issue && header_last) || (hdr_skip && (hdr_ptr_q == POINTER_W'(entry))))
        begin
          header_issued_q[entry] <= 1'b1;
        end
        if (here_b && writer_tracker_b_error) begin
          header_error_q[entry] <= 1'b1;
        end
        if (here_header_issue != here_b) begin
          header_outstanding_q[entry] <= here_header_issue
              ? header_outstanding_q[entry] + 1'b1 : header_outstanding_q[entry] - 1'b1;
        end
      end
    end
  end

endmodule
