// First-path estimator: time of arrival of each code's earliest path
//
// The intake squares every tap pair, tracks the code's peak and fills one of two snapshots with
// the half-chip taps around it. Two engine contexts then locate the strongest path, search back
// for an earlier one over the noise threshold and refine both against the pulse shape, sharing
// one multiplier array and one search-back scan. Every code is answered once, in code order, as
// not computed when no snapshot was free, an amplitude overflowed or its noise mean never came.
module tbs_firstpath
  import tbs_pkg::*;
  import tbs_firstpath_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  capture_cfg_t    [CONTEXTS-1:0] control_ctx_cfg,
    input  capture_status_t [CONTEXTS-1:0] control_ctx_status,
    input  logic                           postcorr_firstpath_valid,
    input  tap_pair_t                      postcorr_firstpath_taps,
    input  logic                           compressor_firstpath_noise_valid,
    input  noise_result_t                  compressor_firstpath_noise,
    output logic                           firstpath_readout_valid,
    output toa_result_t                    firstpath_readout_toa
);

  localparam int unsigned SNAP_IDX_W = $clog2(FP_SNAPSHOTS);

  // Intake to snapshots
  logic intake_snapshot_start;
  logic intake_snapshot_write;
  logic intake_snapshot_end;
  logic intake_snapshot_abandon;
  logic intake_capture_end;
  logic [SNAP_IDX_W-1:0] intake_snapshot_target;
  logic [SNAP_IDX_W-1:0] intake_snapshot_abandon_target;
  code_record_t intake_snapshot_record;
  snap_write_t intake_snapshot_lanes;
  stored_tap_t [SNAP_SLOTS-SNAP_AHEAD-1:0] intake_snapshot_window;
  logic snapshot_intake_free;
  logic [SNAP_IDX_W-1:0] snapshot_intake_index;

  // Snapshots
  logic [FP_SNAPSHOTS-1:0] snapshot_free;
  logic [FP_SNAPSHOTS-1:0] snapshot_ready;
  code_record_t [FP_SNAPSHOTS-1:0] snapshot_record;
  logic [FP_SNAPSHOTS-1:0] snapshot_noise_valid;
  logic [FP_SNAPSHOTS-1:0] snapshot_noise_late;
  logic [FP_SNAPSHOTS-1:0][2*TAP_W-1:0] snapshot_noise;
  stored_tap_t [FP_SNAPSHOTS-1:0][WIN_SLOT_TOP:0] snapshot_slots;
  stored_tap_t [FP_SNAPSHOTS-1:0][SCAN_LANES-1:0] snapshot_scan_slots;
  logic [FP_SNAPSHOTS-1:0] engine_snapshot_take;
  logic [FP_SNAPSHOTS-1:0] engine_snapshot_release;
  logic [FP_SNAPSHOTS-1:0] scan_snapshot_shift;

  // Contexts
  logic [FP_CONTEXTS-1:0] engine_context_take;
  logic [SNAP_IDX_W-1:0] engine_take_snapshot;
  logic [FP_CONTEXTS-1:0] context_idle;
  logic [FP_CONTEXTS-1:0][SNAP_IDX_W-1:0] context_snapshot;
  logic [FP_CONTEXTS-1:0] context_release;
  code_record_t [FP_CONTEXTS-1:0] context_record_in;
  stored_tap_t [FP_CONTEXTS-1:0][WIN_SLOT_TOP:0] context_slots_in;
  logic [FP_CONTEXTS-1:0] context_noise_valid_in;
  logic [FP_CONTEXTS-1:0] context_noise_late_in;
  logic [FP_CONTEXTS-1:0][2*TAP_W-1:0] context_noise_in;

  logic [FP_CONTEXTS-1:0] context_array_valid;
  op_info_t [FP_CONTEXTS-1:0] context_array_info;
  logic [FP_CONTEXTS-1:0][AMP_TAPS-1:0][OPERAND_W-1:0] context_array_operand;
  logic [FP_CONTEXTS-1:0][1:0][COEF_W-1:0] context_array_reference;
  logic [FP_CONTEXTS-1:0] array_context_grant;
  logic array_sum_valid;
  op_tag_t array_sum_tag;
  logic [EVAL_TAPS-1:0][Y_W-1:0] array_sum_y;
  logic [1:0][EVAL_W-1:0] array_sum_eval;
  logic array_rem_valid;
  op_tag_t array_rem_tag;
  logic [WIN_TAPS-1:0][REM_W-1:0] array_rem_value;
  logic array_amp_valid;
  op_tag_t array_amp_tag;
  logic [AMP_W-1:0] array_amp_value;
  logic array_amp_overflow;

  logic [FP_CONTEXTS-1:0] context_scan_valid;
  logic [FP_CONTEXTS-1:0][SHIFT_W-1:0] context_scan_shift;
  logic [FP_CONTEXTS-1:0][1:0] context_scan_lane;
  logic [FP_CONTEXTS-1:0][SEARCH_REACH_W-1:0] context_scan_reach;
  logic [FP_CONTEXTS-1:0][SIZE_W-1:0] context_scan_size;
  logic [FP_CONTEXTS-1:0][15:0] context_scan_factor;
  logic [FP_CONTEXTS-1:0][2*TAP_W-1:0] context_scan_noise;
  norm_tap_t [FP_CONTEXTS-1:0] context_scan_peak;
  other_tap_t [FP_CONTEXTS-1:0][WIN_TAPS-1:0] context_scan_residual;
  logic [FP_CONTEXTS-1:0][SNAP_IDX_W-1:0] context_scan_snapshot;
  logic [FP_CONTEXTS-1:0] scan_context_grant;
  logic scan_context_done;
  logic scan_context_ctx;
  logic scan_context_found;
  logic [DIST_W-1:0] scan_context_dist;
  norm_tap_t [WIN_TAPS-1:0] scan_context_window;

  logic [FP_CONTEXTS-1:0] context_result_valid;
  toa_result_t [FP_CONTEXTS-1:0] context_result;
  logic [FP_CONTEXTS-1:0] engine_result_taken;

  logic intake_order_valid;
  order_entry_t intake_order_entry;

  tbs_firstpath_intake u_intake (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .control_ctx_cfg               (control_ctx_cfg),
      .control_ctx_status            (control_ctx_status),
      .postcorr_firstpath_valid      (postcorr_firstpath_valid),
      .postcorr_firstpath_taps       (postcorr_firstpath_taps),
      .snapshot_intake_free          (snapshot_intake_free),
      .snapshot_intake_index         (snapshot_intake_index),
      .intake_snapshot_start         (intake_snapshot_start),
      .intake_snapshot_write         (intake_snapshot_write),
      .intake_snapshot_end           (intake_snapshot_end),
      .intake_snapshot_abandon       (intake_snapshot_abandon),
      .intake_capture_end            (intake_capture_end),
      .intake_snapshot_target        (intake_snapshot_target),
      .intake_snapshot_abandon_target(intake_snapshot_abandon_target),
      .intake_order_valid            (intake_order_valid),
      .intake_order_entry            (intake_order_entry),
      .intake_snapshot_record        (intake_snapshot_record),
      .intake_snapshot_lanes         (intake_snapshot_lanes),
      .intake_snapshot_window        (intake_snapshot_window)
  );

  // Snapshot allocation: the lowest free one
  // Codes of other captures may hold only two snapshots when a code arrives. The rest are kept
  // for the later codes of one capture, so that a capture alone in the estimator gets every code
  // answered while a stream of captures waits no longer than with two snapshots.
  logic [FP_SNAPSHOTS-1:0] snapshot_current_q;
  logic [FP_SNAPSHOTS-1:0] snapshot_other;
  logic [SNAP_IDX_W:0] snapshot_other_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_current_q <= '0;
    end else begin
      for (int s = 0; s < int'(FP_SNAPSHOTS); s++) begin
        if (intake_snapshot_start && intake_snapshot_target == SNAP_IDX_W'(s)) begin
          snapshot_current_q[s] <= 1'b1;
        end else if (intake_capture_end) begin
          snapshot_current_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    snapshot_other = ~snapshot_free & ~snapshot_current_q;
    snapshot_other_count = '0;
    for (int s = 0; s < int'(FP_SNAPSHOTS); s++) begin
      snapshot_other_count = snapshot_other_count + (SNAP_IDX_W + 1)'(snapshot_other[s]);
    end
    snapshot_intake_free = (|snapshot_free)
        && (snapshot_other_count < (SNAP_IDX_W + 1)'(FP_SHARED_SNAPSHOTS));
    snapshot_intake_index = '0;
    for (int s = int'(FP_SNAPSHOTS) - 1; s >= 0; s--) begin
      if (snapshot_free[s]) begin
        snapshot_intake_index = SNAP_IDX_W'(s);
      end
    end
  end

  // Noise means, delayed as far as the taps
  // A noise mean follows its own code's last tap, and a snapshot takes one only once that tap
  // has passed the intake. An older code's late mean with the same tag and slot then never
  // lands in a newer code's snapshot, because the newer code is still streaming when it comes.
  logic [INTAKE_STAGES-1:0] noise_valid_q;
  noise_result_t [INTAKE_STAGES-1:0] noise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_valid_q <= '0;
    end else begin
      noise_valid_q <= {noise_valid_q[INTAKE_STAGES-2:0], compressor_firstpath_noise_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (compressor_firstpath_noise_valid) begin
      noise_q[0] <= compressor_firstpath_noise;
    end
    for (int d = 1; d < int'(INTAKE_STAGES); d++) begin
      if (noise_valid_q[d-1]) begin
        noise_q[d] <= noise_q[d-1];
      end
    end
  end

  for (genvar s = 0; s < int'(FP_SNAPSHOTS); s++) begin : g_snapshot
    logic targeted;

    assign targeted = (intake_snapshot_target == SNAP_IDX_W'(s));

    tbs_firstpath_snapshot u_snapshot (
        .clk(clk),
        .rst_n(rst_n),
        .intake_start(intake_snapshot_start && targeted),
        .intake_write(intake_snapshot_write && targeted),
        .intake_end(intake_snapshot_end && targeted),
        .intake_abandon                  (intake_snapshot_abandon
                                        && intake_snapshot_abandon_target == SNAP_IDX_W'(s)),
        .intake_record(intake_snapshot_record),
        .intake_lanes(intake_snapshot_lanes),
        .intake_window(intake_snapshot_window),
        .compressor_firstpath_noise_valid(noise_valid_q[INTAKE_STAGES-1]),
        .compressor_firstpath_noise(noise_q[INTAKE_STAGES-1]),
        .engine_take(engine_snapshot_take[s]),
        .engine_release(engine_snapshot_release[s]),
        .engine_scan_shift(scan_snapshot_shift[s]),
        .snapshot_free(snapshot_free[s]),
        .snapshot_ready(snapshot_ready[s]),
        .snapshot_record(snapshot_record[s]),
        .snapshot_noise_valid(snapshot_noise_valid[s]),
        .snapshot_noise_late(snapshot_noise_late[s]),
        .snapshot_noise(snapshot_noise[s]),
        .snapshot_slots(snapshot_slots[s])
    );

    assign snapshot_scan_slots[s] = snapshot_slots[s][SCAN_LANES-1:0];
  end

  // Age order: a snapshot started later and a context taken later are the younger
  // snapshot_older_q[a][b] is set while snapshot a was started before snapshot b.
  logic [FP_SNAPSHOTS-1:0][FP_SNAPSHOTS-1:0] snapshot_older_q;
  logic older_context_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_older_q <= '0;
      older_context_q  <= 1'b0;
    end else begin
      if (intake_snapshot_start) begin
        for (int s = 0; s < int'(FP_SNAPSHOTS); s++) begin
          if (intake_snapshot_target == SNAP_IDX_W'(s)) begin
            snapshot_older_q[s] <= '0;
          end else begin
            snapshot_older_q[s][intake_snapshot_target] <= 1'b1;
          end
        end
      end
      if (|engine_context_take) begin
        older_context_q <= !engine_context_take[1];
      end
    end
  end

  // Complete snapshots go to an idle context, the oldest snapshot first
  logic take_any;
  logic take_context;
  logic [FP_SNAPSHOTS-1:0] snapshot_oldest_ready;

  always_comb begin
    for (int s = 0; s < int'(FP_SNAPSHOTS); s++) begin
      snapshot_oldest_ready[s] = snapshot_ready[s];
      for (int a = 0; a < int'(FP_SNAPSHOTS); a++) begin
        if (a != s && snapshot_ready[a] && snapshot_older_q[a][s]) begin
          snapshot_oldest_ready[s] = 1'b0;
        end
      end
    end
    engine_take_snapshot = '0;
    for (int s = int'(FP_SNAPSHOTS) - 1; s >= 0; s--) begin
      if (snapshot_oldest_ready[s]) begin
        engine_take_snapshot = SNAP_IDX_W'(s);
      end
    end
    take_any = (|snapshot_ready) && (|context_idle);
    take_context = context_idle[0] ? 1'b0 : 1'b1;
    engine_context_take = '0;
    engine_context_take[take_context] = take_any;
    engine_snapshot_take = '0;
    engine_snapshot_take[engine_take_snapshot] = take_any;
  end

  always_comb begin
    engine_snapshot_release = '0;
    for (int c = 0; c < int'(FP_CONTEXTS); c++) begin
      if (context_release[c]) begin
        engine_snapshot_release[context_snapshot[c]] = 1'b1;
      end
    end
  end

  for (genvar c = 0; c < int'(FP_CONTEXTS); c++) begin : g_context
    logic [SNAP_IDX_W-1:0] source;

    assign source = engine_context_take[c] ? engine_take_snapshot : context_snapshot[c];
    assign context_record_in[c] = snapshot_record[source];
    assign context_slots_in[c] = snapshot_slots[source];
    assign context_noise_valid_in[c] = snapshot_noise_valid[source];
    assign context_noise_late_in[c] = snapshot_noise_late[source];
    assign context_noise_in[c] = snapshot_noise[source];
    assign context_scan_snapshot[c] = context_snapshot[c];

    tbs_firstpath_context #(
        .CTX_ID(c[0])
    ) u_context (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .engine_take            (engine_context_take[c]),
        .engine_snapshot        (engine_take_snapshot),
        .snapshot_record        (context_record_in[c]),
        .snapshot_slots         (context_slots_in[c]),
        .snapshot_noise_valid   (context_noise_valid_in[c]),
        .snapshot_noise_late    (context_noise_late_in[c]),
        .snapshot_noise         (context_noise_in[c]),
        .context_idle           (context_idle[c]),
        .context_snapshot       (context_snapshot[c]),
        .context_release        (context_release[c]),
        .context_array_valid    (context_array_valid[c]),
        .context_array_info     (context_array_info[c]),
        .context_array_operand  (context_array_operand[c]),
        .context_array_reference(context_array_reference[c]),
        .array_context_grant    (array_context_grant[c]),
        .array_sum_valid        (array_sum_valid),
        .array_sum_tag          (array_sum_tag),
        .array_sum_y            (array_sum_y),
        .array_sum_eval         (array_sum_eval),
        .array_rem_valid        (array_rem_valid),
        .array_rem_tag          (array_rem_tag),
        .array_rem_value        (array_rem_value),
        .array_amp_valid        (array_amp_valid),
        .array_amp_tag          (array_amp_tag),
        .array_amp_value        (array_amp_value),
        .array_amp_overflow     (array_amp_overflow),
        .context_scan_valid     (context_scan_valid[c]),
        .context_scan_shift     (context_scan_shift[c]),
        .context_scan_lane      (context_scan_lane[c]),
        .context_scan_reach     (context_scan_reach[c]),
        .context_scan_size      (context_scan_size[c]),
        .context_scan_factor    (context_scan_factor[c]),
        .context_scan_noise     (context_scan_noise[c]),
        .context_scan_peak      (context_scan_peak[c]),
        .context_scan_residual  (context_scan_residual[c]),
        .scan_context_grant     (scan_context_grant[c]),
        .scan_context_done      (scan_context_done),
        .scan_context_ctx       (scan_context_ctx),
        .scan_context_found     (scan_context_found),
        .scan_context_dist      (scan_context_dist),
        .scan_context_window    (scan_context_window),
        .context_result_valid   (context_result_valid[c]),
        .context_result         (context_result[c]),
        .engine_result_taken    (engine_result_taken[c])
    );
  end

  tbs_firstpath_array u_array (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .context_array_valid    (context_array_valid),
      .context_array_info     (context_array_info),
      .context_array_operand  (context_array_operand),
      .context_array_reference(context_array_reference),
      .engine_array_older     (older_context_q),
      .array_context_grant    (array_context_grant),
      .array_sum_valid        (array_sum_valid),
      .array_sum_tag          (array_sum_tag),
      .array_sum_y            (array_sum_y),
      .array_sum_eval         (array_sum_eval),
      .array_rem_valid        (array_rem_valid),
      .array_rem_tag          (array_rem_tag),
      .array_rem_value        (array_rem_value),
      .array_amp_valid        (array_amp_valid),
      .array_amp_tag          (array_amp_tag),
      .array_amp_value        (array_amp_value),
      .array_amp_overflow     (array_amp_overflow)
  );

  tbs_firstpath_scan u_scan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .context_scan_valid   (context_scan_valid),
      .context_scan_snapshot(context_scan_snapshot),
      .context_scan_shift   (context_scan_shift),
      .context_scan_lane    (context_scan_lane),
      .context_scan_reach   (context_scan_reach),
      .context_scan_size    (context_scan_size),
      .context_scan_factor  (context_scan_factor),
      .context_scan_noise   (context_scan_noise),
      .context_scan_peak    (context_scan_peak),
      .context_scan_residual(context_scan_residual),
      .engine_scan_older    (older_context_q),
      .scan_context_grant   (scan_context_grant),
      .snapshot_scan_slots  (snapshot_scan_slots),
      .scan_snapshot_shift  (scan_snapshot_shift),
      .scan_context_done    (scan_context_done),
      .scan_context_ctx     (scan_context_ctx),
      .scan_context_found   (scan_context_found),
      .scan_context_dist    (scan_context_dist),
      .scan_context_window  (scan_context_window)
  );

  // Results in code order: a code without a snapshot is answered when it reaches the head of
  // the order, a kept code once its context has finished
  logic order_valid;
  logic order_pop;
  logic [$bits(order_entry_t)-1:0] order_data;
  order_entry_t order_head;
  // The order holds every code from its last tap until its answer leaves, at most 1,200 cycles
  // at one code in eight cycles, so its room and fill level are for the checker alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic order_push_ready;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tbs_fifo #(
      .WIDTH($bits(order_entry_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(intake_order_valid),
      .push_ready(order_push_ready),
      .push_data (intake_order_entry),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_data),
      .count     (order_count)
  );

  assign order_head = order_entry_t'(order_data);

  logic [FP_CONTEXTS-1:0] result_match;
  logic result_ctx;

  // Control can give a tag to a new capture a few captures after the last one, while answers
  // can take 1,200 cycles, so both contexts can hold codes of one tag and slot. Codes enter the
  // contexts in order, so the head's code is the older context's one, and a result matches
  // only there or where the other context is idle.
  always_comb begin
    for (int c = 0; c < int'(FP_CONTEXTS); c++) begin
      result_match[c] = context_result_valid[c] && (context_result[c].tag == order_head.tag)
          && (context_result[c].code == order_head.code)
          && (context_idle[1-c] || (older_context_q == c[0]));
    end
    result_ctx = result_match[1];
    order_pop = order_valid && (!order_head.kept || (|result_match));
    engine_result_taken = (order_valid && order_head.kept) ? result_match : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      firstpath_readout_valid <= 1'b0;
    end else begin
      firstpath_readout_valid <= order_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (order_pop) begin
      if (order_head.kept) begin
        firstpath_readout_toa <= context_result[result_ctx];
      end else begin
        firstpath_readout_toa <= '{
            tag: order_head.tag,
            code: order_head.code,
            computed: 1'b0,
            toa: '0
        };
      end
    end
  end

endmodule
