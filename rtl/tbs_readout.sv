// Readout: capture records into the ring over a 128-bit AXI4 write master
//
// The intake takes the compressor's beats into a 64-beat payload FIFO and keeps each capture's
// header fields in a wait entry until its first-path results are in, so a late answer holds
// only headers. The tracker allocates ring slots, cuts payloads into bursts as they arrive,
// writes each header once it is built and its payload answered, and publishes records in order
// once all their B responses are back. The writer runs the AW, W and B channels behind
// registers, so no AXI input reaches more than a register enable.
module tbs_readout
  import tbs_pkg::*;
  import tbs_readout_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 64,
    parameter int unsigned RECORDS = 16,
    parameter int unsigned WAITING = 128,
    parameter int unsigned OUTSTANDING = 16,
    parameter int unsigned MAX_BURST = 16
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  capture_cfg_t    [    CONTEXTS-1:0] control_ctx_cfg,
    input  capture_status_t [    CONTEXTS-1:0] control_ctx_status,
    input  ring_cfg_t                          control_readout_ring,
    input  logic                               control_readout_ring_init,
    input  logic                               compressor_readout_valid,
    output logic                               readout_compressor_ready,
    input  payload_beat_t                      compressor_readout_beat,
    input  logic                               firstpath_readout_valid,
    input  toa_result_t                        firstpath_readout_toa,
    output capture_mark_t                      readout_control_release,
    output logic            [            15:0] readout_control_producer,
    output logic                               readout_control_published,
    output logic                               readout_control_discarded,
    output logic                               readout_control_bus_error,
    output logic                               readout_control_fatal,
    output logic                               readout_control_busy,
    output logic            [    AXI_ID_W-1:0] m_axi_awid,
    output logic            [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic            [             7:0] m_axi_awlen,
    output logic            [             2:0] m_axi_awsize,
    output logic            [             1:0] m_axi_awburst,
    output logic                               m_axi_awlock,
    output logic            [             3:0] m_axi_awcache,
    output logic            [             2:0] m_axi_awprot,
    output logic            [             3:0] m_axi_awqos,
    output logic                               m_axi_awvalid,
    input  logic                               m_axi_awready,
    output logic            [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic            [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                               m_axi_wlast,
    output logic                               m_axi_wvalid,
    input  logic                               m_axi_wready,
    input  logic            [    AXI_ID_W-1:0] m_axi_bid,
    input  logic            [             1:0] m_axi_bresp,
    input  logic                               m_axi_bvalid,
    output logic                               m_axi_bready
);

  localparam int unsigned HEADER_DEPTH = RECORDS << HEADER_BEAT_W;
  // Eight wait entries stay spare above the give-up limit for records that wait for a header
  // buffer. A store too small for that (the formal harness) keeps a quarter spare.
  localparam int unsigned GIVE_UP_AT = WAITING - ((WAITING >= 64) ? 8 : WAITING / 4);
  localparam int unsigned HEADER_ADDR_W = $clog2(HEADER_DEPTH);

  if (MAX_BURST > FIFO_DEPTH || MAX_BURST > 16 || RECORDS > (1 << RECORD_W)
      || (RECORDS & (RECORDS - 1)) != 0 || (WAITING & (WAITING - 1)) != 0 || WAITING < 4
      || OUTSTANDING > AXI_IDS) begin : g_bad_parameters
    $error("tbs_readout: unsupported FIFO_DEPTH, RECORDS, WAITING, OUTSTANDING or MAX_BURST");
  end

  // Intake
  logic intake_start;
  logic [CODE_COUNT_W-1:0] intake_codes;
  logic intake_fits;
  logic tracker_room;
  logic tracker_accept;
  logic [RECORD_BEATS_W-1:0] payload_beats;
  logic header_room;
  logic [RECORD_W-1:0] header_entry;
  logic header_done;
  logic [RECORD_W-1:0] header_done_record;
  logic lost_valid;
  logic [RECORD_W-1:0] lost_record;
  logic lost_counted;
  logic halted;
  logic intake_discarded;
  logic payload_push_valid;
  logic payload_push_ready;
  logic [AXI_DATA_W-1:0] payload_push_data;
  logic header_write_enable;
  logic [RECORD_W+HEADER_BEAT_W-1:0] header_write_addr;
  logic [AXI_DATA_W-1:0] header_write_data;

  tbs_readout_intake #(
      .RECORDS   (RECORDS),
      .WAITING   (WAITING),
      .GIVE_UP_AT(GIVE_UP_AT)
  ) u_intake (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .control_ctx_cfg             (control_ctx_cfg),
      .control_ctx_status          (control_ctx_status),
      .control_readout_ring_init   (control_readout_ring_init),
      .control_readout_stride_beats(control_readout_ring.stride[STRIDE_W-1:BEAT_BYTES_LOG2]),
      .compressor_readout_valid    (compressor_readout_valid),
      .readout_compressor_ready    (readout_compressor_ready),
      .compressor_readout_beat     (compressor_readout_beat),
      .firstpath_readout_valid     (firstpath_readout_valid),
      .firstpath_readout_toa       (firstpath_readout_toa),
      .readout_control_release     (readout_control_release),
      .intake_tracker_start        (intake_start),
      .intake_tracker_codes        (intake_codes),
      .intake_tracker_fits         (intake_fits),
      .tracker_intake_room         (tracker_room),
      .tracker_intake_accept       (tracker_accept),
      .intake_tracker_payload_beats(payload_beats),
      .tracker_intake_header_room  (header_room),
      .tracker_intake_header_entry (header_entry),
      .intake_tracker_header_done  (header_done),
      .intake_tracker_header_record(header_done_record),
      .tracker_intake_lost_valid   (lost_valid),
      .tracker_intake_lost_record  (lost_record),
      .tracker_intake_lost_counted (lost_counted),
      .tracker_intake_halted       (halted),
      .intake_discarded            (intake_discarded),
      .payload_push_valid          (payload_push_valid),
      .payload_push_ready          (payload_push_ready),
      .payload_push_data           (payload_push_data),
      .header_write_enable         (header_write_enable),
      .header_write_addr           (header_write_addr),
      .header_write_data           (header_write_data)
  );

  // Payload FIFO
  logic payload_pop_valid;
  logic payload_pop_ready;
  logic [AXI_DATA_W-1:0] payload_pop_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FIFO_DEPTH+1)-1:0] payload_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tbs_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_payload_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(payload_push_valid),
      .push_ready(payload_push_ready),
      .push_data (payload_push_data),
      .pop_valid (payload_pop_valid),
      .pop_ready (payload_pop_ready),
      .pop_data  (payload_pop_data),
      .count     (payload_count)
  );

  // Header store
  logic header_read_enable;
  logic [RECORD_W+HEADER_BEAT_W-1:0] header_read_addr;
  logic [AXI_DATA_W-1:0] header_read_data;

  tbs_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(HEADER_DEPTH)
  ) u_header_ram (
      .clk         (clk),
      .write_enable(header_write_enable),
      .write_addr  (HEADER_ADDR_W'(header_write_addr)),
      .write_data  (header_write_data),
      .read_enable (header_read_enable),
      .read_addr   (HEADER_ADDR_W'(header_read_addr)),
      .read_data   (header_read_data)
  );

  // Tracker
  logic cmd_valid;
  logic cmd_ready;
  logic [1:0] aw_held;
  aw_cmd_t cmd;
  logic burst_valid;
  logic burst_ready;
  logic lull;
  burst_data_t burst;
  logic b_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic b_error;

  tbs_readout_tracker #(
      .RECORDS    (RECORDS),
      .WAITING    (WAITING),
      .OUTSTANDING(OUTSTANDING),
      .MAX_BURST  (MAX_BURST),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_tracker (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .control_readout_ring        (control_readout_ring),
      .control_readout_ring_init   (control_readout_ring_init),
      .intake_tracker_start        (intake_start),
      .intake_tracker_codes        (intake_codes),
      .intake_tracker_fits         (intake_fits),
      .tracker_intake_room         (tracker_room),
      .tracker_intake_accept       (tracker_accept),
      .intake_tracker_payload_beats(payload_beats),
      .tracker_intake_header_room  (header_room),
      .tracker_intake_header_entry (header_entry),
      .intake_tracker_header_done  (header_done),
      .intake_tracker_header_record(header_done_record),
      .tracker_intake_lost_valid   (lost_valid),
      .tracker_intake_lost_record  (lost_record),
      .tracker_intake_lost_counted (lost_counted),
      .tracker_intake_halted       (halted),
      .payload_pushed              (payload_push_valid && payload_push_ready),
      .tracker_writer_cmd_valid    (cmd_valid),
      .writer_tracker_cmd_ready    (cmd_ready),
      .tracker_writer_cmd          (cmd),
      .tracker_writer_burst_valid  (burst_valid),
      .writer_tracker_burst_ready  (burst_ready),
      .writer_tracker_lull         (lull),
      .writer_tracker_aw_held      (aw_held),
      .tracker_writer_burst        (burst),
      .writer_tracker_b_valid      (b_valid),
      .writer_tracker_b_id         (b_id),
      .writer_tracker_b_error      (b_error),
      .readout_control_producer    (readout_control_producer),
      .readout_control_published   (readout_control_published),
      .readout_control_bus_error   (readout_control_bus_error),
      .readout_control_fatal       (readout_control_fatal),
      .tracker_busy                (readout_control_busy)
  );

  // The tracker never retires a discarded record in the cycle after an intake discard
  assign readout_control_discarded = intake_discarded || (lost_valid && lost_counted);

  // Writer
  tbs_readout_writer #(
      .OUTSTANDING(OUTSTANDING)
  ) u_writer (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tracker_writer_cmd_valid  (cmd_valid),
      .writer_tracker_cmd_ready  (cmd_ready),
      .tracker_writer_cmd        (cmd),
      .tracker_writer_burst_valid(burst_valid),
      .writer_tracker_burst_ready(burst_ready),
      .writer_tracker_lull       (lull),
      .writer_tracker_aw_held    (aw_held),
      .tracker_writer_burst      (burst),
      .writer_tracker_b_valid    (b_valid),
      .writer_tracker_b_id       (b_id),
      .writer_tracker_b_error    (b_error),
      .payload_pop_valid         (payload_pop_valid),
      .payload_pop_ready         (payload_pop_ready),
      .payload_pop_data          (payload_pop_data),
      .header_read_enable        (header_read_enable),
      .header_read_addr          (header_read_addr),
      .header_read_data          (header_read_data),
      .m_axi_awid                (m_axi_awid),
      .m_axi_awaddr              (m_axi_awaddr),
      .m_axi_awlen               (m_axi_awlen),
      .m_axi_awsize              (m_axi_awsize),
      .m_axi_awburst             (m_axi_awburst),
      .m_axi_awlock              (m_axi_awlock),
      .m_axi_awcache             (m_axi_awcache),
      .m_axi_awprot              (m_axi_awprot),
      .m_axi_awqos               (m_axi_awqos),
      .m_axi_awvalid             (m_axi_awvalid),
      .m_axi_awready             (m_axi_awready),
      .m_axi_wdata               (m_axi_wdata),
      .m_axi_wstrb               (m_axi_wstrb),
      .m_axi_wlast               (m_axi_wlast),
      .m_axi_wvalid              (m_axi_wvalid),
      .m_axi_wready              (m_axi_wready),
      .m_axi_bid                 (m_axi_bid),
      .m_axi_bresp               (m_axi_bresp),
      .m_axi_bvalid              (m_axi_bvalid),
      .m_axi_bready              (m_axi_bready)
  );

endmodule
