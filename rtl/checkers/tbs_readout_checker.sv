// Assertions for tbs_readout, publication rules included
module tbs_readout_checker
  import tbs_pkg::*;
#(
    parameter int unsigned W_QUEUE = 4
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input ring_cfg_t                                        control_readout_ring,
    input logic                                             control_readout_ring_init,
    input logic                                             compressor_readout_valid,
    input logic                                             readout_compressor_ready,
    input payload_beat_t                                    compressor_readout_beat,
    input logic                                             firstpath_readout_valid,
    input toa_result_t                                      firstpath_readout_toa,
    input capture_mark_t                                    readout_control_release,
    input logic            [            15:0]               readout_control_producer,
    input logic                                             readout_control_published,
    input logic                                             readout_control_discarded,
    input logic                                             readout_control_bus_error,
    input logic                                             readout_control_fatal,
    input logic                                             readout_control_busy,
    input logic            [    AXI_ID_W-1:0]               m_axi_awid,
    input logic            [  AXI_ADDR_W-1:0]               m_axi_awaddr,
    input logic            [             7:0]               m_axi_awlen,
    input logic            [             2:0]               m_axi_awsize,
    input logic            [             1:0]               m_axi_awburst,
    input logic                                             m_axi_awlock,
    input logic            [             3:0]               m_axi_awcache,
    input logic            [             2:0]               m_axi_awprot,
    input logic            [             3:0]               m_axi_awqos,
    input logic                                             m_axi_awvalid,
    input logic                                             m_axi_awready,
    input logic            [  AXI_DATA_W-1:0]               m_axi_wdata,
    input logic            [AXI_DATA_W/8-1:0]               m_axi_wstrb,
    input logic                                             m_axi_wlast,
    input logic                                             m_axi_wvalid,
    input logic                                             m_axi_wready,
    input logic            [    AXI_ID_W-1:0]               m_axi_bid,
    input logic            [             1:0]               m_axi_bresp,
    input logic                                             m_axi_bvalid,
    input logic                                             m_axi_bready,
    input logic                                             fetch_valid,
    input logic                                             fetch_last,
    input logic                                             queue_push_ready,
    input logic            [     W_QUEUE-1:0][AXI_DATA_W:0] queue_entries,
    input logic            [             2:0]               queue_count,
    input logic            [             1:0]               queue_read,
    input logic                                             queue_valid,
    input logic            [             4:0]               burst_count,
    input logic            [             4:0]               burst_tails,
    input logic                                             writer_lull,
    input logic            [             2:0]               aw_queue_count,
    input logic                                             aw_queue_push_ready,
    input logic                                             aw_valid,
    input logic                                             aw_skid_valid,
    input logic                                             plan_fire,
    input logic            [             7:0]               unclaimed,
    input logic            [             6:0]               payload_count,
    input logic                                             pending_push,
    input logic                                             pending_push_ready,
    input logic                                             result_push_ready,
    input logic                                             result_match,
    input logic            [       TAG_W-1:0]               result_tag,
    input logic            [  SLOT_IDX_W-1:0]               result_code,
    input logic            [       TAG_W-1:0]               awaiting_tag,
    input logic            [  SLOT_IDX_W-1:0]               awaiting_code,
    input logic                                             awaiting_push,
    input logic                                             wait_room,
    input logic                                             result_skip,
    input logic                                             give_up,
    input logic            [CODE_COUNT_W-1:0]               given_up_codes,
    input logic            [            15:0]               skip_count,
    input logic                                             done_push,
    input logic                                             done_push_ready,
    input logic                                             header_built,
    input logic                                             header_room,
    input logic                                             header_buffer_held,
    input logic                                             header_writer_busy,
    input logic                                             header_writer_idle,
    input logic                                             head_answered,
    input logic            [             7:0]               answered_count,
    input capture_cfg_t    [    CONTEXTS-1:0]               control_ctx_cfg,
    input capture_status_t [    CONTEXTS-1:0]               control_ctx_status,
    input logic            [CODE_COUNT_W-1:0]               slot_codes,
    input logic                                             header_last,
    input logic            [             2:0]               header_step,
    input logic                                             header_scrambled,
    input logic            [CODE_COUNT_W-1:0]               header_codes,
    input logic                                             slot_accept,
    input logic                                             slot_ring_full,
    input logic                                             slot_halted,
    input logic            [            23:0]               stride_in_force
);

  // Checks begin at the first reset
  logic reset_seen;
  logic armed;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  localparam int unsigned SLOTS_MAX = 1 << 16;
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned W_LEAD_MAX = 6;
  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam longint unsigned ADDR_MASK = (longint'(1) << AXI_ADDR_W) - 1;

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // Nothing moves in reset
  // Checked from the first reset the checker has seen. A reset that is already low when the
  // simulation starts has had no falling edge, so the flops only take it at a clock edge.
  idle_in_reset_a :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready
      && !readout_compressor_ready && !readout_control_published && !readout_control_release.valid)
  else $error("tbs_readout: handshake or event during reset");

  handshake_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        readout_compressor_ready,
        readout_control_published,
        readout_control_discarded,
        readout_control_fatal,
        readout_control_bus_error,
        readout_control_release.valid,
        readout_control_busy
      }
  ))
  else $error("tbs_readout: unknown handshake or event");

  // AXI master rules
  aw_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid
      && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else $error("tbs_readout: AW withdrawn or changed before it was taken");

  w_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ))
  else $error("tbs_readout: W withdrawn or changed before it was taken");

  aw_fields_a :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_awvalid |-> m_axi_awsize == 3'd4 && m_axi_awburst == 2'd1 && !m_axi_awlock
      && m_axi_awcache == 4'b0011 && m_axi_awprot == '0 && m_axi_awqos == '0
      && m_axi_awlen <= 8'd15 && m_axi_awaddr[3:0] == '0 && !$isunknown(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else $error("tbs_readout: AW attributes %0h len %0d", m_axi_awaddr, m_axi_awlen);

  aw_within_page_a :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_awvalid |-> 13'(m_axi_awaddr[11:0]) + (13'(m_axi_awlen) + 13'd1) * 13'd16 <= 13'h1000)
  else $error("tbs_readout: burst at %0h of %0d beats crosses 4 KB", m_axi_awaddr, m_axi_awlen + 1);

  w_strobes_a :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_wvalid |-> m_axi_wstrb == '1 && !$isunknown(
      {m_axi_wdata, m_axi_wlast}
  ))
  else $error("tbs_readout: partial strobes or unknown W data");

  // Internal bookkeeping
  aw_queue_room_a :
  assert property (@(posedge clk) disable iff (!armed) plan_fire |-> aw_queue_push_ready)
  else $error("tbs_readout: AW queue refused a planned burst");

  w_queue_room_a :
  assert property (@(posedge clk) disable iff (!armed) fetch_valid |-> queue_push_ready)
  else $error("tbs_readout: W queue refused a fetched beat");

  // The count is signed: a burst planned on its first beat claims beats still to come
  logic unclaimed_in_range;

  assign unclaimed_in_range = unclaimed[7] ? (unclaimed > 8'(256 - MAX_BURST_BEATS))
      : (unclaimed <= 8'(payload_count));

  unclaimed_in_fifo_a :
  assert property (@(posedge clk) disable iff (!armed) unclaimed_in_range)
  else
    $error("tbs_readout: %0d beats unclaimed, %0d in the FIFO", $signed(unclaimed), payload_count);

  // W and AW sides of every planned burst
  // A planned burst enters the writer's burst FIFO and the tracker's AW queue in one cycle. Its
  // W side is held until its last beat leaves (burst FIFO, fetch register or W queue), and its
  // AW side until the AW transfer. Both counts must follow the handshakes, so the bursts whose
  // W came ahead of AW and the AWs waiting for W make up exactly the difference. The readout
  // proof uses these with B answered in the cycle after a burst completes.
  logic [7:0] w_held_count;
  logic [7:0] aw_held_count;
  logic [7:0] w_planned_q;
  logic [7:0] aw_planned_q;
  logic [2:0] queue_lasts_held;

  always_comb begin
    queue_lasts_held = '0;
    for (int position = 0; position < int'(W_QUEUE); position++) begin
      if (3'(position) < queue_count) begin
        queue_lasts_held += 3'(queue_entries[2'(queue_read+2'(position))][AXI_DATA_W]);
      end
    end
    w_held_count  = 8'(burst_count) + 8'(fetch_valid && fetch_last) + 8'(queue_lasts_held);
    aw_held_count = 8'(aw_queue_count) + 8'(aw_valid) + 8'(aw_skid_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_planned_q  <= '0;
      aw_planned_q <= '0;
    end else begin
      w_planned_q  <= w_planned_q + 8'(plan_fire) - 8'(w_fire && m_axi_wlast);
      aw_planned_q <= aw_planned_q + 8'(plan_fire) - 8'(aw_fire);
    end
  end

  w_side_held_a :
  assert property (@(posedge clk) disable iff (!armed) w_held_count == w_planned_q)
  else
    $error("tbs_readout: %0d W bursts held, %0d planned and not sent", w_held_count, w_planned_q);

  aw_side_held_a :
  assert property (@(posedge clk) disable iff (!armed) aw_held_count == aw_planned_q)
  else $error("tbs_readout: %0d AWs held, %0d planned and not sent", aw_held_count, aw_planned_q);

  w_queue_count_a :
  assert property (@(posedge clk) disable iff (!armed)
      queue_count <= 3'(W_QUEUE) && queue_valid == (queue_count != '0)
      && 32'(queue_count) + 32'(fetch_valid) <= W_QUEUE)
  else $error("tbs_readout: W queue count %0d, valid %0b", queue_count, queue_valid);

  // Inputs known when they count
  beat_known_a :
  assert property (@(posedge clk) disable iff (!armed) compressor_readout_valid |-> !$isunknown(
      compressor_readout_beat
  ))
  else $error("tbs_readout: unknown payload beat while valid (stimulus)");

  result_known_a :
  assert property (@(posedge clk) disable iff (!armed) firstpath_readout_valid |-> !$isunknown(
      firstpath_readout_toa
  ))
  else $error("tbs_readout: unknown first-path result while valid (stimulus)");

  // A write that was not exclusive never gets EXOKAY
  b_not_exclusive_a :
  assert property (@(posedge clk) disable iff (!armed) m_axi_bvalid |-> m_axi_bresp != 2'b01)
  else $error("tbs_readout: EXOKAY for a normal write (stimulus)");

  header_queue_room_a :
  assert property (@(posedge clk) disable iff (!armed) pending_push |-> pending_push_ready)
  else $error("tbs_readout: header queue refused a capture");

  ring_init_idle_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_readout_ring_init |-> !readout_control_busy)
  else $error("tbs_readout: RING_INIT while a record is in flight");

  // Shadow of the bus: IDs, burst lengths and slots
  // We follow every burst by its ring slot, from the AW address and our own copy of the ring
  // geometry, to check the publication rules that the formal harness proves.
  // Checker state is updated with blocking assignments at the clock, B responses before AW
  // transfers, and the assertions below sample the flags one cycle later.
  bit [IDS-1:0] id_busy;
  int unsigned id_slot[IDS];
  bit id_header[IDS];
  int unsigned aw_issued;
  int unsigned aw_lengths[$];
  int unsigned w_lengths[$];
  int unsigned w_beats;
  int unsigned w_ahead_count;
  int unsigned aw_waiting_count;
  logic [AXI_ADDR_W-1:0] ring_base;
  longint unsigned ring_stride;
  int unsigned ring_count;
  int unsigned slot_outstanding[SLOTS_MAX];
  bit slot_header_ok[SLOTS_MAX];
  logic [15:0] published_slot;
  int unsigned last_producer;
  bit length_mismatch;
  bit w_far_ahead;
  bit id_in_use;
  bit id_out_of_order;
  bit b_unknown;
  bit publish_early;
  bit header_early;
  bit owned_write;
  bit producer_jump;

  // Offsets are taken modulo 2^40, so a ring may wrap past the top of the address space
  function automatic longint unsigned ring_offset(logic [AXI_ADDR_W-1:0] addr);
    return (longint'(addr) - longint'(ring_base)) & ADDR_MASK;
  endfunction

  function automatic int unsigned slot_of(logic [AXI_ADDR_W-1:0] addr);
    if (ring_stride == 0) begin
      return 0;
    end
    return int'((ring_offset(addr) / ring_stride) % longint'(SLOTS_MAX));
  endfunction

  function automatic bit is_slot_start(logic [AXI_ADDR_W-1:0] addr);
    if (ring_stride == 0) begin
      return 1'b0;
    end
    return (ring_offset(addr) % ring_stride) == 0;
  endfunction

  // The shadow models run in simulation only and update their state in order within the
  // clock, so they use blocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    length_mismatch = 1'b0;
    w_far_ahead = 1'b0;
    id_in_use = 1'b0;
    id_out_of_order = 1'b0;
    b_unknown = 1'b0;
    publish_early = 1'b0;
    header_early = 1'b0;
    owned_write = 1'b0;
    producer_jump = 1'b0;
    if (!rst_n) begin
      id_busy   = '0;
      aw_issued = 0;
      aw_lengths.delete();
      w_lengths.delete();
      w_beats = 0;
      w_ahead_count = 0;
      aw_waiting_count = 0;
      last_producer = 0;
      ring_count = 0;
      ring_stride = 0;
      for (int slot = 0; slot < int'(SLOTS_MAX); slot++) begin
        slot_outstanding[slot] = 0;
        slot_header_ok[slot]   = 1'b0;
      end
    end else begin
      // Ring geometry, as the readout loads it
      if (control_readout_ring_init) begin
        ring_base   = control_readout_ring.base;
        ring_stride = longint'(control_readout_ring.stride);
        ring_count  = int'(control_readout_ring.count);
        for (int slot = 0; slot < int'(SLOTS_MAX); slot++) begin
          slot_header_ok[slot] = 1'b0;
        end
      end

      // Publication, seen one cycle after the last B response it needed
      if (readout_control_published) begin
        published_slot = 16'((int'(readout_control_producer) + ring_count - 1) % ring_count);
        publish_early = (slot_outstanding[published_slot] != 0) || !slot_header_ok[published_slot];
        slot_header_ok[published_slot] = 1'b0;
        producer_jump = (int'(readout_control_producer) != (last_producer + 1) % ring_count);
      end else if (!control_readout_ring_init) begin
        producer_jump = (int'(readout_control_producer) != last_producer);
      end
      last_producer = control_readout_ring_init ? 0 : int'(readout_control_producer);

      // B responses
      if (b_fire) begin
        b_unknown = !id_busy[m_axi_bid];
        if (id_busy[m_axi_bid]) begin
          slot_outstanding[id_slot[m_axi_bid]]--;
          if (id_header[m_axi_bid] && !m_axi_bresp[1]) begin
            slot_header_ok[id_slot[m_axi_bid]] = 1'b1;
          end
          id_busy[m_axi_bid] = 1'b0;
        end
      end

      // AW transfers
      // Software owns the slots from the consumer up to the producer
      if (aw_fire && ring_count != 0) begin
        owned_write = ((slot_of(m_axi_awaddr) + ring_count - int'(control_readout_ring.consumer)) %
                       ring_count) < ((int'(readout_control_producer) + ring_count -
                                       int'(control_readout_ring.consumer)) % ring_count);
      end
      if (aw_fire) begin
        id_in_use = id_busy[m_axi_awid];
        id_out_of_order = (int'(m_axi_awid) != (aw_issued % IDS));
        aw_issued++;
        aw_lengths.push_back(int'(m_axi_awlen) + 1);
        id_busy[m_axi_awid]   = 1'b1;
        id_slot[m_axi_awid]   = slot_of(m_axi_awaddr);
        id_header[m_axi_awid] = is_slot_start(m_axi_awaddr);
        if (is_slot_start(m_axi_awaddr)) begin
          header_early = (slot_outstanding[slot_of(m_axi_awaddr)] != 0);
          slot_header_ok[slot_of(m_axi_awaddr)] = 1'b0;
        end
        slot_outstanding[slot_of(m_axi_awaddr)]++;
      end

      // W bursts against AW lengths, in order
      if (w_fire) begin
        if (m_axi_wlast) begin
          w_lengths.push_back(w_beats + 1);
          w_beats = 0;
        end else begin
          w_beats++;
        end
      end
      if (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        length_mismatch = aw_lengths[0] != w_lengths[0];
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
      w_far_ahead = w_lengths.size() > W_LEAD_MAX;
      w_ahead_count = w_lengths.size();
      aw_waiting_count = aw_lengths.size();
    end
  end
  /* verilator lint_on BLKSEQ */

  // The AW queue, the AW skid and the AW output register hold at most six planned bursts, so
  // at most six W bursts can be complete before their AW is taken
  w_lead_a :
  assert property (@(posedge clk) disable iff (!armed) !w_far_ahead)
  else $error("tbs_readout: W more than %0d bursts ahead of AW", W_LEAD_MAX);

  // Bursts whose W is complete ahead of their AW, or AWs still waiting for W, never both, and
  // together with what the readout holds they balance
  w_aw_balance_a :
  assert property (@(posedge clk) disable iff (!armed)
      (w_ahead_count == 0 || aw_waiting_count == 0)
      && int'(w_held_count) + w_ahead_count == int'(aw_held_count) + aw_waiting_count)
  else
    $error(
        "tbs_readout: %0d W bursts held and %0d ahead, %0d AWs held and %0d waiting",
        w_held_count,
        w_ahead_count,
        aw_held_count,
        aw_waiting_count
    );

  burst_length_a :
  assert property (@(posedge clk) disable iff (!armed) !length_mismatch)
  else $error("tbs_readout: W burst length differs from its AW");

  id_unique_a :
  assert property (@(posedge clk) disable iff (!armed) !id_in_use)
  else $error("tbs_readout: AW reuses an ID that is still outstanding");

  id_order_a :
  assert property (@(posedge clk) disable iff (!armed) !id_out_of_order)
  else $error("tbs_readout: AW ID is not the issue position modulo 16");

  b_outstanding_a :
  assert property (@(posedge clk) disable iff (!armed) !b_unknown)
  else $error("tbs_readout: B response for an ID with no burst outstanding");

  // Publication rule, the same as the formal proof
  publish_after_responses_a :
  assert property (@(posedge clk) disable iff (!armed) !publish_early)
  else $error("tbs_readout: slot published with a burst outstanding or no OKAY header");

  header_after_payload_a :
  assert property (@(posedge clk) disable iff (!armed) !header_early)
  else $error("tbs_readout: header issued while a burst of its slot is outstanding");

  no_write_to_owned_slot_a :
  assert property (@(posedge clk) disable iff (!armed) !owned_write)
  else $error("tbs_readout: burst written into a slot that software owns");

  producer_steps_a :
  assert property (@(posedge clk) disable iff (!armed) !producer_jump)
  else $error("tbs_readout: producer index moved by other than one published record");

  // First-path results and context release
  // Results are matched to captures by order, so the result given to the oldest awaiting capture
  // must carry the tag and code it expects. The context goes back on the capture's last beat.
  result_queue_room_a :
  assert property (@(posedge clk) disable iff (!armed) firstpath_readout_valid |-> result_push_ready)
  else $error("tbs_readout: first-path result arrived with the result queue full");

  result_match_a :
  assert property (@(posedge clk) disable iff (!armed) result_match |->
      result_tag == awaiting_tag && result_code == awaiting_code)
  else
    $error(
        "tbs_readout: result for tag %0d code %0d given to tag %0d code %0d",
        result_tag,
        result_code,
        awaiting_tag,
        awaiting_code
    );

  // Given-up codes and their late results
  // A given-up code's result is dropped by count. We keep the tags and codes that were given up
  // and check that every dropped result is the next of them, whatever became of the tag since.
  logic [TAG_W+SLOT_IDX_W-1:0] given_up[$];
  bit skip_mismatch;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    skip_mismatch = 1'b0;
    if (!rst_n) begin
      given_up.delete();
    end else begin
      if (result_skip) begin
        if (given_up.size() == 0 || given_up[0] != {result_tag, result_code}) begin
          skip_mismatch = 1'b1;
        end
        if (given_up.size() != 0) begin
          void'(given_up.pop_front());
        end
      end
      if (give_up) begin
        for (int code = 0; code < int'(given_up_codes); code++) begin
          given_up.push_back({awaiting_tag, SLOT_IDX_W'(int'(awaiting_code) + code)});
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  skip_expected_a :
  assert property (@(posedge clk) disable iff (!armed) ##1 !skip_mismatch)
  else $error("tbs_readout: dropped a result that was not of a given-up code");

  skip_count_a :
  assert property (@(posedge clk) disable iff (!armed)
      give_up |-> given_up_codes != '0 && skip_count <= 16'h0FFF - 16'(SLOTS))
  else $error("tbs_readout: give-up with no code left or a skip count about to wrap");

  skip_shadow_a :
  assert property (@(posedge clk) disable iff (!armed) ##1 skip_count == 16'(given_up.size()))
  else
    $error(
        "tbs_readout: skip count %0d, %0d given-up codes unanswered", skip_count, given_up.size()
    );

  // The wait entries bound every queue behind them
  wait_room_a :
  assert property (@(posedge clk) disable iff (!armed) awaiting_push |-> wait_room)
  else $error("tbs_readout: first beat took a wait entry with none free");

  first_beat_not_on_ring_init_a :
  assert property (@(posedge clk) disable iff (!armed) awaiting_push |-> !control_readout_ring_init)
  else $error("tbs_readout: slot decided in a RING_INIT cycle");

  // Record size against the stride in force
  // The size is worked out here from the context of the first beat, apart from the readout's
  // own registered sizes, which trail a context change by three cycles.
  localparam int unsigned CONTEXT_SETTLE = 3;

  // The size reads only some fields of the context. A scrambled record has one code of 64 chips
  // and four header beats.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned record_bytes(capture_cfg_t cfg, capture_kind_e kind);
    int unsigned chips;
    int unsigned taps;
    int unsigned per_code;
    chips = (kind == KIND_SCRAMBLED) ? LIVE_LANES : int'(cfg.code_length);
    taps  = chips * ((cfg.tap_spacing == SPACING_HALF) ? 2 : 1);
    case (cfg.format)
      FORMAT_RAW: per_code = 9 * ((taps + 15) / 16);
      FORMAT_TAP_FLOAT: per_code = (taps + 3) / 4;
      default: per_code = 4 * ((taps + 15) / 16);
    endcase
    if (kind == KIND_SCRAMBLED) begin
      return 16 * (SCRAMBLED_HEADER_FIXED_BEATS + 1 + per_code);
    end
    return 16 * (2 + int'(cfg.code_count) * (1 + per_code));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CONTEXTS-1:0] context_kind_before_q;
  capture_cfg_t [CONTEXTS-1:0] context_before_q;
  logic [CONTEXTS-1:0][1:0] context_age_q;
  int unsigned first_record_bytes;
  logic first_context_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_before_q <= '0;
      context_kind_before_q <= '0;
      context_age_q <= '0;
    end else begin
      context_before_q <= control_ctx_cfg;
      for (int index = 0; index < int'(CONTEXTS); index++) begin
        context_kind_before_q[index] <= control_ctx_status[index].kind;
        if (control_ctx_cfg[index] != context_before_q[index]
            || control_ctx_status[index].kind != context_kind_before_q[index]) begin
          context_age_q[index] <= 2'd1;
        end else if (context_age_q[index] != 2'(CONTEXT_SETTLE)) begin
          context_age_q[index] <= context_age_q[index] + 2'd1;
        end
      end
    end
  end

  capture_kind_e first_kind;

  assign first_kind = control_ctx_status[compressor_readout_beat.tag].kind;
  assign first_record_bytes = record_bytes(
      control_ctx_cfg[compressor_readout_beat.tag], first_kind
  );
  assign first_context_settled =
      (control_ctx_cfg[compressor_readout_beat.tag] == context_before_q[compressor_readout_beat.tag])
      && (first_kind == context_kind_before_q[compressor_readout_beat.tag])
      && (context_age_q[compressor_readout_beat.tag] == 2'(CONTEXT_SETTLE));

  context_settled_a :
  assert property (@(posedge clk) disable iff (!armed) awaiting_push |-> first_context_settled)
  else
    $error(
        "tbs_readout: first beat of tag %0d within %0d cycles of a context change",
        compressor_readout_beat.tag,
        CONTEXT_SETTLE
    );

  record_within_stride_a :
  assert property (@(posedge clk) disable iff (!armed)
      awaiting_push && slot_accept |-> first_record_bytes <= int'(stride_in_force))
  else
    $error(
        "tbs_readout: record of %0d bytes accepted into a stride of %0d",
        first_record_bytes,
        stride_in_force
    );

  oversize_discard_a :
  assert property (@(posedge clk) disable iff (!armed)
      awaiting_push && !slot_accept && !slot_ring_full && !slot_halted
      |-> first_record_bytes > int'(stride_in_force))
  else
    $error(
        "tbs_readout: record of %0d bytes discarded with a free slot of %0d bytes",
        first_record_bytes,
        stride_in_force
    );

  // Header layout: 2 + K beats, or 4 beats of one code for a scrambled record
  scrambled_slot_header_a :
  assert property (@(posedge clk) disable iff (!armed)
      awaiting_push && first_kind == KIND_SCRAMBLED
      |-> slot_codes == CODE_COUNT_W'(SCRAMBLED_HEADER_FIXED_BEATS + 1 - HEADER_FIXED_BEATS))
  else $error("tbs_readout: scrambled record given %0d header beats", 2 + slot_codes);

  periodic_slot_header_a :
  assert property (@(posedge clk) disable iff (!armed)
      awaiting_push && first_kind == KIND_PERIODIC
      |-> slot_codes == control_ctx_cfg[compressor_readout_beat.tag].code_count)
  else $error("tbs_readout: periodic record given %0d header beats", 2 + slot_codes);

  scrambled_header_beats_a :
  assert property (@(posedge clk) disable iff (!armed)
      header_last && header_scrambled
      |-> header_codes == CODE_COUNT_W'(1)
      && header_step == 3'(SCRAMBLED_HEADER_FIXED_BEATS))
  else
    $error(
        "tbs_readout: scrambled header built in %0d beats of %0d codes",
        header_step + 1,
        header_codes
    );

  periodic_header_beats_a :
  assert property (@(posedge clk) disable iff (!armed)
      header_last && !header_scrambled
      |-> header_step == 3'(HEADER_FIXED_BEATS - 1) + 3'(header_codes))
  else $error("tbs_readout: header of %0d codes built in %0d beats", header_codes, header_step + 1);

  done_room_a :
  assert property (@(posedge clk) disable iff (!armed) done_push |-> done_push_ready)
  else $error("tbs_readout: done queue refused a record");

  writer_lull_ahead_a :
  assert property (@(posedge clk) disable iff (!armed)
      writer_lull == ((burst_count - burst_tails) < 5'd2))
  else $error("tbs_readout: lull flag disagrees with the planned bursts");

  header_buffer_free_a :
  assert property (@(posedge clk) disable iff (!armed) header_built |-> header_room)
  else $error("tbs_readout: header built into a buffer that was not free");

  header_room_ahead_a :
  assert property (@(posedge clk) disable iff (!armed) header_room == !header_buffer_held)
  else $error("tbs_readout: header room flag disagrees with the intake's next header buffer");

  header_writer_idle_ahead_a :
  assert property (@(posedge clk) disable iff (!armed)
      header_writer_idle == (!header_writer_busy && !header_built))
  else $error("tbs_readout: header writer idle flag disagrees with its busy and done registers");

  head_answered_ahead_a :
  assert property (@(posedge clk) disable iff (!armed) head_answered == (answered_count != '0))
  else $error("tbs_readout: answered flag disagrees with %0d answered records", answered_count);

  release_on_last_beat_a :
  assert property (@(posedge clk) disable iff (!armed) readout_control_release.valid == $past(
      compressor_readout_valid && readout_compressor_ready && compressor_readout_beat.capture_last
  ))
  else $error("tbs_readout: context release not one cycle after a capture's last beat");

  release_tag_a :
  assert property (@(posedge clk) disable iff (!armed)
      readout_control_release.valid |-> readout_control_release.tag == $past(
      compressor_readout_beat.tag
  ))
  else $error("tbs_readout: context released with the wrong tag");

endmodule
