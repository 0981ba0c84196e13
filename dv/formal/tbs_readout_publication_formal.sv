// Formal harness for the readout's publication order
//
// The readout runs with two records, a 4-beat FIFO, bursts of up to 4 beats and four bursts
// outstanding, on a ring of four 1 KB slots at address 0, so a burst's slot is address bits
// 11:10. Every capture is one code with a one-beat payload, so a record is a single payload
// burst and a three-beat header burst. Free variables are shaped into legal traffic (captures,
// first-path results, a consumer that never passes the producer, AW and W backpressure, and
// B responses in any order and code, two cycles or more after the burst is complete), so there
// are no assumptions. SLOT_RULES low leaves only the producer's rules, which close by
// induction on their own.
module tbs_readout_publication_formal
  import tbs_pkg::*;
#(
    parameter bit BACKPRESSURE = 1'b1,
    parameter bit SLOT_RULES   = 1'b1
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
  // with which response is free. A response comes two cycles after the later of the two at the
  // earliest, one cycle later than AXI allows, and responses are a cycle apart. Letting them
  // come sooner and back to back made the bounded run several times slower.
  localparam int unsigned QUEUE = 4;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count_q <= '0;
      w_ahead_q <= '0;
      id_open_q <= '0;
      id_written_q <= '0;
      b_valid_q <= 1'b0;
    end else begin
      // A finished W burst belongs to the oldest AW still waiting for its data
      if (wlast_fire && wait_count_q != '0) begin
        id_written_q[wait_w_q[0]] <= 1'b1;
        for (int entry = 0; entry < int'(QUEUE) - 1; entry++) begin
          wait_w_q[entry] <= wait_w_q[entry+1];
        end
      end
      if (aw_fire) begin
        id_open_q[awid]   <= 1'b1;
        id_slot_q[awid]   <= awaddr[11:10];
        id_header_q[awid] <= (awaddr[9:0] == '0);
        if (w_ahead_q != '0 || (wlast_fire && wait_count_q == '0)) begin
          id_written_q[awid] <= 1'b1;
        end else begin
          id_written_q[awid] <= 1'b0;
          wait_w_q[3'(wait_count_q)-3'(wlast_fire)] <= awid;
        end
      end
      if (aw_fire && (w_ahead_q != '0 || (wlast_fire && wait_count_q == '0))) begin
        w_ahead_q <= w_ahead_q - 3'(w_ahead_q != '0) + 3'(wlast_fire && wait_count_q == '0
                                                            && w_ahead_q != '0);
        wait_count_q <= wait_count_q - 3'(wlast_fire && wait_count_q != '0);
      end else begin
        w_ahead_q <= w_ahead_q + 3'(wlast_fire && wait_count_q == '0);
        wait_count_q <= wait_count_q + 3'(aw_fire) - 3'(wlast_fire && wait_count_q != '0);
      end
      if (b_fire) begin
        b_valid_q <= 1'b0;
        id_open_q[b_id_q] <= 1'b0;
      end else if (!b_valid_q && free_b_start && id_open_q[free_b_id] && id_written_q[free_b_id])
      begin
        b_valid_q <= 1'b1;
        b_id_q <= free_b_id;
        b_resp_q <= free_b_resp;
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
      .OUTSTANDING(4),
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
