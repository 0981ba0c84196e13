// Readout AXI4 write channels
//
// Each burst comes from the tracker twice, first as a W descriptor as soon as it is planned and
// later as an AW command once its ID is free, so W data can run ahead of AW and a busy ID never
// starves W. Every beat passes one fetch register into a small output queue, because the header
// store's read takes a cycle. awready and wready only enable registers and bvalid only loads one.
module tbs_readout_writer
  import tbs_pkg::*;
  import tbs_readout_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 16
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Tracker
    input  logic                                     tracker_writer_cmd_valid,
    output logic                                     writer_tracker_cmd_ready,
    output logic        [                       1:0] writer_tracker_aw_held,
    input  aw_cmd_t                                  tracker_writer_cmd,
    input  logic                                     tracker_writer_burst_valid,
    output logic                                     writer_tracker_burst_ready,
    output logic                                     writer_tracker_lull,
    input  burst_data_t                              tracker_writer_burst,
    output logic                                     writer_tracker_b_valid,
    output logic        [              AXI_ID_W-1:0] writer_tracker_b_id,
    output logic                                     writer_tracker_b_error,
    // Payload FIFO and header store
    input  logic                                     payload_pop_valid,
    output logic                                     payload_pop_ready,
    input  logic        [            AXI_DATA_W-1:0] payload_pop_data,
    output logic                                     header_read_enable,
    output logic        [RECORD_W+HEADER_BEAT_W-1:0] header_read_addr,
    input  logic        [            AXI_DATA_W-1:0] header_read_data,
    // AXI4 write master
    output logic        [              AXI_ID_W-1:0] m_axi_awid,
    output logic        [            AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic        [                       7:0] m_axi_awlen,
    output logic        [                       2:0] m_axi_awsize,
    output logic        [                       1:0] m_axi_awburst,
    output logic                                     m_axi_awlock,
    output logic        [                       3:0] m_axi_awcache,
    output logic        [                       2:0] m_axi_awprot,
    output logic        [                       3:0] m_axi_awqos,
    output logic                                     m_axi_awvalid,
    input  logic                                     m_axi_awready,
    output logic        [            AXI_DATA_W-1:0] m_axi_wdata,
    output logic        [          AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                                     m_axi_wlast,
    output logic                                     m_axi_wvalid,
    input  logic                                     m_axi_wready,
    input  logic        [              AXI_ID_W-1:0] m_axi_bid,
    // EXOKAY cannot answer a normal write, so only the error bit is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [                       1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     m_axi_bvalid,
    output logic                                     m_axi_bready
);

  localparam int unsigned BURST_DATA_W = $bits(burst_data_t);
  localparam int unsigned W_QUEUE = 4;
  localparam int unsigned W_ENTRY_W = AXI_DATA_W + 1;

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // AW output and skid registers
  // A command is taken while the skid register is empty. It goes straight to the output register
  // when that is free, and to the skid register when awready holds the output, so one AW a cycle
  // still goes out and awready only selects the registers' next values.
  logic aw_valid_q;
  aw_cmd_t aw_q;
  logic aw_skid_valid_q;
  aw_cmd_t aw_skid_q;
  logic aw_free;
  logic cmd_fire;

  assign aw_free = !aw_valid_q || m_axi_awready;
  assign writer_tracker_cmd_ready = !aw_skid_valid_q;
  assign writer_tracker_aw_held = 2'(aw_valid_q) + 2'(aw_skid_valid_q);
  assign cmd_fire = tracker_writer_cmd_valid && writer_tracker_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_skid_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= aw_skid_valid_q || cmd_fire;
      aw_skid_valid_q <= 1'b0;
    end else if (cmd_fire) begin
      aw_skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_free) begin
      aw_q <= aw_skid_valid_q ? aw_skid_q : tracker_writer_cmd;
    end
    if (!aw_free && cmd_fire) begin
      aw_skid_q <= tracker_writer_cmd;
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = aw_q.id;
  assign m_axi_awaddr = aw_q.addr;
  assign m_axi_awlen = 8'(aw_q.len - 1'b1);
  assign m_axi_awsize = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awqos = 4'b0000;

  // Burst descriptors
  logic burst_valid;
  logic burst_pop;
  logic [BURST_DATA_W-1:0] burst_pop_data;
  burst_data_t burst;
  logic [$clog2(OUTSTANDING+1)-1:0] burst_count;

  tbs_fifo #(
      .WIDTH(BURST_DATA_W),
      .DEPTH(OUTSTANDING)
  ) u_burst_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tracker_writer_burst_valid),
      .push_ready(writer_tracker_burst_ready),
      .push_data (tracker_writer_burst),
      .pop_valid (burst_valid),
      .pop_ready (burst_pop),
      .pop_data  (burst_pop_data),
      .count     (burst_count)
  );

  assign burst = burst_data_t'(burst_pop_data);

  // At most one planned burst left, so the tracker may plan a header. The second part of a
  // header that a page boundary cut counts with its first, or the cut would hold the next
  // header back behind a payload burst. The flag is registered from the next counts because
  // the tracker's plan waits on it.
  localparam int unsigned BURST_COUNT_W = $clog2(OUTSTANDING + 1);

  logic [BURST_COUNT_W-1:0] burst_count_next;
  logic [BURST_COUNT_W-1:0] tail_count_q;
  logic [BURST_COUNT_W-1:0] tail_count_next;
  logic burst_push;
  logic tail_push;
  logic tail_pop;
  logic lull_q;

  assign burst_push = tracker_writer_burst_valid && writer_tracker_burst_ready;
  assign tail_push = burst_push && tracker_writer_burst.header
      && (tracker_writer_burst.offset != '0);
  assign tail_pop = burst_pop && burst.header && (burst.offset != '0);
  assign burst_count_next = burst_count + BURST_COUNT_W'(burst_push) - BURST_COUNT_W'(burst_pop);
  assign tail_count_next = tail_count_q + BURST_COUNT_W'(tail_push) - BURST_COUNT_W'(tail_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_count_q <= '0;
      lull_q <= 1'b1;
    end else begin
      tail_count_q <= tail_count_next;
      lull_q <= (burst_count_next - tail_count_next) < BURST_COUNT_W'(2);
    end
  end

  assign writer_tracker_lull = lull_q;

  // Beat fetch
  // A fetch is started only while the output queue has room for it and for the beat already in
  // the fetch register, so the queue never refuses a beat.
  logic [BURST_LEN_W-2:0] beat_q;
  logic [$clog2(W_QUEUE+1)-1:0] queue_count;
  // The queue has room for every fetched beat by construction; the checker watches push_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fetch_room;
  logic fetch;
  logic fetch_last;
  logic [HEADER_BEAT_W-1:0] header_beat;

  logic fetch_valid_q;
  logic fetch_header_q;
  logic fetch_stub_q;
  logic fetch_last_q;
  logic [HEADER_BEAT_W-1:0] fetch_header_beat_q;
  logic [AXI_DATA_W-1:0] fetch_data_q;

  assign fetch_room = (32'(queue_count) + 32'(fetch_valid_q)) < W_QUEUE;
  assign fetch = burst_valid && fetch_room && (burst.header || payload_pop_valid);
  assign fetch_last = (BURST_LEN_W'(beat_q) + 1'b1 == burst.len);
  assign burst_pop = fetch && fetch_last;
  assign payload_pop_ready = fetch && !burst.header;
  assign header_beat = burst.offset + HEADER_BEAT_W'(beat_q);
  assign header_read_enable = fetch && burst.header;
  assign header_read_addr = {burst.record, header_beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      fetch_valid_q <= 1'b0;
    end else begin
      if (fetch) begin
        beat_q <= fetch_last ? '0 : beat_q + 1'b1;
      end
      fetch_valid_q <= fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      fetch_header_q <= burst.header;
      fetch_stub_q <= burst.stub;
      fetch_last_q <= fetch_last;
      fetch_header_beat_q <= header_beat;
      fetch_data_q <= payload_pop_data;
    end
  end

  // Stub rewrite
  // A stub keeps every header field but the code words, so a scrambled stub keeps its keystream
  // block. Its kind is taken from beat 0, which is fetched before beat 2 even when a page
  // boundary splits the header, and no other header comes between.
  logic [AXI_DATA_W-1:0] fetched;
  header_fixed_t fetched_fixed;
  header_fixed_t stub_fixed;
  logic stub_scrambled_q;
  logic stub_code_beat;

  assign fetched_fixed = header_fixed_t'(header_read_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stub_scrambled_q <= 1'b0;
    end else if (fetch_valid_q && fetch_header_q && fetch_header_beat_q == '0) begin
      stub_scrambled_q <= (fetched_fixed.kind == KIND_SCRAMBLED);
    end
  end

  assign stub_code_beat = (fetch_header_beat_q >= HEADER_BEAT_W'(SCRAMBLED_HEADER_FIXED_BEATS))
      || (fetch_header_beat_q == HEADER_BEAT_W'(HEADER_FIXED_BEATS) && !stub_scrambled_q);

  always_comb begin
    stub_fixed = fetched_fixed;
    stub_fixed.flags[FLAG_BUS_ERROR] = 1'b1;
    stub_fixed.flags[FLAG_TOA_NOT_COMPUTED] = 1'b1;
    fetched = fetch_header_q ? header_read_data : fetch_data_q;
    if (fetch_header_q && fetch_stub_q) begin
      if (fetch_header_beat_q == '0) begin
        fetched = AXI_DATA_W'(stub_fixed);
      end else if (stub_code_beat) begin
        fetched = '0;
      end
    end
  end

  // Output queue
  // Flops with a registered count and read pointer. wready pops the head, and the next count and
  // pointer are chosen between values formed from registers alone.
  localparam int unsigned QUEUE_PTR_W = $clog2(W_QUEUE);
  localparam int unsigned QUEUE_COUNT_W = $clog2(W_QUEUE + 1);

  logic [W_QUEUE-1:0][W_ENTRY_W-1:0] queue_q;
  logic [QUEUE_PTR_W-1:0] queue_read_q;
  logic [QUEUE_PTR_W-1:0] queue_write_q;
  logic [$clog2(W_QUEUE+1)-1:0] queue_count_q;
  logic queue_valid_q;
  logic queue_push;
  logic queue_pop;
  logic [W_ENTRY_W-1:0] queue_head;

  assign queue_count = queue_count_q;
  assign queue_push_ready = (queue_count_q < QUEUE_COUNT_W'(W_QUEUE));
  assign queue_push = fetch_valid_q;
  assign queue_pop = queue_valid_q && m_axi_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
      queue_valid_q <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      if (queue_push != queue_pop) begin
        queue_count_q <= queue_push ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
        queue_valid_q <= queue_push || (queue_count_q != QUEUE_COUNT_W'(1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_q[queue_write_q] <= {fetch_last_q, fetched};
    end
  end

  assign queue_head   = queue_q[queue_read_q];
  assign m_axi_wvalid = queue_valid_q;
  assign m_axi_wdata  = queue_head[AXI_DATA_W-1:0];
  assign m_axi_wlast  = queue_head[AXI_DATA_W];
  assign m_axi_wstrb  = '1;

  // B responses, registered on the way in
  logic b_valid_q;
  logic [AXI_ID_W-1:0] b_id_q;
  logic b_error_q;

  assign m_axi_bready = active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid) begin
      b_id_q <= m_axi_bid;
      b_error_q <= m_axi_bresp[1];
    end
  end

  assign writer_tracker_b_valid = b_valid_q;
  assign writer_tracker_b_id = b_id_q;
  assign writer_tracker_b_error = b_error_q;

endmodule
