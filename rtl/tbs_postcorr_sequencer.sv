// Post-correlator job queue and pass sequencer
//
// A taken job offer is registered, looked up in the context of its tag in the next cycle and
// queued in the cycle after, up to two jobs deep counting those two stages. The head job is
// walked code by code and pass by pass with one pair request a cycle, pass p starting at pair
// 64p and wrapping, while the loader is pointed at the next code to fill, which may already
// belong to the next job. Once every queued code is loaded, the loader fills code 0 of the next
// job ahead of time with the run's N and slot 0, and the fill stands through idle time until a
// job takes it over or it is thrown away on a run change or, for a code memory slot, on a code
// memory write. A request waits only for the shadow window at a code start, for feed chips and,
// on the last cycle of a pass, for room behind the holding bank, and the last pass of a capture
// clears what it reads (a clear-only job clears the pairs of its N in a single pass).
module tbs_postcorr_sequencer
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Only N and slot 0, which a job's first code depends on, are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t                                        control_run_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  capture_cfg_t [  CONTEXTS-1:0]                   control_ctx_cfg,
    input  logic                                            control_codegen_mem_write,
    input  logic                                            accumulator_postcorr_job_valid,
    output logic                                            postcorr_accumulator_job_ready,
    input  logic                                            accumulator_postcorr_job_buffer,
    input  logic         [     TAG_W-1:0]                   accumulator_postcorr_job_tag,
    input  logic                                            accumulator_postcorr_job_clear_only,
    output logic                                            postcorr_accumulator_read_valid,
    output logic                                            postcorr_accumulator_read_buffer,
    output logic         [PAIR_IDX_W-1:0]                   postcorr_accumulator_read_pair,
    output logic                                            postcorr_accumulator_read_clear,
    output logic                                            postcorr_accumulator_release_valid,
    output logic                                            postcorr_accumulator_release_buffer,
    output logic                                            sequencer_loader_valid,
    output logic         [SLOT_IDX_W-1:0]                   sequencer_loader_code,
    output logic         [CODE_LEN_W-1:0]                   sequencer_loader_length,
    output logic         [    PASS_W-1:0]                   sequencer_loader_pass_last,
    input  logic                                            loader_sequencer_accept,
    output logic                                            sequencer_loader_flush,
    input  logic                                            loader_sequencer_shadow_full,
    output logic                                            sequencer_loader_swap,
    input  logic         [   ENGINES-1:0][FEED_COUNT_W-1:0] loader_sequencer_feed_count,
    input  code_chip_e   [   ENGINES-1:0][             1:0] loader_sequencer_feed_chip,
    output logic         [   ENGINES-1:0][             1:0] sequencer_loader_feed_pop,
    output lane_ctrl_t                                      sequencer_lanes_ctrl,
    input  logic                                            holding_sequencer_tap_fire
);

  localparam int unsigned JOB_SLOTS = 2;
  localparam int unsigned JOB_BITS = JOB_SLOTS * $bits(job_t);
  localparam int unsigned POP_COPIES = 4;
  localparam int unsigned POP_SPAN = (JOB_BITS + POP_COPIES - 1) / POP_COPIES;
  localparam int unsigned LOAD_SLOT_W = 2;

  typedef job_t [JOB_SLOTS-1:0] job_queue_t;

  // Run settings that the first code of a job depends on
  typedef struct packed {
    logic [CODE_LEN_W-1:0] code_length;
    slot_cfg_t             slot;
  } run_watch_t;

  logic                            active_q;
  job_t         [   JOB_SLOTS-1:0] job_q;
  logic         [   JOB_SLOTS-1:0] job_valid_q;
  logic         [   JOB_SLOTS-1:0] job_valid_next;
  // A job needs only the code fields of its capture's configuration
  /* verilator lint_off UNUSEDSIGNAL */
  capture_cfg_t                    offered_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  job_t                            offered_job;
  logic                            job_accept;
  logic                            intake_valid_q;
  logic                            intake_buffer_q;
  logic         [       TAG_W-1:0] intake_tag_q;
  logic                            intake_clear_only_q;
  job_t                            arrival_q;
  logic                            arrival_valid_q;
  logic                            job_push;
  logic                            job_pop;

  logic         [ LOAD_SLOT_W-1:0] load_slot_q;
  logic         [  SLOT_IDX_W-1:0] load_code_q;
  // The loader and the issue side each read their own fields of a job
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                            load_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            load_here;
  logic                            load_skip;
  logic                            load_taken;
  logic                            load_advance;
  logic         [  SLOT_IDX_W-1:0] load_code_next;

  run_watch_t                      run_watch_in_q;
  logic                            mem_write_in_q;
  logic                            mem_write_q;
  run_watch_t                      run_watch_q;
  logic                            run_change_q;
  logic         [      PASS_W-1:0] run_pass_last_q;
  logic                            run_length_ok_q;
  logic                            run_lfsr;
  logic                            run_stale;
  logic                            tap_take;
  logic                            spec_q;
  logic         [  CODE_LEN_W-1:0] spec_length_q;
  logic                            spec_start;
  logic                            spec_accept;
  logic                            claim;
  logic                            claim_here;
  logic                            claim_next;
  logic                            claim_late;
  logic                            claim_wait_q;
  logic                            flush;

  /* verilator lint_off UNUSEDSIGNAL */
  job_t                            head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            head_valid;
  logic         [  SLOT_IDX_W-1:0] code_q;
  logic         [      PASS_W-1:0] pass_q;
  logic         [  PAIR_IDX_W-1:0] step_q;
  logic         [  PAIR_IDX_W-1:0] pair_q;
  logic                            current_engine_q;
  logic                            next_engine_q;
  logic signed  [  CHIP_SUM_W-1:0] chip_sum_q;
  logic signed  [  CHIP_SUM_W-1:0] code_sum_q;
  logic         [      OWED_W-1:0] owed_q;

  logic                            first;
  logic                            last;
  logic                            code_start;
  logic                            single;
  logic                            last_pass;
  logic                            last_code;
  logic                            job_last;
  logic                            engine;
  logic         [             1:0] chip_count;
  logic                            ready_shadow;
  logic                            ready_chips;
  logic                            ready_drain;
  logic                            issue;
  logic                            issue_lanes;
  code_chip_e                      chip_a;
  code_chip_e                      chip_b;
  logic signed  [             1:0] value_a;
  logic signed  [             1:0] value_b;
  logic signed  [  CHIP_SUM_W-1:0] chip_sum_next;
  logic signed  [  CHIP_SUM_W-1:0] code_sum;
  logic         [LANE_COUNT_W-1:0] pass_count;
  logic         [  TRANSFER_W-1:0] pass_transfers;
  pass_desc_t                      desc;
  lane_ctrl_t                      ctrl_q;

  logic                            read_valid_q;
  logic                            read_buffer_q;
  logic         [  PAIR_IDX_W-1:0] read_pair_q;
  logic                            read_clear_q;
  logic                            read_job_last_q;
  logic                            release_valid_q;
  logic                            release_buffer_q;

  // Out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Job intake
  assign postcorr_accumulator_job_ready = active_q && !job_valid_q[JOB_SLOTS-1]
      && !(job_valid_q[0] && (intake_valid_q || arrival_valid_q))
      && !(intake_valid_q && arrival_valid_q);
  assign job_accept = accumulator_postcorr_job_valid && postcorr_accumulator_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid_q <= 1'b0;
      intake_buffer_q <= 1'b0;
      intake_tag_q <= '0;
      intake_clear_only_q <= 1'b0;
    end else begin
      intake_valid_q <= job_accept;
      if (job_accept) begin
        intake_buffer_q <= accumulator_postcorr_job_buffer;
        intake_tag_q <= accumulator_postcorr_job_tag;
        intake_clear_only_q <= accumulator_postcorr_job_clear_only;
      end
    end
  end

  // Job fields from the context of the registered tag
  assign offered_cfg = control_ctx_cfg[intake_tag_q];

  always_comb begin
    offered_job.buffer = intake_buffer_q;
    offered_job.tag = intake_tag_q;
    offered_job.clear_only = intake_clear_only_q;
    offered_job.code_length = offered_cfg.code_length;
    offered_job.pair_last = PAIR_IDX_W'((offered_cfg.code_length - 1'b1) >> 1);
    offered_job.pass_last = PASS_W'((offered_cfg.code_length - 1'b1) >> LANE_SHIFT);
    offered_job.code_last = SLOT_IDX_W'(offered_cfg.code_count - 1'b1);
    offered_job.floor_removal = offered_cfg.floor_removal;
    offered_job.tail_count = (offered_cfg.code_length[LANE_SHIFT-1:0] == '0) ?
        LANE_COUNT_W'(LANES) : LANE_COUNT_W'(offered_cfg.code_length[LANE_SHIFT-1:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_q <= '0;
      arrival_valid_q <= 1'b0;
    end else begin
      arrival_valid_q <= intake_valid_q;
      if (intake_valid_q) begin
        arrival_q <= offered_job;
      end
    end
  end

  assign job_push = arrival_valid_q;

  function automatic job_queue_t queue_next(input job_queue_t queue,
                                            input logic [JOB_SLOTS-1:0] queue_valid,
                                            input logic pop, input logic push, input job_t arrival);
    job_queue_t next;
    logic       head_free;
    next = queue;
    head_free = pop ? !queue_valid[1] : !queue_valid[0];
    if (pop) begin
      next[0] = queue[1];
    end
    if (push) begin
      if (head_free) begin
        next[0] = arrival;
      end else begin
        next[1] = arrival;
      end
    end
    return next;
  endfunction

  always_comb begin
    job_valid_next = job_valid_q;
    if (job_pop) begin
      job_valid_next[0] = job_valid_q[1];
      job_valid_next[1] = 1'b0;
    end
    if (job_push) begin
      if (!job_valid_next[0]) begin
        job_valid_next[0] = 1'b1;
      end else begin
        job_valid_next[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= '0;
    end else if (job_push || job_pop) begin
      job_valid_q <= job_valid_next;
    end
  end

  // The pop comes late and would steer every bit of the queue, so each slice of the queue gets
  // a copy of it with gates of its own.
  (* dont_touch *)
  logic [POP_COPIES-1:0] job_pop_copy;
  logic [  JOB_BITS-1:0] job_bits_q;

  for (genvar copy = 0; copy < POP_COPIES; copy++) begin : g_pop_copy
    localparam int unsigned LOW = copy * POP_SPAN;
    localparam int unsigned HIGH = (LOW + POP_SPAN < JOB_BITS) ? LOW + POP_SPAN : JOB_BITS;
    // Each copy keeps only its own slice
    /* verilator lint_off UNUSEDSIGNAL */
    logic [JOB_BITS-1:0] next;
    /* verilator lint_on UNUSEDSIGNAL */

    assign job_pop_copy[copy] = issue && job_last;
    assign next = queue_next(job_q, job_valid_q, job_pop_copy[copy], job_push, arrival_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_bits_q[HIGH-1:LOW] <= '0;
      end else if (job_push || job_pop_copy[copy]) begin
        job_bits_q[HIGH-1:LOW] <= next[HIGH-1:LOW];
      end
    end
  end

  assign job_q = job_bits_q;

  // Run watch
  // The run settings and the code memory write strobe are registered as they come in, and a
  // change is found in the next cycle and acts in the one after. A fill that starts meanwhile
  // is thrown away when the change acts, so it never outlives the old settings or chips.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_watch_in_q <= '0;
      mem_write_in_q <= 1'b0;
    end else begin
      run_watch_in_q <= '{code_length: control_run_cfg.code_length, slot: control_run_cfg.slot[0]};
      mem_write_in_q <= control_codegen_mem_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_watch_q <= '0;
      run_pass_last_q <= '0;
      run_length_ok_q <= 1'b0;
    end else begin
      run_watch_q <= run_watch_in_q;
      run_pass_last_q <= PASS_W'((run_watch_in_q.code_length - 1'b1) >> LANE_SHIFT);
      run_length_ok_q <= (run_watch_in_q.code_length >= CODE_LEN_W'(CODE_LEN_MIN))
          && (run_watch_in_q.code_length <= CODE_LEN_W'(CODE_LEN_MAX));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_change_q <= 1'b0;
      mem_write_q  <= 1'b0;
    end else begin
      run_change_q <= (run_watch_in_q != run_watch_q);
      mem_write_q  <= mem_write_in_q;
    end
  end

  // Speculative fill of the next job's code 0
  // It starts once every queued code has been loaded and stands through idle time. An LFSR code
  // depends only on the watched run settings. A code memory slot can be rewritten while no
  // capture context is live, so its fill goes on every code memory write. A tap job that
  // arrives while the fill stands, with the same N, takes it over. Any other tap job throws it
  // away.
  assign tap_take = job_push && !arrival_q.clear_only;
  assign run_lfsr = (run_watch_q.slot.kind == SLOT_MSEQ) || (run_watch_q.slot.kind == SLOT_GOLD);
  assign run_stale = run_change_q || (mem_write_q && !run_lfsr);
  assign spec_start = active_q && !load_here && !spec_q && !job_push && !run_stale
      && run_length_ok_q;
  assign spec_accept = spec_start && loader_sequencer_accept;
  assign claim = spec_q && tap_take && !run_stale && (arrival_q.code_length == spec_length_q);
  assign flush = spec_q && !claim && (tap_take || run_stale);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_q <= 1'b0;
      spec_length_q <= '0;
    end else begin
      if (spec_accept) begin
        spec_q <= 1'b1;
        spec_length_q <= run_watch_q.code_length;
      end else if (claim || flush) begin
        spec_q <= 1'b0;
      end
    end
  end

  // Loader pointer
  // The loader walks the codes of the queued jobs in the order they will issue. A clear-only job
  // has no code and is stepped over. A job that takes over the speculative fill normally lands
  // where the pointer stands, so its code 0 counts as loaded in the cycle of its take, and the
  // load of its code 1 goes out in that same cycle with the fill's N, which the job was checked
  // against. If a clear-only job still waits at the pointer, the count waits until the pointer
  // has stepped over it.
  assign load_job   = job_q[load_slot_q[0]];
  assign load_here  = (load_slot_q < LOAD_SLOT_W'(JOB_SLOTS)) && job_valid_q[load_slot_q[0]];
  assign load_skip  = load_here && load_job.clear_only;
  assign claim_here = claim && !load_here;
  assign claim_next = claim_here && (arrival_q.code_last != '0);
  assign claim_late = claim_wait_q && load_here && !load_job.clear_only;
  assign load_taken = loader_sequencer_accept && !spec_start;

  always_comb begin
    load_advance   = load_skip;
    load_code_next = load_code_q;
    if (claim_here) begin
      if ((arrival_q.code_last == '0)
          || (load_taken && (arrival_q.code_last == SLOT_IDX_W'(1)))) begin
        load_advance = 1'b1;
      end else begin
        load_code_next = load_taken ? SLOT_IDX_W'(2) : SLOT_IDX_W'(1);
      end
    end else if (claim_late) begin
      if (load_job.code_last == '0) begin
        load_advance = 1'b1;
      end else begin
        load_code_next = SLOT_IDX_W'(1);
      end
    end else if (load_taken) begin
      if (load_code_q == load_job.code_last) begin
        load_advance = 1'b1;
      end else begin
        load_code_next = load_code_q + 1'b1;
      end
    end
    if (load_advance) begin
      load_code_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_wait_q <= 1'b0;
    end else if (claim || claim_late) begin
      claim_wait_q <= claim && load_here;
    end
  end

  assign sequencer_loader_valid = (load_here && !load_job.clear_only && !claim_wait_q)
      || spec_start || claim_next;
  assign sequencer_loader_code = spec_start ? '0 : claim_next ? SLOT_IDX_W'(1) : load_code_q;
  assign sequencer_loader_length = (spec_start || claim_next) ? run_watch_q.code_length
      : load_job.code_length;
  assign sequencer_loader_pass_last = (spec_start || claim_next) ? run_pass_last_q
      : load_job.pass_last;
  assign sequencer_loader_flush = flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_slot_q <= '0;
    end else if (load_advance || job_pop) begin
      load_slot_q <= load_slot_q + LOAD_SLOT_W'(load_advance) - LOAD_SLOT_W'(job_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_code_q <= '0;
    end else if (load_code_next != load_code_q) begin
      load_code_q <= load_code_next;
    end
  end

  // Position of the head job
  // A clear-only job makes one pass over pairs 0 to (N-1)/2 of its capture, which hold every bin
  // the capture can have written, the wrap register included. Its context was freed at the
  // abort. Usually it is looked up a few cycles later, long before a new run can start. Behind a
  // scrambled drain it can wait longer, but a new N needs a run change, which waits until no
  // buffer is correlating, so a capture that takes the context first has the same N.
  assign head = job_q[0];
  assign head_valid = job_valid_q[0];
  assign first = (step_q == '0);
  assign last = (step_q == head.pair_last);
  assign code_start = first && (pass_q == '0) && !head.clear_only;
  assign single = head.code_length[0] && (pair_q == head.pair_last);
  assign last_pass = (pass_q == head.pass_last);
  assign last_code = (code_q == head.code_last);
  assign job_last = last && (head.clear_only || (last_pass && last_code));

  // Issue conditions
  assign engine = code_start ? next_engine_q : current_engine_q;
  assign chip_count = single ? 2'd1 : 2'd2;
  assign ready_shadow = !code_start || loader_sequencer_shadow_full;
  assign ready_chips = loader_sequencer_feed_count[engine] >= FEED_COUNT_W'(chip_count);
  assign ready_drain = !last || (owed_q <= OWED_W'(OUT_DEPTH));
  assign issue = active_q && head_valid
      && (head.clear_only || (ready_shadow && ready_chips && ready_drain));
  assign issue_lanes = issue && !head.clear_only;
  assign job_pop = issue && job_last;
  assign sequencer_loader_swap = issue_lanes && code_start;

  // Chips for the window shift
  assign chip_a = loader_sequencer_feed_chip[engine][0];
  assign chip_b = single ? CHIP_ZERO : loader_sequencer_feed_chip[engine][1];

  always_comb begin
    sequencer_loader_feed_pop = '0;
    if (issue_lanes) begin
      sequencer_loader_feed_pop[engine] = chip_count;
    end
  end

  // Code sum, counted over the chips of the first pass
  assign value_a = chip_value(chip_a);
  assign value_b = chip_value(chip_b);
  assign chip_sum_next = (code_start ? '0 : chip_sum_q) + CHIP_SUM_W'(value_a)
      + CHIP_SUM_W'(value_b);
  assign code_sum = (pass_q == '0) ? chip_sum_next : code_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_sum_q <= '0;
    end else if (issue_lanes && (pass_q == '0)) begin
      chip_sum_q <= chip_sum_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_sum_q <= '0;
    end else if (issue_lanes && (pass_q == '0) && last) begin
      code_sum_q <= chip_sum_next;
    end
  end

  // Pass descriptor
  assign pass_count = last_pass ? head.tail_count : LANE_COUNT_W'(LANES);
  assign pass_transfers = TRANSFER_W'((pass_count + 1'b1) >> 1);

  always_comb begin
    desc.tag = head.tag;
    desc.code = code_q;
    desc.base = BIN_IDX_W'({pass_q, {LANE_SHIFT{1'b0}}});
    desc.count = pass_count;
    desc.code_last = last_pass;
    desc.capture_last = last_pass && last_code;
    desc.floor_applied = head.floor_removal[code_q]
        && ((code_sum == CHIP_SUM_W'(1)) || (code_sum == -CHIP_SUM_W'(1)));
    desc.floor_negative = code_sum[CHIP_SUM_W-1];
  end

  // Walk codes, passes and steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
      pair_q <= '0;
      pass_q <= '0;
      code_q <= '0;
    end else if (issue) begin
      if (!last) begin
        step_q <= step_q + 1'b1;
        pair_q <= (pair_q == head.pair_last) ? '0 : pair_q + 1'b1;
      end else if (job_last) begin
        step_q <= '0;
        pair_q <= '0;
        pass_q <= '0;
        code_q <= '0;
      end else if (last_pass) begin
        step_q <= '0;
        pair_q <= '0;
        pass_q <= '0;
        code_q <= code_q + 1'b1;
      end else begin
        step_q <= '0;
        pair_q <= PAIR_IDX_W'({pass_q + 1'b1, {(LANE_SHIFT - 1) {1'b0}}});
        pass_q <= pass_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_engine_q <= 1'b0;
      next_engine_q <= 1'b0;
    end else if (sequencer_loader_swap) begin
      current_engine_q <= next_engine_q;
      next_engine_q <= !next_engine_q;
    end
  end

  // Taps owed downstream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if ((issue_lanes && last) || holding_sequencer_tap_fire) begin
      owed_q <= owed_q + ((issue_lanes && last) ? OWED_W'(pass_transfers) : '0)
          - OWED_W'(holding_sequencer_tap_fire);
    end
  end

  // Read request and lane control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_buffer_q <= 1'b0;
      read_pair_q <= '0;
      read_clear_q <= 1'b0;
      read_job_last_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
      if (issue) begin
        read_buffer_q <= head.buffer;
        read_pair_q <= pair_q;
        read_clear_q <= head.clear_only || (last_pass && last_code);
        read_job_last_q <= job_last;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else if (issue_lanes) begin
      ctrl_q.valid <= 1'b1;
      ctrl_q.first <= first;
      ctrl_q.last <= last;
      ctrl_q.code_start <= code_start;
      ctrl_q.single <= single;
      ctrl_q.capture_first_pass <= (code_q == '0) && (pass_q == '0);
      ctrl_q.chip_a <= chip_a;
      ctrl_q.chip_b <= chip_b;
      ctrl_q.desc <= desc;
    end else begin
      ctrl_q.valid <= 1'b0;
    end
  end

  // Release after the last clearing request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q  <= 1'b0;
      release_buffer_q <= 1'b0;
    end else begin
      release_valid_q <= read_valid_q && read_job_last_q;
      if (read_valid_q && read_job_last_q) begin
        release_buffer_q <= read_buffer_q;
      end
    end
  end

  assign postcorr_accumulator_read_valid = read_valid_q;
  assign postcorr_accumulator_read_buffer = read_buffer_q;
  assign postcorr_accumulator_read_pair = read_pair_q;
  assign postcorr_accumulator_read_clear = read_clear_q;
  assign postcorr_accumulator_release_valid = release_valid_q;
  assign postcorr_accumulator_release_buffer = release_buffer_q;
  assign sequencer_lanes_ctrl = ctrl_q;

endmodule
