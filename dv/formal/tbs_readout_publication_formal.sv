// Formal harness for the readout's publication order
//
// The readout runs with two records, a 4-beat FIFO, bursts of up to 4 beats and four bursts
// outstanding, on a ring of four 1 KB slots at address 0, so a burst's slot is address bits
// 11:10. Every capture is one code with a one-beat payload, so a record is a single payload
// burst and a three-beat header burst. Free variables are shaped into legal traffic (captures,
// first-path results, a consumer that never passes the producer, AW and W backpressure, and
// B responses in any order and code, from the cycle after the burst is complete), so there
// are no assumptions. SLOT_RULES low leaves only the producer's rules, which close by
// induction on their own, and INVARIANTS low leaves out what the slot rules need for theirs.
module tbs_readout_publication_formal
  import tbs_pkg::*;
#(
    parameter bit BACKPRESSURE = 1'b1,
    parameter bit SLOT_RULES   = 1'b1,
    parameter bit INVARIANTS   = 1'b1
) (
    input logic                clk,
    // Free variables
    input logic                free_offer,
    input logic                free_result,
    input logic                free_computed,
    input logic                free_consume,
    input logic                free_awready,
    input logic                free_wready,
    input logic                free_b_start,
    input logic [AXI_ID_W-1:0] free_b_id,
    input logic [         1:0] free_b_resp
);

  localparam int unsigned SLOTS_IN_RING = 4;
  localparam int unsigned IDS = 1 << AXI_ID_W;

  // Reset for the first cycle, RING_INIT in the second
  logic [1:0] age_q = '0;
  logic rst_n;
  logic ring_init;

  always_ff @(posedge clk) begin
    if (age_q != 2'd3) begin
      age_q <= age_q + 1'b1;
    end
  end

  assign rst_n = (age_q != 2'd0);
  assign ring_init = (age_q == 2'd1);

  // Capture configuration: K = 1 and four per-tap float taps, which is one payload beat
  capture_cfg_t cfg;
  capture_cfg_t [CONTEXTS-1:0] ctx_cfg;
  capture_status_t [CONTEXTS-1:0] ctx_status;

  always_comb begin
    cfg = '0;
    cfg.code_length = CODE_LEN_W'(4);
    cfg.code_count = CODE_COUNT_W'(1);
    cfg.format = FORMAT_TAP_FLOAT;
    cfg.periods = PERIOD_W'(2);
    for (int tag = 0; tag < int'(CONTEXTS); tag++) begin
      ctx_cfg[tag] = cfg;
      ctx_status[tag] = '0;
    end
  end

  // Capture stream
  // One beat a capture, the next capture on the next tag once that tag is released.
  logic [TAG_W-1:0] tag_q;
  logic [CONTEXTS-1:0] tag_busy_q;
  logic offer_q;
  logic beat_fire;
  payload_beat_t beat;
  logic ready;
  capture_mark_t release_mark;

  assign beat_fire = offer_q && ready;

  always_comb begin
    beat = '0;
    beat.code_last = 1'b1;
    beat.capture_last = 1'b1;
    beat.tag = tag_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      tag_q <= '0;
      tag_busy_q <= '0;
    end else begin
      if (beat_fire) begin
        offer_q <= 1'b0;
        tag_q   <= tag_q + 1'b1;
      end else if (!offer_q && free_offer && !ring_init && !tag_busy_q[tag_q]) begin
        offer_q <= 1'b1;
      end
      for (int tag = 0; tag < int'(CONTEXTS); tag++) begin
        if (beat_fire && tag_q == TAG_W'(tag)) begin
          tag_busy_q[tag] <= 1'b1;
        end else if (release_mark.valid && release_mark.tag == TAG_W'(tag)) begin
          tag_busy_q[tag] <= 1'b0;
        end
      end
    end
  end

  // First-path results, one per capture, in capture order, any time after its beat
  logic [TAG_W-1:0] result_tag_q;
  logic [TAG_W:0] owed_q;
  logic result_valid;
  toa_result_t result;

  assign result_valid = free_result && (owed_q != '0);

  always_comb begin
    result = '0;
    result.tag = result_tag_q;
    result.computed = free_computed;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_tag_q <= '0;
      owed_q <= '0;
    end else begin
      if (result_valid) begin
        result_tag_q <= result_tag_q + 1'b1;
      end
      owed_q <= owed_q + (TAG_W + 1)'(beat_fire) - (TAG_W + 1)'(result_valid);
    end
  end

  // Software: the consumer follows the producer, never past it
  logic [15:0] producer;
  logic [1:0] consumer_q;
  ring_cfg_t ring;

  always_ff @(posedge clk) begin
    if (!rst_n || ring_init) begin
      consumer_q <= '0;
    end else if (free_consume && (consumer_q != producer[1:0])) begin
      consumer_q <= consumer_q + 1'b1;
    end
  end

  always_comb begin
    ring = '0;
    ring.base = '0;
    ring.stride = 24'h400;
    ring.count = 16'(SLOTS_IN_RING);
    ring.consumer = 16'(consumer_q);
  end

  // Memory side
  // W bursts complete in AW order, and a W burst may finish before its AW is taken. A burst may
  // get its B response once its AW and all its W beats have been taken; which one, when, and
  // with which response is free. A response can come in the cycle after the later of the two,
  // as AXI allows, and responses may come back to back.
  localparam int unsigned QUEUE = 4;
  localparam int unsigned OUTSTANDING = 4;

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic awvalid;
  logic wvalid;
  logic wlast;
  logic bready;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic wlast_fire;
  logic [QUEUE-1:0][AXI_ID_W-1:0] wait_w_q;
  logic [2:0] wait_count_q;
  logic [2:0] w_ahead_q;
  logic [IDS-1:0] id_open_q;
  logic [IDS-1:0] id_written_q;
  logic [IDS-1:0][1:0] id_slot_q;
  logic [IDS-1:0] id_header_q;
  logic b_valid_q;
  logic [AXI_ID_W-1:0] b_id_q;
  logic [1:0] b_resp_q;

  logic awready;
  logic wready;

  assign awready = free_awready || !BACKPRESSURE;
  assign wready = free_wready || !BACKPRESSURE;
  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign wlast_fire = w_fire && wlast;
  assign b_fire = b_valid_q && bready;

  // Next state of the burst shadow. A finished W burst belongs to the oldest AW still waiting
  // for its data, and an AW whose data came ahead of it is complete at once.
  logic w_to_waiting;
  logic aw_written;
  logic [IDS-1:0] id_open_next;
  logic [IDS-1:0] id_written_next;

  assign w_to_waiting = wlast_fire && wait_count_q != '0;
  assign aw_written   = aw_fire && (w_ahead_q != '0 || (wlast_fire && wait_count_q == '0));

  always_comb begin
    id_open_next = id_open_q;
    id_written_next = id_written_q;
    if (w_to_waiting) begin
      id_written_next[wait_w_q[0]] = 1'b1;
    end
    if (aw_fire) begin
      id_open_next[awid] = 1'b1;
      id_written_next[awid] = aw_written;
    end
    if (b_fire) begin
      id_open_next[b_id_q] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count_q <= '0;
      w_ahead_q <= '0;
      id_open_q <= '0;
      id_written_q <= '0;
      b_valid_q <= 1'b0;
    end else begin
      if (w_to_waiting) begin
        for (int entry = 0; entry < int'(QUEUE) - 1; entry++) begin
          wait_w_q[entry] <= wait_w_q[entry+1];
        end
      end
      if (aw_fire && !aw_written) begin
        wait_w_q[3'(wait_count_q)-3'(w_to_waiting)] <= awid;
      end
      if (aw_fire) begin
        id_slot_q[awid]   <= awaddr[11:10];
        id_header_q[awid] <= (awaddr[9:0] == '0);
      end
      id_open_q <= id_open_next;
      id_written_q <= id_written_next;
      if (aw_written) begin
        w_ahead_q <= w_ahead_q - 3'(w_ahead_q != '0) + 3'(wlast_fire && wait_count_q == '0
                                                            && w_ahead_q != '0);
        wait_count_q <= wait_count_q - 3'(w_to_waiting);
      end else begin
        w_ahead_q <= w_ahead_q + 3'(wlast_fire && wait_count_q == '0);
        wait_count_q <= wait_count_q + 3'(aw_fire) - 3'(w_to_waiting);
      end
      // A response may start in the cycle after the later of the burst's AW and last W beat
      if ((!b_valid_q || b_fire) && free_b_start && id_open_next[free_b_id]
          && id_written_next[free_b_id] && !(b_fire && free_b_id == b_id_q)) begin
        b_valid_q <= 1'b1;
        b_id_q <= free_b_id;
        b_resp_q <= free_b_resp;
      end else if (b_fire) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // Device under proof
  logic published;
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_events;
  /* verilator lint_on UNUSEDSIGNAL */
  logic discarded;
  logic bus_error;
  logic fatal;
  logic busy;

  tbs_readout #(
      .FIFO_DEPTH (4),
      .RECORDS    (2),
      .WAITING    (4),
      .OUTSTANDING(OUTSTANDING),
      .MAX_BURST  (4)
  ) u_readout (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .control_ctx_cfg          (ctx_cfg),
      .control_ctx_status       (ctx_status),
      .control_readout_ring     (ring),
      .control_readout_ring_init(ring_init),
      .compressor_readout_valid (offer_q),
      .readout_compressor_ready (ready),
      .compressor_readout_beat  (beat),
      .firstpath_readout_valid  (result_valid),
      .firstpath_readout_toa    (result),
      .readout_control_release  (release_mark),
      .readout_control_producer (producer),
      .readout_control_published(published),
      .readout_control_discarded(discarded),
      .readout_control_bus_error(bus_error),
      .readout_control_fatal    (fatal),
      .readout_control_busy     (busy),
      .m_axi_awid               (awid),
      .m_axi_awaddr             (awaddr),
      .m_axi_awlen              (awlen),
      .m_axi_awsize             (),
      .m_axi_awburst            (),
      .m_axi_awlock             (),
      .m_axi_awcache            (),
      .m_axi_awprot             (),
      .m_axi_awqos              (),
      .m_axi_awvalid            (awvalid),
      .m_axi_awready            (awready),
      .m_axi_wdata              (),
      .m_axi_wstrb              (),
      .m_axi_wlast              (wlast),
      .m_axi_wvalid             (wvalid),
      .m_axi_wready             (wready),
      .m_axi_bid                (b_id_q),
      .m_axi_bresp              (b_resp_q),
      .m_axi_bvalid             (b_valid_q),
      .m_axi_bready             (bready)
  );

  assign unused_events = discarded ^ busy ^ (|awlen);

  // Bursts per slot and OKAY headers
  logic [SLOTS_IN_RING-1:0][2:0] slot_open_q;
  logic [SLOTS_IN_RING-1:0] header_ok_q;
  logic [1:0] producer_q;
  logic [1:0] published_slot;
  logic [1:0] aw_slot;
  logic aw_header;
  logic [1:0] publications_q;

  assign published_slot = producer[1:0] - 2'd1;
  assign aw_slot = awaddr[11:10];
  assign aw_header = (awaddr[9:0] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_open_q <= '0;
      header_ok_q <= '0;
      producer_q <= '0;
      publications_q <= '0;
    end else begin
      for (int slot = 0; slot < int'(SLOTS_IN_RING); slot++) begin
        slot_open_q[slot] <= slot_open_q[slot]
            + 3'(aw_fire && aw_slot == 2'(slot))
            - 3'(b_fire && id_slot_q[b_id_q] == 2'(slot));
        if (b_fire && id_slot_q[b_id_q] == 2'(slot) && id_header_q[b_id_q] && !b_resp_q[1]) begin
          header_ok_q[slot] <= 1'b1;
        end else if ((published && published_slot == 2'(slot))
                     || (aw_fire && aw_header && aw_slot == 2'(slot))) begin
          header_ok_q[slot] <= 1'b0;
        end
      end
      producer_q <= producer[1:0];
      if (published && publications_q != 2'd3) begin
        publications_q <= publications_q + 1'b1;
      end
    end
  end

  // Slots that software owns, from the consumer up to the producer
  logic aw_in_owned_slot;

  assign aw_in_owned_slot = ((aw_slot - consumer_q) < (producer[1:0] - consumer_q));

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n && !ring_init) begin
      // The producer moves past a slot only once every burst of it has its B response and
      // its header came back OKAY
      if (SLOT_RULES && published) begin
        assert (slot_open_q[published_slot] == '0);
        assert (header_ok_q[published_slot]);
      end
      // A header is issued only after every earlier burst of its record has its B response
      if (SLOT_RULES && aw_fire && aw_header) begin
        assert (slot_open_q[aw_slot] == '0);
      end
      // Nothing is written into a slot that software owns
      if (SLOT_RULES && aw_fire) begin
        assert (!aw_in_owned_slot);
      end
      // Ring size as loaded by RING_INIT, which makes the producer's rules inductive. It is a
      // harness-only invariant on a tracker register, so the checker has no copy of it.
      assert (u_readout.u_tracker.count_q == 16'(SLOTS_IN_RING));
      // One slot per publication, in ring order
      assert (producer[15:2] == '0);
      assert (producer[1:0] == (published ? producer_q + 2'd1 : producer_q));
    end
  end

  // Invariants that make the slot rules inductive
  localparam bit CHECK_INVARIANTS = SLOT_RULES && INVARIANTS;
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned DONE_DEPTH = 6;
  localparam int unsigned AW_QUEUE = 6;
  // A payload starts after the three header beats of its slot
  localparam logic [AXI_ADDR_W-1:0] PAYLOAD_OFFSET = AXI_ADDR_W'(48);
  localparam logic [2:0] HEADER_BEATS = 3'd3;

  function automatic logic [AXI_ADDR_W-1:0] slot_base(input logic [1:0] slot);
    return AXI_ADDR_W'(slot) << 10;
  endfunction

  logic settled;

  // Slot of the oldest record not yet retired
  logic [1:0] oldest_q;

  always_ff @(posedge clk) begin
    if (!rst_n || ring_init) begin
      oldest_q <= '0;
    end else if (u_readout.u_tracker.retire) begin
      oldest_q <= oldest_q + 1'b1;
    end
  end

  // Queue contents
  // The done and AW queue words are the tracker's own structs, taken apart by bit position.
  localparam int unsigned DONE_CODES_LOW = 1;
  localparam int unsigned DONE_ADDR_LOW = CODE_COUNT_W + 1;
  localparam int unsigned DONE_W = AXI_ADDR_W + DONE_ADDR_LOW;
  localparam int unsigned AW_RECORD_BIT = 0;
  localparam int unsigned AW_HEADER_BIT = 1;
  localparam int unsigned AW_ADDR_LOW = tbs_readout_pkg::BURST_LEN_W + 2;
  localparam int unsigned AW_ENTRY_W = AXI_ADDR_W + AW_ADDR_LOW;
  logic [DONE_DEPTH+2:0][DONE_W-1:0] done_element;
  logic [AW_QUEUE+2:0][AW_ENTRY_W-1:0] aw_element;

  tbs_fifo_view_formal #(
      .WIDTH(DONE_W),
      .DEPTH(DONE_DEPTH)
  ) u_done_view (
      .clk         (clk),
      .check       (CHECK_INVARIANTS && settled),
      .fresh       (CHECK_INVARIANTS && ring_init),
      .active      (u_readout.u_tracker.u_done.active_q),
      .head_valid  (u_readout.u_tracker.u_done.head_valid_q),
      .skid_valid  (u_readout.u_tracker.u_done.skid_valid_q),
      .read_pending(u_readout.u_tracker.u_done.read_pending_q),
      .head_data   (u_readout.u_tracker.u_done.head_data_q),
      .skid_data   (u_readout.u_tracker.u_done.skid_data_q),
      .read_data   (u_readout.u_tracker.u_done.u_ram.read_data),
      .storage     (u_readout.u_tracker.u_done.u_ram.g_flops.storage),
      .read_addr   (u_readout.u_tracker.u_done.read_addr_q),
      .write_addr  (u_readout.u_tracker.u_done.write_addr_q),
      .stored      (u_readout.u_tracker.u_done.stored_q),
      .count       (u_readout.u_tracker.u_done.count_q),
      .element     (done_element)
  );

  tbs_fifo_view_formal #(
      .WIDTH(AW_ENTRY_W),
      .DEPTH(AW_QUEUE)
  ) u_aw_view (
      .clk         (clk),
      .check       (CHECK_INVARIANTS && settled),
      .fresh       (CHECK_INVARIANTS && ring_init),
      .active      (u_readout.u_tracker.u_aw_queue.active_q),
      .head_valid  (u_readout.u_tracker.u_aw_queue.head_valid_q),
      .skid_valid  (u_readout.u_tracker.u_aw_queue.skid_valid_q),
      .read_pending(u_readout.u_tracker.u_aw_queue.read_pending_q),
      .head_data   (u_readout.u_tracker.u_aw_queue.head_data_q),
      .skid_data   (u_readout.u_tracker.u_aw_queue.skid_data_q),
      .read_data   (u_readout.u_tracker.u_aw_queue.u_ram.read_data),
      .storage     (u_readout.u_tracker.u_aw_queue.u_ram.g_flops.storage),
      .read_addr   (u_readout.u_tracker.u_aw_queue.read_addr_q),
      .write_addr  (u_readout.u_tracker.u_aw_queue.write_addr_q),
      .stored      (u_readout.u_tracker.u_aw_queue.stored_q),
      .count       (u_readout.u_tracker.u_aw_queue.count_q),
      .element     (aw_element)
  );

  localparam int unsigned BURST_W = $bits(tbs_readout_pkg::burst_data_t);
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OUTSTANDING+2:0][BURST_W-1:0] burst_element;
  /* verilator lint_on UNUSEDSIGNAL */

  tbs_fifo_view_formal #(
      .WIDTH(BURST_W),
      .DEPTH(OUTSTANDING)
  ) u_burst_view (
      .clk         (clk),
      .check       (CHECK_INVARIANTS && settled),
      .fresh       (CHECK_INVARIANTS && ring_init),
      .active      (u_readout.u_writer.u_burst_fifo.active_q),
      .head_valid  (u_readout.u_writer.u_burst_fifo.head_valid_q),
      .skid_valid  (u_readout.u_writer.u_burst_fifo.skid_valid_q),
      .read_pending(u_readout.u_writer.u_burst_fifo.read_pending_q),
      .head_data   (u_readout.u_writer.u_burst_fifo.head_data_q),
      .skid_data   (u_readout.u_writer.u_burst_fifo.skid_data_q),
      .read_data   (u_readout.u_writer.u_burst_fifo.u_ram.read_data),
      .storage     (u_readout.u_writer.u_burst_fifo.u_ram.g_flops.storage),
      .read_addr   (u_readout.u_writer.u_burst_fifo.read_addr_q),
      .write_addr  (u_readout.u_writer.u_burst_fifo.write_addr_q),
      .stored      (u_readout.u_writer.u_burst_fifo.stored_q),
      .count       (u_readout.u_writer.u_burst_fifo.count_q),
      .element     (burst_element)
  );

  // Bursts on the W side and the AW side
  // A planned burst enters the writer's burst FIFO and the AW queue together. Its W side is
  // pending until its last beat leaves the writer (burst FIFO, fetch register or W queue) and
  // its AW side until its AW is taken. The shadow's bursts waiting for data and W bursts ahead
  // of their AW make up the difference, and only one of the two can be nonzero.
  localparam int unsigned W_QUEUE = 4;
  logic [3:0] w_queue_lasts;
  logic [3:0] w_pending;
  logic [3:0] aw_pending;
  logic [AXI_ID_W-1:0] next_bus_id;

  always_comb begin
    w_queue_lasts = '0;
    for (int position = 0; position < int'(W_QUEUE); position++) begin
      if (3'(position) < u_readout.u_writer.queue_count_q) begin
        w_queue_lasts += 4'(u_readout.u_writer.queue_q[2'(u_readout.u_writer.queue_read_q
                                                          + 2'(position))][AXI_DATA_W]);
      end
    end
    w_pending = 4'(u_readout.u_writer.u_burst_fifo.count_q)
        + 4'(u_readout.u_writer.fetch_valid_q && u_readout.u_writer.fetch_last_q) + w_queue_lasts;
    aw_pending = 4'(u_readout.u_tracker.u_aw_queue.count_q) + 4'(u_readout.u_writer.aw_valid_q)
        + 4'(u_readout.u_writer.aw_skid_valid_q);
    next_bus_id = u_readout.u_tracker.next_id_q - AXI_ID_W'(u_readout.u_writer.aw_valid_q)
        - AXI_ID_W'(u_readout.u_writer.aw_skid_valid_q);
  end

  always_ff @(posedge clk) begin
    if (CHECK_INVARIANTS && ring_init) begin
      assert (wait_count_q == '0 && w_ahead_q == '0);
      assert (u_readout.u_writer.queue_count_q == '0 && !u_readout.u_writer.queue_valid_q);
      assert (u_readout.u_writer.queue_read_q == '0 && u_readout.u_writer.queue_write_q == '0);
      assert (!u_readout.u_writer.fetch_valid_q && u_readout.u_writer.beat_q == '0);
    end
    if (CHECK_INVARIANTS && settled) begin
      assert (wait_count_q == '0 || w_ahead_q == '0);
      assert (wait_count_q <= 3'(QUEUE));
      assert (w_pending + 4'(w_ahead_q) == aw_pending + 4'(wait_count_q));
      for (int entry = 1; entry < int'(QUEUE); entry++) begin
        if (3'(entry) < wait_count_q) begin
          assert (wait_w_q[entry] == wait_w_q[0] + AXI_ID_W'(entry));
        end
      end
      if (wait_count_q != '0) begin
        assert (wait_w_q[0] + AXI_ID_W'(wait_count_q) == next_bus_id);
      end
      // A response on the bus is for a burst whose data has all been taken
      assert (!b_valid_q || id_written_q[b_id_q]);
      // IDs go out in order, so the writer's AW registers hold the IDs just before the
      // tracker's next one
      if (u_readout.u_writer.aw_valid_q) begin
        assert (u_readout.u_writer.aw_q.id == next_bus_id);
      end
      if (u_readout.u_writer.aw_skid_valid_q) begin
        assert (u_readout.u_writer.aw_skid_q.id == next_bus_id + 1'b1);
      end
      for (int id = 0; id < int'(IDS); id++) begin
        assert ((id_open_q[id] && !id_written_q[id]) == (wait_count_q != '0
                && 3'(AXI_ID_W'(id) - wait_w_q[0]) < wait_count_q
                && (AXI_ID_W'(id) - wait_w_q[0]) < AXI_ID_W'(QUEUE)));
      end
      assert (u_readout.u_writer.queue_count_q <= 3'(W_QUEUE));
      assert (u_readout.u_writer.queue_valid_q == (u_readout.u_writer.queue_count_q != '0));
      assert (u_readout.u_writer.queue_write_q
              == u_readout.u_writer.queue_read_q + 2'(u_readout.u_writer.queue_count_q));
      assert (4'(u_readout.u_writer.queue_count_q) + 4'(u_readout.u_writer.fetch_valid_q)
              <= 4'(W_QUEUE));
    end
  end

  // Record order: finished headers, the active header, the held done entry, the done queue,
  // then the payload entries, each one slot after the one before
  logic [ENTRIES-1:0] header_valid;
  logic [ENTRIES-1:0] header_popped;
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_issued;
  logic pub_ptr;
  logic hdr_ptr;
  logic build_ptr;
  logic done_ptr;
  logic aw_ptr;
  logic alloc_ptr;
  logic [3:0] popped_count;
  logic [3:0] issued_count;
  logic [3:0] header_count;
  logic [3:0] entry_count;
  logic [3:0] entry_issued_count;
  logic [3:0] done_count;
  logic [3:0] before_queue;
  logic [3:0] before_entries;
  logic [3:0] in_flight;
  logic [1:0] alloc_slot;
  logic [3:0] owned_count;
  logic [1:0] owned_slots;
  logic [1:0] discarded_slots;
  logic [3:0] discarded_count;
  logic [ENTRIES-1:0][1:0] header_slot;
  logic [ENTRIES-1:0][1:0] entry_slot;
  logic [IDS-1:0] in_writer;
  logic [IDS-1:0] at_writer_b;
  logic [IDS-1:0][AXI_ADDR_W-1:0] id_addr;
  logic [ENTRIES-1:0][3:0] payload_due;
  logic [ENTRIES-1:0][3:0] header_due;
  logic [SLOTS_IN_RING-1:0][2:0] slot_due;
  logic [4:0] busy_count;
  logic [ENTRIES-1:0] header_answered;
  logic [ENTRIES-1:0] header_finished;
  logic [AXI_ADDR_W-1:0] aw_cmd_addr;
  logic [AXI_ADDR_W-1:0] skid_cmd_addr;
  logic [AXI_ID_W-1:0] aw_cmd_id;
  logic [AXI_ID_W-1:0] skid_cmd_id;
  logic writer_b_record;
  logic next_id_busy;
  // The tracker's signed count of unclaimed payload beats, for a FIFO of four beats
  localparam int unsigned UNCLAIMED_BITS = $clog2(4 + 1) + 1;
  logic unclaimed_negative;

  assign settled = rst_n && !ring_init;
  assign unclaimed_negative = u_readout.u_tracker.unclaimed_q[UNCLAIMED_BITS-1];
  assign header_valid = u_readout.u_tracker.header_valid_q;
  assign header_popped = header_valid & u_readout.u_tracker.header_issued_q;
  assign entry_valid = u_readout.u_tracker.entry_valid_q;
  assign entry_issued = entry_valid & u_readout.u_tracker.payload_issued_q;
  assign pub_ptr = u_readout.u_tracker.pub_ptr_q;
  assign hdr_ptr = u_readout.u_tracker.hdr_ptr_q;
  assign build_ptr = u_readout.u_tracker.build_ptr_q;
  assign done_ptr = u_readout.u_tracker.done_ptr_q;
  assign aw_ptr = u_readout.u_tracker.aw_ptr_q;
  assign alloc_ptr = u_readout.u_tracker.alloc_ptr_q;
  assign aw_cmd_addr = u_readout.u_writer.aw_q.addr;
  assign skid_cmd_addr = u_readout.u_writer.aw_skid_q.addr;
  assign aw_cmd_id = u_readout.u_writer.aw_q.id;
  assign skid_cmd_id = u_readout.u_writer.aw_skid_q.id;
  assign writer_b_record = u_readout.u_tracker.id_record_q[u_readout.u_writer.b_id_q];
  assign next_id_busy = u_readout.u_tracker.id_busy_q[u_readout.u_tracker.next_id_q];

  always_comb begin
    issued_count = 4'(header_popped[0]) + 4'(header_popped[1]);
    header_count = 4'(header_valid[0]) + 4'(header_valid[1]);
    popped_count = issued_count + 4'(u_readout.u_tracker.hdr_active_q);
    entry_count = 4'(entry_valid[0]) + 4'(entry_valid[1]);
    entry_issued_count = 4'(entry_issued[0]) + 4'(entry_issued[1]);
    done_count = 4'(u_readout.u_tracker.u_done.count_q);
    before_queue = popped_count + 4'(u_readout.u_tracker.done_hold_q);
    before_entries = before_queue + done_count;
    in_flight = before_entries + entry_count;
    alloc_slot = u_readout.u_tracker.next_slot_q[1:0] - 2'd1;
    owned_slots = producer[1:0] - consumer_q;
    discarded_slots = oldest_q - producer[1:0];
    owned_count = {2'b00, owned_slots};
    discarded_count = {2'b00, discarded_slots};
    for (int entry = 0; entry < int'(ENTRIES); entry++) begin
      header_slot[entry] = oldest_q + {1'b0, 1'(entry) ^ pub_ptr};
      entry_slot[entry]  = oldest_q + 2'(before_entries) + {1'b0, 1'(entry) ^ done_ptr};
    end

    // Where each ID is: on the bus, waiting in the writer's AW registers, or answered
    for (int id = 0; id < int'(IDS); id++) begin
      in_writer[id] = (u_readout.u_writer.aw_valid_q && aw_cmd_id == AXI_ID_W'(id))
          || (u_readout.u_writer.aw_skid_valid_q && skid_cmd_id == AXI_ID_W'(id));
      at_writer_b[id] = u_readout.u_writer.b_valid_q && u_readout.u_writer.b_id_q == AXI_ID_W'(id);
      if (u_readout.u_tracker.id_header_q[id]) begin
        id_addr[id] = slot_base(header_slot[u_readout.u_tracker.id_record_q[id]]);
      end else begin
        id_addr[id] = u_readout.u_tracker.slot_addr_q[u_readout.u_tracker.id_record_q[id]]
            + PAYLOAD_OFFSET;
      end
    end

    // Bursts due per record and per slot
    payload_due = '0;
    header_due  = '0;
    busy_count  = '0;
    for (int position = 0; position < int'(AW_QUEUE); position++) begin
      if (4'(position) < 4'(u_readout.u_tracker.u_aw_queue.count_q)) begin
        if (aw_element[position][AW_HEADER_BIT]) begin
          header_due[aw_element[position][AW_RECORD_BIT]] += 4'd1;
        end else begin
          payload_due[aw_element[position][AW_RECORD_BIT]] += 4'd1;
        end
      end
    end
    for (int id = 0; id < int'(IDS); id++) begin
      if (u_readout.u_tracker.id_busy_q[id]) begin
        busy_count += 5'd1;
        if (u_readout.u_tracker.id_header_q[id]) begin
          header_due[u_readout.u_tracker.id_record_q[id]] += 4'd1;
        end else begin
          payload_due[u_readout.u_tracker.id_record_q[id]] += 4'd1;
        end
      end
    end
    for (int entry = 0; entry < int'(ENTRIES); entry++) begin
      header_answered[entry] = u_readout.u_writer.b_valid_q && !u_readout.u_writer.b_error_q
          && u_readout.u_tracker.id_header_q[u_readout.u_writer.b_id_q]
          && u_readout.u_tracker.id_record_q[u_readout.u_writer.b_id_q] == 1'(entry);
      header_finished[entry] = header_popped[entry] && (header_answered[entry]
          || (header_due[entry] == '0 && !u_readout.u_tracker.header_error_q[entry]));
    end
    slot_due = '0;
    for (int id = 0; id < int'(IDS); id++) begin
      if (id_open_q[id]) begin
        slot_due[id_slot_q[id]] += 3'd1;
      end
    end
  end

  // The cycle after reset, when RING_INIT is high, everything is empty
  always_ff @(posedge clk) begin
    if (CHECK_INVARIANTS && ring_init) begin
      assert (u_readout.u_tracker.count_q == '0 && u_readout.u_tracker.halted_q == 1'b0);
      assert (u_readout.u_tracker.producer_q == '0 && oldest_q == '0 && consumer_q == '0);
      assert (entry_valid == '0 && header_valid == '0 && u_readout.u_tracker.id_busy_q == '0);
      assert (pub_ptr == 1'b0 && hdr_ptr == 1'b0 && build_ptr == 1'b0);
      assert (u_readout.u_tracker.header_room_q);
      assert (done_ptr == 1'b0 && aw_ptr == 1'b0 && alloc_ptr == 1'b0);
      assert (u_readout.u_tracker.outstanding_q == '0 && !u_readout.u_tracker.id_free_q);
      assert (u_readout.u_tracker.payload_outstanding_q == '0);
      assert (u_readout.u_tracker.header_outstanding_q == '0);
      assert (!u_readout.u_tracker.hdr_active_q && !u_readout.u_tracker.hdr_sized_q);
      assert (!u_readout.u_tracker.hdr_sized_plan_q && !u_readout.u_tracker.done_hold_q);
      assert (!u_readout.u_tracker.aw_loaded_q && !u_readout.u_tracker.aw_sized_q);
      assert (!u_readout.u_writer.aw_valid_q && !u_readout.u_writer.aw_skid_valid_q);
      assert (!u_readout.u_writer.b_valid_q && !u_readout.u_writer.active_q);
      assert (!u_readout.u_intake.writer_busy_q && !u_readout.u_intake.header_done_q);
      assert (u_readout.u_intake.writer_idle_q);
      assert (!u_readout.u_tracker.ahead_valid_q && !u_readout.u_tracker.unclaimed_any_q);
      assert (u_readout.u_tracker.unclaimed_q == '0 && u_readout.u_tracker.hdr_unsent_q == '0);
      assert (!u_readout.u_tracker.payload_complete_q && u_readout.u_tracker.flight_q == '0);
      assert (u_readout.u_tracker.short_room_q && u_readout.u_writer.lull_q);
      assert (u_readout.u_writer.tail_count_q == '0 && !u_readout.u_tracker.hdr_continue_q);
      assert (!u_readout.u_tracker.hdr_crowded_q && u_readout.u_intake.settle_q == '0);
      assert (id_open_q == '0 && !b_valid_q && slot_open_q == '0 && header_ok_q == '0);
      assert (!offer_q && !u_readout.u_tracker.readout_control_published);
    end
  end

  always_ff @(posedge clk) begin
    if (CHECK_INVARIANTS && settled) begin
      // Ring registers
      assert (u_readout.u_tracker.base_q == '0);
      assert (u_readout.u_tracker.stride_q == 24'h400);
      assert (u_readout.u_tracker.base_high_next_q == 16'd1);
      assert (u_readout.u_tracker.alloc_high_next_q == 16'd1);
      assert (u_readout.u_tracker.next_slot_q < 16'(SLOTS_IN_RING));
      assert (u_readout.u_tracker.next_slot_wraps_q == (u_readout.u_tracker.next_slot_q == '0));
      assert (u_readout.u_tracker.alloc_addr_q == slot_base(alloc_slot));

      // Ring order and ownership
      assert (u_readout.u_tracker.halted_q || oldest_q == producer[1:0]);
      assert (u_readout.u_tracker.halted_q || discarded_count == '0);
      assert (in_flight <= 4'd3);
      assert (5'(owned_count) + 5'(discarded_count) + 5'(in_flight) <= 5'd3);
      assert (alloc_slot == oldest_q + 2'(in_flight));

      // Payload entries
      assert (!entry_valid[!done_ptr] || entry_valid[done_ptr]);
      assert (alloc_ptr == done_ptr + 1'(entry_count));
      assert (!entry_issued[!done_ptr] || entry_issued[done_ptr]);
      assert (aw_ptr == done_ptr + 1'(entry_issued_count));
      for (int entry = 0; entry < int'(ENTRIES); entry++) begin
        if (entry_valid[entry]) begin
          assert (u_readout.u_tracker.slot_addr_q[entry] == slot_base(entry_slot[entry]));
          assert (u_readout.u_tracker.codes_q[entry] == CODE_COUNT_W'(1));
          assert (u_readout.u_tracker.payload_beats_q[entry] == tbs_readout_pkg::RECORD_BEATS_W'(1));
        end
        assert (u_readout.u_tracker.payload_outstanding_q[entry] == 3'(payload_due[entry]));
        assert (u_readout.u_tracker.header_outstanding_q[entry] == 3'(header_due[entry]));
        assert (payload_due[entry] <= 4'd1);
        assert (header_due[entry] <= 4'd1);
        assert (payload_due[entry] == '0 || entry_issued[entry]);
        assert (header_due[entry] == '0 || header_popped[entry]);
        assert (!header_valid[entry] || !u_readout.u_tracker.header_error_q[entry]
                || (header_popped[entry] && header_due[entry] == '0));
      end
      if (u_readout.u_tracker.aw_loaded_q) begin
        assert (entry_valid[aw_ptr] && !entry_issued[aw_ptr]);
        assert (u_readout.u_tracker.aw_left_q == tbs_readout_pkg::RECORD_BEATS_W'(1));
        assert (!u_readout.u_tracker.aw_load_carry_q);
        assert (u_readout.u_tracker.aw_addr_q
                == u_readout.u_tracker.slot_addr_q[aw_ptr] + PAYLOAD_OFFSET);
      end
      assert (!u_readout.u_tracker.aw_sized_q || (u_readout.u_tracker.aw_loaded_q
                                                 && u_readout.u_tracker.aw_len_q == 5'd1));

      // Plan flags against their expressions, so a one-beat burst is never cut short
      assert (u_readout.u_tracker.unclaimed_any_q
              == (!unclaimed_negative && u_readout.u_tracker.unclaimed_q != '0));
      assert (u_readout.u_tracker.payload_complete_q == (u_readout.u_tracker.aw_sized_q
          && !unclaimed_negative
          && u_readout.u_tracker.unclaimed_q >= UNCLAIMED_BITS'(u_readout.u_tracker.aw_len_q)));
      assert (5'(u_readout.u_tracker.flight_q) == 5'(u_readout.u_tracker.u_aw_queue.count_q)
              + 5'(u_readout.u_tracker.outstanding_q));
      assert (u_readout.u_tracker.short_room_q
              == (5'(u_readout.u_tracker.flight_q) < 5'(OUTSTANDING)));
      // No header is cut at a page boundary in the harness's ring, so no planned burst is the
      // second part of one
      assert (u_readout.u_writer.tail_count_q == '0 && !u_readout.u_tracker.hdr_continue_q);
      assert (u_readout.u_writer.lull_q == (u_readout.u_writer.u_burst_fifo.count_q < 3'd2));
      for (int position = 0; position < int'(OUTSTANDING); position++) begin
        if (3'(position) < u_readout.u_writer.u_burst_fifo.count_q) begin
          assert (burst_element[position][tbs_readout_pkg::HEADER_BEAT_W:1] == '0);
        end
      end

      // Sizes by context, and the first burst formed ahead for the next slot
      for (int tag = 0; tag < int'(CONTEXTS); tag++) begin
        if (u_readout.u_intake.settle_q >= 2'd1) begin
          assert (u_readout.u_intake.context_per_code_q[tag] == tbs_readout_pkg::RECORD_BEATS_W'(1));
        end
        if (u_readout.u_intake.settle_q >= 2'd2) begin
          assert (u_readout.u_intake.context_payload_q[tag] == tbs_readout_pkg::RECORD_BEATS_W'(1));
        end
      end
      if (u_readout.u_tracker.ahead_valid_q) begin
        assert (u_readout.u_tracker.alloc_page_next_q
                == u_readout.u_tracker.alloc_addr_q[AXI_ADDR_W-1:12] + 1'b1);
        assert (!u_readout.u_tracker.ahead_carry_q[0]);
        assert (u_readout.u_tracker.ahead_beat_q[0] == u_readout.u_tracker.alloc_addr_q[11:4] + 8'd3);
        assert (u_readout.u_tracker.ahead_room_q[0]
                == 9'd253 - 9'(u_readout.u_tracker.alloc_addr_q[11:4]));
      end

      // Unsent headers, which choose between header and payload
      assert (u_readout.u_tracker.hdr_unsent_q == 2'(header_count - issued_count));
      assert (u_readout.u_tracker.hdr_crowded_q == (u_readout.u_tracker.hdr_unsent_q == 2'd2));

      // Done queue
      for (int position = 0; position < int'(DONE_DEPTH); position++) begin
        if (4'(position) < done_count) begin
          assert (done_element[position][DONE_W-1:DONE_ADDR_LOW] == slot_base(
              oldest_q + 2'(before_queue) + 2'(position)
          ));
          assert (done_element[position][DONE_ADDR_LOW-1:DONE_CODES_LOW] == CODE_COUNT_W'(1));
        end
      end
      if (u_readout.u_tracker.done_hold_q) begin
        assert (u_readout.u_tracker.done_head.slot_addr == slot_base(oldest_q + 2'(popped_count)));
        assert (u_readout.u_tracker.done_head.codes == CODE_COUNT_W'(1));
      end

      // Header entries
      assert (!header_valid[!pub_ptr] || header_valid[pub_ptr]);
      assert (build_ptr == pub_ptr + 1'(header_count));
      assert (u_readout.u_tracker.header_room_q == !header_valid[build_ptr]);
      assert (!header_popped[!pub_ptr] || header_popped[pub_ptr]);
      assert (hdr_ptr == pub_ptr + 1'(issued_count));
      assert (!(u_readout.u_tracker.hdr_active_q && issued_count == 4'd2));
      if (u_readout.u_tracker.hdr_active_q) begin
        assert (header_valid[hdr_ptr] && !header_popped[hdr_ptr]);
        assert (u_readout.u_tracker.hdr_left_q == HEADER_BEATS);
        assert (u_readout.u_tracker.hdr_offset_q == '0);
        assert (u_readout.u_tracker.hdr_addr_q == slot_base(oldest_q + 2'(issued_count)));
      end
      assert (u_readout.u_tracker.hdr_sized_plan_q == u_readout.u_tracker.hdr_sized_q);
      assert (!u_readout.u_tracker.hdr_sized_q || (u_readout.u_tracker.hdr_active_q
                                                  && u_readout.u_tracker.hdr_len_q == 5'd3));
      for (int entry = 0; entry < int'(ENTRIES); entry++) begin
        if (!u_readout.u_tracker.halted_q && header_popped[entry] && header_due[entry] == '0
            && !u_readout.u_tracker.header_error_q[entry]) begin
          assert (header_ok_q[header_slot[entry]]);
        end
      end
      // An OKAY header response on its way to the tracker has already set its slot's flag
      if (!u_readout.u_tracker.halted_q && u_readout.u_writer.b_valid_q
          && !u_readout.u_writer.b_error_q
          && u_readout.u_tracker.id_header_q[u_readout.u_writer.b_id_q]) begin
        assert (header_ok_q[header_slot[writer_b_record]]);
      end
      // A set flag belongs to a finished header or to the record published last cycle
      for (int slot = 0; slot < int'(SLOTS_IN_RING); slot++) begin
        if (!u_readout.u_tracker.halted_q && header_ok_q[slot]) begin
          assert ((published && published_slot == 2'(slot))
                  || (header_finished[0] && header_slot[0] == 2'(slot))
                  || (header_finished[1] && header_slot[1] == 2'(slot)));
        end
      end
      // A header still due leaves its slot's flag clear
      for (int entry = 0; entry < int'(ENTRIES); entry++) begin
        if (!u_readout.u_tracker.halted_q && header_popped[entry] && header_due[entry] != '0
            && !(u_readout.u_writer.b_valid_q && !u_readout.u_writer.b_error_q
                 && u_readout.u_tracker.id_header_q[u_readout.u_writer.b_id_q]
                 && u_readout.u_tracker.id_record_q[u_readout.u_writer.b_id_q] == 1'(entry))) begin
          assert (!header_ok_q[header_slot[entry]]);
        end
      end

      // Header writer of the intake
      assert (!(u_readout.u_intake.writer_busy_q && u_readout.u_intake.header_done_q));
      assert (u_readout.u_intake.writer_idle_q
              == (!u_readout.u_intake.writer_busy_q && !u_readout.u_intake.header_done_q));
      if (u_readout.u_intake.writer_busy_q) begin
        assert (1'(u_readout.u_intake.writer_header_q) == build_ptr);
        assert (u_readout.u_intake.writer_header_q[tbs_readout_pkg::RECORD_W-1:1] == '0);
        assert (!header_valid[build_ptr]);
      end
      if (u_readout.u_intake.header_done_q) begin
        assert (1'(u_readout.u_intake.header_record_q) == build_ptr);
        assert (u_readout.u_intake.header_record_q[tbs_readout_pkg::RECORD_W-1:1] == '0);
        assert (!header_valid[build_ptr]);
      end

      // AW queue
      for (int position = 0; position < int'(AW_QUEUE); position++) begin
        if (4'(position) < 4'(u_readout.u_tracker.u_aw_queue.count_q)) begin
          if (aw_element[position][AW_HEADER_BIT]) begin
            assert (aw_element[position][AW_ENTRY_W-1:AW_ADDR_LOW] ==
                    slot_base(header_slot[aw_element[position][AW_RECORD_BIT]]));
          end else begin
            assert (aw_element[position][AW_ENTRY_W-1:AW_ADDR_LOW]
                    == u_readout.u_tracker.slot_addr_q[aw_element[position][AW_RECORD_BIT]]
                    + PAYLOAD_OFFSET);
          end
        end
      end

      // IDs
      assert (5'(u_readout.u_tracker.outstanding_q) == busy_count);
      assert (busy_count <= 5'(OUTSTANDING));
      assert (u_readout.u_tracker.id_free_q == (!next_id_busy && busy_count < 5'(OUTSTANDING)));
      assert (!u_readout.u_writer.aw_skid_valid_q || u_readout.u_writer.aw_valid_q);
      assert (!(u_readout.u_writer.aw_skid_valid_q && aw_cmd_id == skid_cmd_id));
      assert (u_readout.u_writer.active_q);
      assert (!b_valid_q || id_open_q[b_id_q]);
      for (int id = 0; id < int'(IDS); id++) begin
        assert (u_readout.u_tracker.id_busy_q[id]
                == (id_open_q[id] || in_writer[id] || at_writer_b[id]));
        assert (2'(id_open_q[id]) + 2'(in_writer[id]) + 2'(at_writer_b[id]) <= 2'd1);
        if (id_open_q[id]) begin
          assert (id_header_q[id] == u_readout.u_tracker.id_header_q[id]);
          assert (slot_base(
              id_slot_q[id]
          ) + (id_header_q[id] ? '0 : PAYLOAD_OFFSET) == id_addr[id]);
        end
      end
      if (u_readout.u_writer.aw_valid_q) begin
        assert (aw_cmd_addr == id_addr[aw_cmd_id]);
      end
      if (u_readout.u_writer.aw_skid_valid_q) begin
        assert (skid_cmd_addr == id_addr[skid_cmd_id]);
      end
      for (int slot = 0; slot < int'(SLOTS_IN_RING); slot++) begin
        assert (slot_open_q[slot] == slot_due[slot]);
      end
    end
  end

  // Reachability within the bound: a second publication, a stub published after a good record,
  // a halt, and a B response of the second record while the first still has a burst open
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (published && publications_q == 2'd1);
      cover (published && bus_error && publications_q == 2'd1);
      cover (fatal);
      cover (b_fire && id_slot_q[b_id_q] == 2'd1 && slot_open_q[0] != '0);
    end
  end

endmodule
