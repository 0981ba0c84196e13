// Elastic buffer and slip log of the resampler
//
// Chips of accepted captures enter in whole slip units, up to three chips a cycle, and leave
// to the accumulator two at a time in order. Each unit is judged a cycle after it arrives,
// against the free count of that cycle less six entries for the units judged just before it,
// and a unit that does not fit with one spare entry left over is slipped whole and logged. Its
// period and capture start marks go to the next admitted chip, and a capture end moves to the
// youngest chip of its capture still held, or to the spare entry with zero values. Chips of
// scrambled captures leave on the live correlator's valid instead of the accumulator's, and the
// slips of a capture with no context are not reported, since no context holds its tag.
module tbs_resampler_elastic
  import tbs_pkg::*;
  import tbs_resampler_pkg::*;
#(
    parameter int unsigned DEPTH = ELASTIC_DEPTH,
    parameter int unsigned LOG_DEPTH = SLIP_LOG_DEPTH
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  numbered_chip_t [CHIP_LANES-1:0] numberer_elastic_chip,
    output chip_t          [           1:0] resampler_accumulator_chip,
    output logic           [           1:0] resampler_accumulator_valid,
    output logic           [           1:0] resampler_livecorr_valid,
    output capture_slip_t                   resampler_control_slip
);

  // Six entries cover the units judged in the cycle before, whose writes the free count does
  // not hold yet, and one more is the spare for a capture end
  localparam int unsigned RESERVE = 2 * CHIP_LANES;
  localparam int unsigned ENTRIES = DEPTH + RESERVE + 1;
  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned LOG_PTR_W = $clog2(LOG_DEPTH);
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned WRITES_W = $clog2(CHIP_LANES + 1);
  localparam int unsigned LANE_W = $clog2(CHIP_LANES);
  localparam int unsigned NEED_W = $clog2(RESERVE + 1 + 2 * CHIP_LANES + 1);

  typedef enum logic [1:0] {
    PARTNER_NONE  = 2'd0,
    PARTNER_ADMIT = 2'd1,
    PARTNER_SLIP  = 2'd2
  } partner_e;

  typedef struct packed {
    logic no_context;
    logic [TAG_W-1:0] tag;
    logic [PERIOD_W-1:0] period;
    logic [BIN_IDX_W-1:0] bin;
  } slip_record_t;

  // One admitted chip in the stage: the lane it came from and the marks it leaves with
  typedef struct packed {
    logic [LANE_W-1:0] lane;
    logic period_start;
    logic capture_start;
    logic capture_end;
    logic mark_only;
  } stage_slot_t;

  // Intake, per-lane facts ahead of the judgement
  logic [CHIP_LANES-1:0] intake_valid_q;
  numbered_chip_t intake_chip_q[CHIP_LANES];
  logic [CHIP_LANES-1:0] intake_start_q;
  logic [NEED_W-1:0] intake_need_q[CHIP_LANES];
  logic intake_open_q;
  logic [CHIP_LANES-1:0] lane_start;
  logic [NEED_W-1:0] lane_need[CHIP_LANES];
  logic open_next;

  // Judged lanes, with the verdict on each unit that starts in them
  logic [CHIP_LANES-1:0] judged_valid_q;
  numbered_chip_t intake_lane[CHIP_LANES];
  numbered_chip_t judged_chip_q[CHIP_LANES];
  numbered_chip_t [CHIP_LANES-1:0] judged_lane;
  logic [CHIP_LANES-1:0] judged_admit_q;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHIP_LANES-1:0] judged_start_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHIP_LANES-1:0] verdict;

  // Buffer
  elastic_entry_t entry_q[ENTRIES];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] free;
  storage_e tail_storage_q;
  logic tail_split_q;
  (* keep *)
  logic [PTR_W-1:0] write_ptr_step[CHIP_LANES+1];

  // Admitted chips, one cycle before they land in the buffer
  chip_t stage_chip_q[CHIP_LANES];
  storage_e stage_storage_q[CHIP_LANES];
  stage_slot_t stage_slot_q[CHIP_LANES];
  elastic_entry_t stage_data[CHIP_LANES];
  logic [WRITES_W-1:0] stage_writes_q;
  logic [PTR_W-1:0] stage_ptr_q[CHIP_LANES];
  logic [1:0] landed_q;

  // Unit and mark state
  partner_e partner_q;
  logic has_chip_q;
  logic pend_period_q;
  logic pend_capture_q;

  // Slip log, a power-of-two ring
  slip_record_t log_q[LOG_DEPTH];
  logic [LOG_PTR_W-1:0] log_head_q;
  logic [LOG_COUNT_W-1:0] log_count_q;
  logic [LOG_COUNT_W-1:0] log_count_next;
  logic log_pop;
  logic [CHIP_LANES-1:0] log_write;
  logic [LOG_PTR_W-1:0] log_slot[CHIP_LANES];
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic log_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  // Admission
  stage_slot_t write_slot[CHIP_LANES];
  storage_e write_storage[CHIP_LANES];
  logic [WRITES_W-1:0] writes;
  logic mark_youngest;
  logic [CHIP_LANES-1:0] slip_valid;
  slip_record_t slip_data[CHIP_LANES];
  partner_e partner_next;
  logic has_chip_next;
  logic pend_period_next;
  logic pend_capture_next;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHIP_LANES-1:0] unit_start;
  /* verilator lint_on UNUSEDSIGNAL */

  // Departure
  logic [PTR_W-1:0] read_next_ptr;
  elastic_entry_t head_first;
  elastic_entry_t head_second;
  logic pop_first;
  logic pop_second;
  logic [1:0] pops;
  logic youngest_stays;
  logic [PTR_W-1:0] youngest_ptr;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] out_mark_only_q;
  storage_e [1:0] out_storage_q;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [PTR_W-1:0] ring_add(input logic [PTR_W-1:0] pointer,
                                                input logic [WRITES_W-1:0] offset);
    logic [PTR_W:0] sum;
    sum = {1'b0, pointer} + (PTR_W + 1)'(offset);
    if (sum >= (PTR_W + 1)'(ENTRIES)) begin
      sum = sum - (PTR_W + 1)'(ENTRIES);
    end
    return PTR_W'(sum);
  endfunction

  // Departure
  // Two chips leave together only from different storage. Consecutive admitted chips always
  // are, and the check only splits a pair across an aborted capture or a spare end chip.
  assign read_next_ptr = ring_add(read_ptr_q, WRITES_W'(1));

  // The ring is not a power of two, so a pointer past its end reads nothing. Chips admitted in
  // the previous cycle are still in the stage, behind the landed_q oldest chips.
  always_comb begin
    head_first  = (read_ptr_q < PTR_W'(ENTRIES)) ? entry_q[read_ptr_q] : '0;
    head_second = (read_next_ptr < PTR_W'(ENTRIES)) ? entry_q[read_next_ptr] : '0;
    if (landed_q == 2'd0) begin
      head_first  = stage_data[0];
      head_second = stage_data[1];
    end else if (landed_q == 2'd1) begin
      head_second = stage_data[0];
    end
  end

  assign pop_first = (count_q != '0);
  assign pop_second = (count_q >= COUNT_W'(2)) && (head_first.storage != head_second.storage);
  assign pops = {1'b0, pop_first} + {1'b0, pop_second};
  assign youngest_ptr = (write_ptr_q == '0) ? PTR_W'(ENTRIES - 1) : write_ptr_q - 1'b1;

  // Whether the youngest chip outlasts this cycle's departures, from registers alone. The head
  // read is too slow to sit in front of admission. With two chips held, the pair leaves together
  // exactly when the last two chips written lie in different storage.
  assign youngest_stays = (count_q > COUNT_W'(2)) || ((count_q == COUNT_W'(2)) && !tail_split_q);

  for (genvar step = 0; step <= CHIP_LANES; step++) begin : g_write_step
    assign write_ptr_step[step] = ring_add(write_ptr_q, WRITES_W'(step));
  end

  // Intake
  // Which lanes start a unit, and the entries that the kept units of the cycle need up to and
  // including each lane, reserve and spare added. None of it depends on the free count.
  always_comb begin
    logic open;
    logic [NEED_W-1:0] need;
    open = intake_open_q;
    need = NEED_W'(RESERVE + 1);
    for (int index = 0; index < CHIP_LANES; index++) begin
      lane_start[index] = 1'b0;
      if (numberer_elastic_chip[index].valid) begin
        if (numberer_elastic_chip[index].unit_first || !open) begin
          lane_start[index] = 1'b1;
          open = numberer_elastic_chip[index].keep && numberer_elastic_chip[index].unit_pair;
          if (numberer_elastic_chip[index].keep) begin
            need = need + (numberer_elastic_chip[index].unit_pair ? NEED_W'(2) : NEED_W'(1));
          end
        end else begin
          open = 1'b0;
        end
      end
      lane_need[index] = need;
    end
    open_next = open;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid_q <= '0;
      intake_start_q <= '0;
      intake_open_q  <= 1'b0;
    end else begin
      for (int index = 0; index < CHIP_LANES; index++) begin
        intake_valid_q[index] <= numberer_elastic_chip[index].valid;
      end
      intake_start_q <= lane_start;
      intake_open_q  <= open_next;
    end
  end

  for (genvar index = 0; index < CHIP_LANES; index++) begin : g_intake_lane
    always_ff @(posedge clk) begin
      if (numberer_elastic_chip[index].valid) begin
        intake_chip_q[index] <= numberer_elastic_chip[index];
        intake_need_q[index] <= lane_need[index];
      end
    end

    always_comb begin
      intake_lane[index] = intake_chip_q[index];
      intake_lane[index].valid = intake_valid_q[index];
    end
  end

  // Judgement
  // Every unit of the cycle is held against the same free count, taken from the registered count
  // and reservation, so the verdicts form no chain. A unit admitted in the previous cycle is not in that count yet, and the
  // reserve in the needs covers it.
  always_comb begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      verdict[index] = intake_valid_q[index] && intake_start_q[index] &&
          intake_chip_q[index].keep && (free >= COUNT_W'(intake_need_q[index]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judged_valid_q <= '0;
      judged_start_q <= '0;
      judged_admit_q <= '0;
    end else begin
      judged_valid_q <= intake_valid_q;
      judged_start_q <= intake_start_q;
      judged_admit_q <= verdict;
    end
  end

  for (genvar index = 0; index < CHIP_LANES; index++) begin : g_judged_lane
    always_ff @(posedge clk) begin
      if (intake_valid_q[index]) begin
        judged_chip_q[index] <= intake_lane[index];
      end
    end

    always_comb begin
      judged_lane[index] = judged_chip_q[index];
      judged_lane[index].valid = judged_valid_q[index];
    end
  end

  // Admission, lane by lane in chip order, from the verdicts
  always_comb begin
    numbered_chip_t lane;
    logic end_slipped;
    writes = '0;
    mark_youngest = 1'b0;
    slip_valid = '0;
    unit_start = '0;
    partner_next = partner_q;
    has_chip_next = has_chip_q;
    pend_period_next = pend_period_q;
    pend_capture_next = pend_capture_q;
    for (int index = 0; index < CHIP_LANES; index++) begin
      write_slot[index] = '0;
      write_storage[index] = STORE_EVEN;
      slip_data[index] = '0;
    end

    for (int index = 0; index < CHIP_LANES; index++) begin
      lane = judged_lane[index];
      end_slipped = 1'b0;
      if (lane.valid) begin
        if (lane.unit_first || partner_next == PARTNER_NONE) begin
          unit_start[index] = 1'b1;
          partner_next = PARTNER_NONE;
          if (lane.keep) begin
            if (lane.chip.capture_start) begin
              has_chip_next = 1'b0;
              pend_period_next = 1'b0;
              pend_capture_next = 1'b0;
            end
            if (judged_admit_q[index]) begin
              write_slot[writes].lane = LANE_W'(index);
              write_slot[writes].period_start = lane.chip.period_start || pend_period_next;
              write_slot[writes].capture_start = lane.chip.capture_start || pend_capture_next;
              write_slot[writes].capture_end = lane.chip.capture_end;
              write_storage[writes] = lane.storage;
              writes = writes + 1'b1;
              has_chip_next = 1'b1;
              pend_period_next = 1'b0;
              pend_capture_next = 1'b0;
              partner_next = lane.unit_pair ? PARTNER_ADMIT : PARTNER_NONE;
            end else begin
              slip_valid[index] = 1'b1;
              slip_data[index].no_context = lane.chip.no_context;
              slip_data[index].tag = lane.chip.tag;
              slip_data[index].period = lane.period;
              slip_data[index].bin = lane.chip.bin;
              pend_period_next = pend_period_next || lane.chip.period_start;
              pend_capture_next = pend_capture_next || lane.chip.capture_start;
              partner_next = lane.unit_pair ? PARTNER_SLIP : PARTNER_NONE;
              end_slipped = lane.chip.capture_end;
            end
          end
        end else begin
          if (partner_next == PARTNER_ADMIT && lane.keep) begin
            write_slot[writes].lane = LANE_W'(index);
            write_slot[writes].period_start = lane.chip.period_start;
            write_slot[writes].capture_start = lane.chip.capture_start;
            write_slot[writes].capture_end = lane.chip.capture_end;
            write_storage[writes] = lane.storage;
            writes = writes + 1'b1;
          end else if (partner_next != PARTNER_ADMIT) begin
            end_slipped = lane.keep && lane.chip.capture_end;
          end
          partner_next = PARTNER_NONE;
        end

        // Capture end on a slipped unit
        if (end_slipped) begin
          if (has_chip_next && (writes != '0 || youngest_stays)) begin
            if (writes != '0) begin
              write_slot[writes-1].capture_end = 1'b1;
            end else begin
              mark_youngest = 1'b1;
            end
          end else begin
            write_slot[writes].lane = LANE_W'(index);
            write_slot[writes].period_start = pend_period_next;
            write_slot[writes].capture_start = pend_capture_next;
            write_slot[writes].capture_end = 1'b1;
            write_slot[writes].mark_only = 1'b1;
            write_storage[writes] = lane.storage;
            writes = writes + 1'b1;
          end
          has_chip_next = 1'b0;
          pend_period_next = 1'b0;
          pend_capture_next = 1'b0;
        end
      end
    end
  end

  // Stage
  // Admitted chips wait a cycle in the stage, so that the write count and the lane of each
  // slot need not steer data into the entries in the admission cycle. The stage keeps every
  // lane's chip as it came, with only the lane and marks of each slot from admission, and
  // builds the slots in the next cycle.
  for (genvar index = 0; index < CHIP_LANES; index++) begin : g_stage_lane
    always_ff @(posedge clk) begin
      if (judged_lane[index].valid && judged_lane[index].keep) begin
        stage_chip_q[index] <= judged_lane[index].chip;
        stage_storage_q[index] <= judged_lane[index].storage;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (writes != '0) begin
      stage_slot_q <= write_slot;
      for (int index = 0; index < CHIP_LANES; index++) begin
        stage_ptr_q[index] <= write_ptr_step[index];
      end
    end
  end

  // Stage slots
  // A spare end entry takes only the bin, tag and storage of its lane
  always_comb begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      stage_data[index].chip = stage_chip_q[0];
      stage_data[index].storage = stage_storage_q[0];
      for (int lane = 1; lane < CHIP_LANES; lane++) begin
        if (stage_slot_q[index].lane == LANE_W'(lane)) begin
          stage_data[index].chip = stage_chip_q[lane];
          stage_data[index].storage = stage_storage_q[lane];
        end
      end
      stage_data[index].chip.period_start  = stage_slot_q[index].period_start;
      stage_data[index].chip.capture_start = stage_slot_q[index].capture_start;
      stage_data[index].chip.capture_end   = stage_slot_q[index].capture_end;
      if (stage_slot_q[index].mark_only) begin
        stage_data[index].chip.ontime  = '0;
        stage_data[index].chip.midchip = '0;
      end
      stage_data[index].mark_only = stage_slot_q[index].mark_only;
    end
  end

  // Buffer entries
  // The departure reads the chips still in the stage from there. An end mark on the youngest
  // chip is set as that chip lands, if it is still in the stage.
  always_ff @(posedge clk) begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      if (WRITES_W'(index) < stage_writes_q) begin
        entry_q[stage_ptr_q[index]] <= stage_data[index];
      end
    end
    if (mark_youngest) begin
      entry_q[youngest_ptr].chip.capture_end <= 1'b1;
    end
  end

  // The free count leaves out the entry that an admitted pair holds for its second chip
  assign free = COUNT_W'(ENTRIES) - count_q - COUNT_W'(partner_q == PARTNER_ADMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_step[writes];
      read_ptr_q <= ring_add(read_ptr_q, WRITES_W'(pops));
      count_q <= count_q + COUNT_W'(writes) - COUNT_W'(pops);
    end
  end

  // Chips already in the buffer at the next cycle, counted up to two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_writes_q <= '0;
      landed_q <= '0;
    end else begin
      logic [COUNT_W-1:0] landed;
      landed = count_q - COUNT_W'(pops);
      stage_writes_q <= writes;
      landed_q <= (landed >= COUNT_W'(2)) ? 2'd2 : landed[1:0];
    end
  end

  // Storage of the last two chips written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_storage_q <= STORE_EVEN;
      tail_split_q   <= 1'b0;
    end else begin
      case (writes)
        WRITES_W'(1): begin
          tail_storage_q <= write_storage[0];
          tail_split_q   <= write_storage[0] != tail_storage_q;
        end
        WRITES_W'(2): begin
          tail_storage_q <= write_storage[1];
          tail_split_q   <= write_storage[1] != write_storage[0];
        end
        WRITES_W'(3): begin
          tail_storage_q <= write_storage[2];
          tail_split_q   <= write_storage[2] != write_storage[1];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partner_q <= PARTNER_NONE;
      has_chip_q <= 1'b0;
      pend_period_q <= 1'b0;
      pend_capture_q <= 1'b0;
    end else begin
      partner_q <= partner_next;
      has_chip_q <= has_chip_next;
      pend_period_q <= pend_period_next;
      pend_capture_q <= pend_capture_next;
    end
  end

  // Chips to the accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resampler_accumulator_valid <= '0;
      resampler_livecorr_valid <= '0;
    end else begin
      resampler_accumulator_valid <= {
        pop_second && !head_second.chip.scrambled, pop_first && !head_first.chip.scrambled
      };
      resampler_livecorr_valid <= {
        pop_second && head_second.chip.scrambled, pop_first && head_first.chip.scrambled
      };
    end
  end

  always_ff @(posedge clk) begin
    if (pop_first) begin
      resampler_accumulator_chip[0] <= head_first.chip;
      out_mark_only_q[0] <= head_first.mark_only;
      out_storage_q[0] <= head_first.storage;
    end
    if (pop_second) begin
      resampler_accumulator_chip[1] <= head_second.chip;
      out_mark_only_q[1] <= head_second.mark_only;
      out_storage_q[1] <= head_second.storage;
    end
  end

  // Slip log
  // At most two units slip in a cycle and the log drains one record a cycle. Judged units slip
  // in bursts while the buffer sits at its threshold, and eight entries leave room over the
  // four records that the small-depth tests reach.
  assign log_pop = (log_count_q != '0);

  always_comb begin
    logic [LOG_COUNT_W-1:0] held;
    held = log_count_q - LOG_COUNT_W'(log_pop);
    log_overflow = 1'b0;
    for (int index = 0; index < CHIP_LANES; index++) begin
      log_write[index] = 1'b0;
      log_slot[index]  = log_head_q + LOG_PTR_W'(held) + LOG_PTR_W'(log_pop);
      if (slip_valid[index]) begin
        if (held < LOG_COUNT_W'(LOG_DEPTH)) begin
          log_write[index] = 1'b1;
          held = held + 1'b1;
        end else begin
          log_overflow = 1'b1;
        end
      end
    end
    log_count_next = held;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_head_q <= '0;
      log_count_q <= '0;
      resampler_control_slip <= '0;
    end else begin
      log_count_q <= log_count_next;
      resampler_control_slip.valid <= log_pop && !log_q[log_head_q].no_context;
      if (log_pop) begin
        resampler_control_slip.tag <= log_q[log_head_q].tag;
        resampler_control_slip.period <= log_q[log_head_q].period;
        resampler_control_slip.bin <= log_q[log_head_q].bin;
        log_head_q <= log_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < CHIP_LANES; index++) begin
      if (log_write[index]) begin
        log_q[log_slot[index]] <= slip_data[index];
      end
    end
  end

endmodule
