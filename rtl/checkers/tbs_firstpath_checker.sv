// Assertions for tbs_firstpath
module tbs_firstpath_checker
  import tbs_pkg::*;
  import tbs_firstpath_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic postcorr_firstpath_valid,
    input logic [BIN_IDX_W-1:0] postcorr_firstpath_index,
    input logic firstpath_readout_valid,
    input toa_result_t firstpath_readout_toa,
    input logic intake_snapshot_start,
    input logic intake_snapshot_write,
    input logic [$clog2(FP_SNAPSHOTS)-1:0] intake_snapshot_target,
    input logic [FP_SNAPSHOTS-1:0] snapshot_free,
    input logic [FP_SNAPSHOTS-1:0] snapshot_ready,
    input logic [FP_SNAPSHOTS-1:0] engine_snapshot_take,
    input logic [FP_SNAPSHOTS-1:0] engine_snapshot_release,
    input logic [FP_SNAPSHOTS-1:0] scan_snapshot_shift,
    input logic [FP_CONTEXTS-1:0] context_idle,
    input logic [FP_CONTEXTS-1:0] context_holds,
    input logic [FP_CONTEXTS-1:0][$clog2(FP_SNAPSHOTS)-1:0] context_snapshot,
    input logic [FP_CONTEXTS-1:0] engine_context_take,
    input logic [FP_CONTEXTS-1:0] context_array_valid,
    input logic [FP_CONTEXTS-1:0] array_context_grant,
    input logic [FP_CONTEXTS-1:0] context_scan_valid,
    input logic [FP_CONTEXTS-1:0] scan_context_grant,
    input logic [FP_CONTEXTS-1:0] context_result_valid,
    input logic [FP_CONTEXTS-1:0] engine_result_taken,
    input logic intake_snapshot_abandon,
    input logic [FP_SNAPSHOTS-1:0] snapshot_replaying,
    input logic [FP_SNAPSHOTS-1:0] snapshot_folding,
    input logic [FP_CONTEXTS-1:0][REM_IMAGES-1:0] context_images,
    input logic [FP_CONTEXTS-1:0] context_fail,
    input logic scan_context_done,
    input logic scan_context_found,
    input logic intake_first,
    input logic [CODE_LEN_W-1:0] intake_length,
    input logic snapshot_intake_free,
    input logic intake_order_valid,
    input logic order_push_ready,
    input logic postcorr_firstpath_scrambled,
    input logic postcorr_firstpath_code_last,
    input logic postcorr_firstpath_upper_valid,
    input logic [FP_CONTEXTS-1:0] context_line,
    input logic [FP_CONTEXTS-1:0][HALF_IDX_W-1:0] context_peak,
    input logic [FP_CONTEXTS-1:0][WINDOW_W-1:0] context_window,
    input logic [FP_CONTEXTS-1:0][SEARCH_REACH_W-1:0] context_scan_reach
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

  // Known controls
  control_known_a :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {
        postcorr_firstpath_valid,
        firstpath_readout_valid,
        snapshot_free,
        snapshot_ready,
        context_idle,
        context_holds,
        array_context_grant,
        scan_context_grant
      }
  ))
  else $error("tbs_firstpath: unknown control");

  result_known_a :
  assert property (@(posedge clk) disable iff (!armed) firstpath_readout_valid |-> !$isunknown(
      firstpath_readout_toa
  ))
  else $error("tbs_firstpath: unknown TOA while valid");

  // Checked from the first reset the checker has seen. A reset that is already low when the
  // simulation starts has had no falling edge, so the flops only take it at a clock edge.
  idle_in_reset_a :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !firstpath_readout_valid)
  else $error("tbs_firstpath: result during reset");

  // Tap pairs start at an even tap
  pair_aligned_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_firstpath_valid |-> !postcorr_firstpath_index[0])
  else $error("tbs_firstpath: tap pair at an odd index");

  // Snapshot ownership: the intake starts only a free snapshot and writes only its own
  start_free_a :
  assert property (@(posedge clk) disable iff (!armed)
      intake_snapshot_start |-> snapshot_free[intake_snapshot_target])
  else $error("tbs_firstpath: intake started a snapshot in use");

  write_owned_a :
  assert property (@(posedge clk) disable iff (!armed)
      intake_snapshot_write && !intake_snapshot_start |-> !snapshot_free[intake_snapshot_target]
      && !snapshot_ready[intake_snapshot_target])
  else $error("tbs_firstpath: intake wrote a snapshot it does not own");

  take_ready_a :
  assert property (@(posedge clk) disable iff (!armed)
      (engine_snapshot_take & ~snapshot_ready) == '0)
  else $error("tbs_firstpath: engine took a snapshot that is not complete");

  take_one_a :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      engine_snapshot_take
  ) && $onehot0(
      engine_context_take
  ) && ($countones(
      engine_snapshot_take
  ) == $countones(
      engine_context_take
  )))
  else $error("tbs_firstpath: snapshot and context taken out of step");

  take_idle_a :
  assert property (@(posedge clk) disable iff (!armed) (engine_context_take & ~context_idle) == '0)
  else $error("tbs_firstpath: busy context given a snapshot");

  release_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      (engine_snapshot_release & (snapshot_free | snapshot_ready)) == '0)
  else $error("tbs_firstpath: release of a snapshot no context holds");

  shift_held_a :
  assert property (@(posedge clk) disable iff (!armed)
      (scan_snapshot_shift & (snapshot_free | snapshot_ready)) == '0)
  else $error("tbs_firstpath: scan shifted a snapshot no context holds");

  exclusive_hold_a :
  assert property (@(posedge clk) disable iff (!armed)
      context_holds[0] && context_holds[1] |-> context_snapshot[0] != context_snapshot[1])
  else $error("tbs_firstpath: two contexts hold one snapshot");

  // Shared array, scan and output: one grant at a time, only to a requester
  array_grant_a :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      array_context_grant
  ) && ((array_context_grant & ~context_array_valid) == '0) &&
      ((|context_array_valid) == (|array_context_grant)))
  else $error("tbs_firstpath: array grant");

  scan_grant_a :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      scan_context_grant
  ) && ((scan_context_grant & ~context_scan_valid) == '0))
  else $error("tbs_firstpath: scan grant");

  result_grant_a :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      engine_result_taken
  ) && ((engine_result_taken & ~context_result_valid) == '0))
  else $error("tbs_firstpath: result grant");

  // Every request is served: the older context issues at most four micro-ops in a row
  for (genvar c = 0; c < int'(FP_CONTEXTS); c++) begin : g_served
    array_served_a :
    assert property (@(posedge clk) disable iff (!armed)
        not ((context_array_valid[c] && !array_context_grant[c]) [* 8]))
    else $error("tbs_firstpath: array request starved");
  end

  // Coverage of the shared resources
  both_busy_c :
  cover property (@(posedge clk) disable iff (!armed) context_idle == '0);
  array_clash_c :
  cover property (@(posedge clk) disable iff (!armed) &context_array_valid);
  snapshots_full_c :
  cover property (@(posedge clk) disable iff (!armed)
      snapshot_free == '0 && intake_snapshot_start == 1'b0 && postcorr_firstpath_valid
      && postcorr_firstpath_index == '0);

  // Room is the only reason to refuse a code of 15 chips or more
  room_kept_a :
  assert property (@(posedge clk) disable iff (!armed)
      intake_first && intake_length >= CODE_LEN_W'(CODE_MIN) && snapshot_intake_free
      |-> intake_snapshot_start)
  else $error("tbs_firstpath: code refused with a snapshot free");

  room_refused_c :
  cover property (@(posedge clk) disable iff (!armed)
      intake_first && intake_length >= CODE_LEN_W'(CODE_MIN) && !snapshot_intake_free);

  // The order queue holds every code whose answer has not left, so it never refuses one
  order_room_a :
  assert property (@(posedge clk) disable iff (!armed) intake_order_valid |-> order_push_ready)
  else $error("tbs_firstpath: result order full, more than %0d codes outstanding", ORDER_DEPTH);

  // Rare paths: a late peak's replay, a code cut off, a context giving up, a scan with no candidate
  replay_c :
  cover property (@(posedge clk) disable iff (!armed) |snapshot_replaying);

  // Short codes: a snapshot folded into the working slots, a removal reaching a window through
  // two or three images
  fold_c :
  cover property (@(posedge clk) disable iff (!armed) |snapshot_folding);
  for (genvar c = 0; c < int'(FP_CONTEXTS); c++) begin : g_images
    images_c :
    cover property (@(posedge clk) disable iff (!armed) $countones(context_images[c]) >= 2);
    images_three_c :
    cover property (@(posedge clk) disable iff (!armed) $countones(context_images[c]) == 3);
  end
  // Scrambled windows: 32 whole tap pairs, and a search back that never passes the first tap
  scrambled_window_pairs_a :
  assert property (@(posedge clk) disable iff (!armed)
      postcorr_firstpath_valid && postcorr_firstpath_scrambled && postcorr_firstpath_code_last
      |-> postcorr_firstpath_index == BIN_IDX_W'(LIVE_LANES - 2) && postcorr_firstpath_upper_valid)
  else $error("tbs_firstpath: scrambled window ends at pair %0d", postcorr_firstpath_index);

  for (genvar c = 0; c < int'(FP_CONTEXTS); c++) begin : g_line
    line_reach_a :
    assert property (@(posedge clk) disable iff (!armed)
        context_scan_valid[c] && context_line[c]
        |-> HALF_IDX_W'(context_scan_reach[c]) <= context_peak[c])
    else $error("tbs_firstpath: scrambled search back reaches before tap 0");

    line_reach_cut_c :
    cover property (@(posedge clk) disable iff (!armed)
        scan_context_grant[c] && context_line[c]
        && context_scan_reach[c] < {context_window[c], 1'b0});
  end

  abandon_c :
  cover property (@(posedge clk) disable iff (!armed) intake_snapshot_abandon);
  context_fail_c :
  cover property (@(posedge clk) disable iff (!armed) |context_fail);
  scan_empty_c :
  cover property (@(posedge clk) disable iff (!armed) scan_context_done && !scan_context_found);

endmodule
