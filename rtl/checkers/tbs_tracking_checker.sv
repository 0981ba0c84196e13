// Assertions for tbs_tracking: stream contracts, buffers, the vector schedule and the outputs
module tbs_tracking_checker
  import tbs_pkg::*;
  import tbs_tracking_pkg::*;
(
    // Configurations come whole, and the checker reads only a few of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                   clk,
    input logic                                   rst_n,
    input run_cfg_t                               control_run_cfg,
    input logic                                   control_tracking_enable,
    input logic                                   control_ingress_run_start,
    input track_chip_t   [        CHIP_LANES-1:0] resampler_tracking_chip,
    input logic          [                   1:0] tracking_codegen_take,
    input logic                                   codegen_tracking_valid,
    input logic                                   tracking_derotator_update,
    input logic                                   tracking_resampler_update,
    input prompt_power_t                          tracking_acquisition_prompt,
    input logic                                   clear,
    input logic                                   started,
    input track_chip_t   [        CHIP_LANES-1:0] stream_chip,
    input logic          [        CHIP_LANES-1:0] lane_write,
    input logic          [                   5:0] chip_count,
    input logic          [                   2:0] write_count,
    input logic          [                   2:0] read_count,
    input logic                                   period_valid,
    input logic                                   flush,
    input logic          [                   3:0] queue_count,
    input logic                                   queue_push,
    input logic                                   queue_pop,
    input logic                                   fll_new_vector,
    input logic                                   fll_pending,
    input logic                                   fll_issue,
    input logic                                   update_new_vectors,
    input logic          [                   2:0] update_pending,
    input logic          [                   2:0] update_issue,
    input logic                                   result_valid,
    input vector_kind_e                           result_tag,
    input logic                                   fll_apply,
    input logic                                   update_apply,
    input logic                                   pattern,
    input logic                                   period_scrambled,
    input logic                                   period_open,
    input logic                                   block_pop,
    input logic                                   fll_done,
    input logic                                   fll_hold,
    input logic                                   head_known,
    input logic                                   head_withheld,
    input logic                                   verdict_valid,
    input logic          [PERIOD_QUEUE_DEPTH-1:0] entry_match
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Checks begin at the first reset
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic armed;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  localparam int unsigned PERIOD_SPACING = 5;

  logic tracking_mode;

  assign tracking_mode = control_run_cfg.mode == MODE_TRACKING;

  // Chip stream
  lanes_in_order_a :
  assert property (@(posedge clk) disable iff (!armed)
      (!resampler_tracking_chip[1].valid || resampler_tracking_chip[0].valid)
      && (!resampler_tracking_chip[2].valid || resampler_tracking_chip[1].valid))
  else $error("tbs_tracking: chip lanes are not filled from lane 0");

  for (genvar lane = 0; lane < CHIP_LANES; lane++) begin : g_lane
    chip_range_a :
    assert property (@(posedge clk) disable iff (!armed)
        resampler_tracking_chip[lane].valid |->
        resampler_tracking_chip[lane].ontime.i >= CHIP_W'(CHIP_MIN)
        && resampler_tracking_chip[lane].ontime.q >= CHIP_W'(CHIP_MIN)
        && resampler_tracking_chip[lane].midchip.i >= CHIP_W'(CHIP_MIN)
        && resampler_tracking_chip[lane].midchip.q >= CHIP_W'(CHIP_MIN))
    else $error("tbs_tracking: chip value below the chip range");
  end

  // Code phases of the chips taken in must follow on from phase 0
  logic [ BIN_IDX_W-1:0] expected_phase_q;
  logic [ BIN_IDX_W-1:0] lane_phase       [CHIP_LANES];
  logic [CHIP_LANES-1:0] phase_ok;

  always_comb begin
    logic [BIN_IDX_W-1:0] phase;
    phase = started ? expected_phase_q : '0;
    for (int lane = 0; lane < CHIP_LANES; lane++) begin
      lane_phase[lane] = phase;
      phase_ok[lane]   = !lane_write[lane] || stream_chip[lane].code_phase == phase;
      if (lane_write[lane]) begin
        phase = phase == BIN_IDX_W'(control_run_cfg.code_length - 1) ? '0 : phase + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_phase_q <= '0;
    end else if (lane_write != '0) begin
      expected_phase_q <= lane_phase[CHIP_LANES-1] + BIN_IDX_W'(lane_write[CHIP_LANES-1]);
      if (lane_write[CHIP_LANES-1]
          && lane_phase[CHIP_LANES-1] == BIN_IDX_W'(control_run_cfg.code_length - 1)) begin
        expected_phase_q <= '0;
      end
    end
  end

  code_phase_a :
  assert property (@(posedge clk) disable iff (!armed) &phase_ok)
  else $error("tbs_tracking: a chip taken in does not continue the code phase");

  // Replica stream and chip FIFO
  take_needs_valid_a :
  assert property (@(posedge clk) disable iff (!armed)
      !codegen_tracking_valid |-> tracking_codegen_take == '0)
  else $error("tbs_tracking: replica chips taken while the engine is not valid");

  chip_fifo_room_a :
  assert property (@(posedge clk) disable iff (!armed)
      clear || chip_count + 6'(write_count) - 6'(read_count) <= 6'(CHIP_FIFO_DEPTH))
  else $error("tbs_tracking: chip FIFO overflow");

  // The vector schedule rests on periods being at least five cycles apart
  period_spacing_a :
  assert property (@(posedge clk) disable iff (!armed)
      period_valid |=> !period_valid [* (PERIOD_SPACING - 1)])
  else $error("tbs_tracking: two periods closer than %0d cycles", PERIOD_SPACING);

  // Period queue
  queue_room_a :
  assert property (@(posedge clk) disable iff (!armed)
      flush || !queue_push || queue_pop || queue_count < 4'(PERIOD_QUEUE_DEPTH))
  else $error("tbs_tracking: period queue overflow");

  queue_pop_a :
  assert property (@(posedge clk) disable iff (!armed) flush || !queue_pop || queue_count != '0)
  else $error("tbs_tracking: period queue popped while empty");

  // Discriminator inputs are used before they are replaced
  fll_vector_kept_a :
  assert property (@(posedge clk) disable iff (!armed)
      !flush && fll_new_vector |-> (!fll_pending || fll_issue))
  else $error("tbs_tracking: FLL vector replaced before it reached the CORDIC");

  update_vectors_kept_a :
  assert property (@(posedge clk) disable iff (!armed)
      !flush && update_new_vectors |-> (update_pending & ~update_issue) == '0)
  else $error("tbs_tracking: update vectors replaced before they reached the CORDIC");

  // Prompt, early and late results of one update arrive in that order with nothing between
  logic [1:0] update_order_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_order_q <= '0;
    end else if (flush) begin
      update_order_q <= '0;
    end else if (result_valid && result_tag != VECTOR_FLL) begin
      update_order_q <= result_tag == VECTOR_LATE ? 2'd0 : 2'(result_tag);
    end
  end

  update_order_a :
  assert property (@(posedge clk) disable iff (!armed)
      !flush && result_valid && result_tag != VECTOR_FLL
      |-> 2'(result_tag) == update_order_q + 2'd1)
  else $error("tbs_tracking: update results out of order");

  frequency_single_a :
  assert property (@(posedge clk) disable iff (!armed) !(fll_apply && update_apply))
  else $error("tbs_tracking: FLL and PLL moved F in the same cycle");

  // Coasting and withheld periods
  // A period that touched a scrambled capture gives no prompt power, no FLL vector and no
  // queue entry, so no correction can come from it.
  scrambled_held_out_a :
  assert property (@(posedge clk) disable iff (!armed)
      period_valid && period_scrambled |-> !period_open)
  else $error("tbs_tracking: a scrambled period went on to the loops");

  withheld_not_summed_a :
  assert property (@(posedge clk) disable iff (!armed) block_pop |-> !head_withheld)
  else $error("tbs_tracking: a withheld period was summed into an update block");

  verdict_before_block_a :
  assert property (@(posedge clk) disable iff (!armed)
      !flush && pattern && block_pop |-> head_known)
  else $error("tbs_tracking: a period joined an update block before its verdict");

  // The verdict of an FLL period must come before its CORDIC result, or a miss would move F
  verdict_before_fll_a :
  assert property (@(posedge clk) disable iff (!armed) !flush && pattern && fll_done |-> head_known)
  else $error("tbs_tracking: an FLL result came before its period's verdict");

  fll_hold_a :
  assert property (@(posedge clk) disable iff (!armed) fll_done && fll_hold |=> !fll_apply)
  else $error("tbs_tracking: an FLL result across a withheld or scrambled period moved F");

  verdict_single_a :
  assert property (@(posedge clk) disable iff (!armed) verdict_valid |-> $onehot0(entry_match))
  else $error("tbs_tracking: a verdict matched two queued periods");

  // Outputs
  shared_reference_quiet_a :
  assert property (@(posedge clk) disable iff (!armed)
      !tracking_mode |-> !tracking_derotator_update && !tracking_resampler_update
      && !tracking_acquisition_prompt.valid && tracking_codegen_take == '0)
  else $error("tbs_tracking: activity in shared-reference mode");

  disabled_quiet_a :
  assert property (@(posedge clk) disable iff (!armed)
      !control_tracking_enable && !control_ingress_run_start
      |-> !tracking_derotator_update && !tracking_resampler_update
      && !tracking_acquisition_prompt.valid)
  else $error("tbs_tracking: update or prompt power while disabled");

  resampler_with_derotator_a :
  assert property (@(posedge clk) disable iff (!armed)
      tracking_resampler_update |-> tracking_derotator_update)
  else $error("tbs_tracking: a DLL update without its PLL update");

endmodule
