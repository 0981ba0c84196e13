// Code window loader for the post-correlator
//
// A code's window must start as c[1], c[0], c[N-1], ..., so an engine restarted at chip 0 runs
// through N+2 chips into the shadow window and then stands at c[2], exactly where the window
// continues. The two stream engines (engine 0 on the code generator's main port, engine 1 on
// its shadow port) therefore take turns. The engine that filled the shadow window for a code
// feeds that code's chips through its own chip queue for all its passes, while the other is
// restarted and fills the shadow window for the next code, which the sequencer swaps into the
// handover register at that code's first request. A flush takes back the youngest load, the
// speculative one, with its engine and fill, and with its queue only once that fill is done,
// because until then the queue may still feed the engine's previous code.
module tbs_postcorr_codeload
  import tbs_pkg::*;
  import tbs_postcorr_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          sequencer_loader_valid,
    input  logic       [SLOT_IDX_W-1:0]                   sequencer_loader_code,
    input  logic       [CODE_LEN_W-1:0]                   sequencer_loader_length,
    input  logic       [    PASS_W-1:0]                   sequencer_loader_pass_last,
    output logic                                          loader_sequencer_accept,
    input  logic                                          sequencer_loader_flush,
    output logic                                          loader_sequencer_shadow_full,
    input  logic                                          sequencer_loader_swap,
    output logic       [   ENGINES-1:0][FEED_COUNT_W-1:0] loader_sequencer_feed_count,
    output code_chip_e [   ENGINES-1:0][             1:0] loader_sequencer_feed_chip,
    input  logic       [   ENGINES-1:0][             1:0] sequencer_loader_feed_pop,
    output code_chip_e [    WINDOW-1:0]                   loader_lanes_handover,
    output logic       [   ENGINES-1:0]                   loader_codegen_restart,
    output logic       [   ENGINES-1:0][  SLOT_IDX_W-1:0] loader_codegen_slot,
    output logic       [   ENGINES-1:0][             1:0] loader_codegen_take,
    input  code_chip_e [   ENGINES-1:0][  CHIP_LANES-1:0] codegen_loader_chip,
    input  logic       [   ENGINES-1:0]                   codegen_loader_valid
);

  logic                                          restart_engine_q;
  logic                                          fill_engine_q;
  logic       [   ENGINES-1:0]                   loaded_q;
  logic       [   ENGINES-1:0][      FILL_W-1:0] fill_left_q;
  logic       [   ENGINES-1:0][  CODE_LEN_W-1:0] length_q;
  logic       [   ENGINES-1:0][      PASS_W-1:0] pass_last_q;
  logic                                          shadow_full_q;
  code_chip_e [    WINDOW-1:0]                   shadow_q;
  code_chip_e [    WINDOW-1:0]                   shadow_next;
  code_chip_e [    WINDOW-1:0]                   handover_q;
  logic       [   ENGINES-1:0][  CODE_LEN_W-1:0] feed_chips_q;
  logic       [   ENGINES-1:0][PASS_COUNT_W-1:0] feed_passes_q;
  logic       [   ENGINES-1:0]                   restart_q;
  logic       [   ENGINES-1:0][  SLOT_IDX_W-1:0] slot_q;
  logic       [   ENGINES-1:0]                   engine_free;
  logic       [   ENGINES-1:0]                   awaiting_q;
  logic       [   ENGINES-1:0]                   swap_owed_q;
  logic                                          accept;
  logic       [    FILL_W-1:0]                   fill_left;
  logic                                          filling;
  logic       [           1:0]                   fill_amount;
  logic       [           1:0]                   fill_take;
  (* keep *)
  logic       [    FILL_W-1:0]                   fill_left_after;
  logic                                          fill_done;
  code_chip_e [CHIP_LANES-1:0]                   fill_chip;
  logic       [   ENGINES-1:0][             1:0] feed_take;
  logic       [   ENGINES-1:0][FEED_COUNT_W-1:0] queue_count;
  logic                                          flush_engine;
  logic                                          flush_filled;
  logic                                          fill_done_kept;

  // Flush of the youngest load
  // Its engine is the one before the restart pointer. If it had already filled the shadow
  // window, the window and the fill pointer go back to it, and a fill that would finish in the
  // flush cycle is dropped.
  assign flush_engine = !restart_engine_q;
  assign flush_filled = sequencer_loader_flush && !loaded_q[flush_engine];
  assign fill_done_kept = fill_done && !(sequencer_loader_flush && (fill_engine_q == flush_engine));

  // Engine restart
  // Loads alternate between the engines. An engine is restarted for its next load as soon as it
  // has handed over every chip of its previous code, even while the other engine is still
  // filling, so the restart latency is spent while the queues drain.
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assign engine_free[engine] = !loaded_q[engine] && (feed_passes_q[engine] == '0)
        && !swap_owed_q[engine];

    // An engine whose fill stands in the shadow window is not restarted before the swap, so no
    // more than two loads are ever outstanding. At N = 16 or less, with the lanes held by the
    // holding bank, an engine can otherwise queue every chip of its code before the swap.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        swap_owed_q[engine] <= 1'b0;
      end else if (fill_done_kept && (fill_engine_q == engine[0])) begin
        swap_owed_q[engine] <= 1'b1;
      end else if (sequencer_loader_swap || (flush_filled && (flush_engine == engine[0]))) begin
        swap_owed_q[engine] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restart_q[engine] <= 1'b0;
      end else begin
        restart_q[engine] <= accept && (restart_engine_q == engine[0]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q[engine] <= '0;
        fill_left_q[engine] <= '0;
        length_q[engine] <= '0;
        pass_last_q[engine] <= '0;
      end else if (accept && (restart_engine_q == engine[0])) begin
        slot_q[engine] <= sequencer_loader_code;
        fill_left_q[engine] <= sequencer_loader_length + FILL_W'(2);
        length_q[engine] <= sequencer_loader_length;
        pass_last_q[engine] <= sequencer_loader_pass_last;
      end else if (filling && (fill_engine_q == engine[0])) begin
        fill_left_q[engine] <= fill_left_after;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        awaiting_q[engine] <= 1'b0;
      end else if (accept && (restart_engine_q == engine[0])) begin
        awaiting_q[engine] <= 1'b1;
      end else if (sequencer_loader_flush && (flush_engine == engine[0])) begin
        awaiting_q[engine] <= 1'b0;
      end else if (!restart_q[engine] && codegen_loader_valid[engine]) begin
        awaiting_q[engine] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loaded_q[engine] <= 1'b0;
      end else if (accept && (restart_engine_q == engine[0])) begin
        loaded_q[engine] <= 1'b1;
      end else if (sequencer_loader_flush && (flush_engine == engine[0])) begin
        loaded_q[engine] <= 1'b0;
      end else if (fill_done_kept && (fill_engine_q == engine[0])) begin
        loaded_q[engine] <= 1'b0;
      end
    end
  end

  // A restart also waits until the other engine shows its first chips. Memory slots that
  // restart together count as a group and may take 12 cycles, against 4 for one alone.
  assign accept = sequencer_loader_valid && engine_free[restart_engine_q]
      && !awaiting_q[!restart_engine_q];
  assign loader_sequencer_accept = accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_engine_q <= 1'b0;
    end else if (accept || sequencer_loader_flush) begin
      restart_engine_q <= !restart_engine_q;
    end
  end

  // Shadow window fill
  // Fills run in load order. The engine's chips count only from the cycle after its restart has
  // been seen, and they shift in while the shadow window is free, up to three a cycle. The swap
  // copies the window into the handover register at the same clock edge as the first shift of
  // the next fill, so that fill may start in the swap cycle. The engine's valid comes late
  // through the code generator, so the shift and the count after it are formed without it and
  // valid only enables them.
  assign fill_left = fill_left_q[fill_engine_q];
  assign filling = loaded_q[fill_engine_q] && !restart_q[fill_engine_q]
      && (!shadow_full_q || sequencer_loader_swap) && codegen_loader_valid[fill_engine_q];
  assign fill_amount = (fill_left >= FILL_W'(3)) ? 2'd3 : fill_left[1:0];
  assign fill_take = filling ? fill_amount : 2'd0;
  assign fill_left_after = fill_left - FILL_W'(fill_amount);
  assign fill_done = filling && (fill_left <= FILL_W'(3));
  assign fill_chip = codegen_loader_chip[fill_engine_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_engine_q <= 1'b0;
    end else if (flush_filled) begin
      fill_engine_q <= flush_engine;
    end else if (fill_done_kept) begin
      fill_engine_q <= !fill_engine_q;
    end
  end

  // Entry 0 takes the newest chip, as in the lane window
  for (genvar entry = 0; entry < WINDOW; entry++) begin : g_shadow
    code_chip_e shift_one;
    code_chip_e shift_two;
    code_chip_e shift_three;

    if (entry == 0) begin : g_newest
      assign shift_one   = fill_chip[0];
      assign shift_two   = fill_chip[1];
      assign shift_three = fill_chip[2];
    end else if (entry == 1) begin : g_second
      assign shift_one   = shadow_q[0];
      assign shift_two   = fill_chip[0];
      assign shift_three = fill_chip[1];
    end else if (entry == 2) begin : g_third
      assign shift_one   = shadow_q[1];
      assign shift_two   = shadow_q[0];
      assign shift_three = fill_chip[0];
    end else begin : g_older
      assign shift_one   = shadow_q[entry-1];
      assign shift_two   = shadow_q[entry-2];
      assign shift_three = shadow_q[entry-3];
    end

    always_comb begin
      case (fill_amount)
        2'd1: shadow_next[entry] = shift_one;
        2'd2: shadow_next[entry] = shift_two;
        default: shadow_next[entry] = shift_three;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (filling) begin
      shadow_q <= shadow_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_full_q <= 1'b0;
    end else if (flush_filled) begin
      shadow_full_q <= 1'b0;
    end else if (fill_done_kept || sequencer_loader_swap) begin
      shadow_full_q <= fill_done_kept;
    end
  end

  // Handover to the lanes
  always_ff @(posedge clk) begin
    if (sequencer_loader_swap) begin
      handover_q <= shadow_q;
    end
  end

  assign loader_sequencer_shadow_full = shadow_full_q;
  assign loader_lanes_handover = handover_q;

  // Feed of each engine's code into its chip queue
  // The feed counts the chips left in the current pass and the passes left. A take of up to
  // three chips may run over a pass end, where the engine simply goes on at the code's next
  // turn, so only the last pass limits the offer.
  // The take that the engine's valid would allow, and the chip count after it, are formed from
  // registers alone, and valid only enables them.
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_feed
    logic [FEED_COUNT_W-1:0] room;
    logic [             1:0] offer;
    logic [             1:0] offer_take;
    logic                    pass_end;
    (* keep *)
    logic [  CODE_LEN_W-1:0] chips_after;

    assign room = FEED_COUNT_W'(FEED_DEPTH) - queue_count[engine];
    assign offer = ((feed_passes_q[engine] == PASS_COUNT_W'(1))
        && (feed_chips_q[engine] < CODE_LEN_W'(3))) ? feed_chips_q[engine][1:0] : 2'd3;
    assign offer_take = (feed_passes_q[engine] == '0) ? 2'd0
        : (room < FEED_COUNT_W'(offer)) ? room[1:0] : offer;
    assign feed_take[engine] = codegen_loader_valid[engine] ? offer_take : 2'd0;
    assign pass_end = CODE_LEN_W'(offer_take) >= feed_chips_q[engine];
    assign chips_after = pass_end ? feed_chips_q[engine] + length_q[engine]
        - CODE_LEN_W'(offer_take) : feed_chips_q[engine] - CODE_LEN_W'(offer_take);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        feed_chips_q[engine]  <= '0;
        feed_passes_q[engine] <= '0;
      end else if (sequencer_loader_flush && (flush_engine == engine[0])) begin
        feed_passes_q[engine] <= '0;
      end else if (fill_done_kept && (fill_engine_q == engine[0])) begin
        feed_chips_q[engine]  <= length_q[engine];
        feed_passes_q[engine] <= PASS_COUNT_W'(pass_last_q[engine]) + 1'b1;
      end else if (feed_take[engine] != 2'd0) begin
        feed_chips_q[engine] <= chips_after;
        if (pass_end) begin
          feed_passes_q[engine] <= feed_passes_q[engine] - 1'b1;
        end
      end
    end

    tbs_postcorr_chip_fifo #(
        .DEPTH(FEED_DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush_filled && (flush_engine == engine[0])),
        .push_count(feed_take[engine]),
        .push_chip (codegen_loader_chip[engine]),
        .pop_count (sequencer_loader_feed_pop[engine]),
        .head_chip (loader_sequencer_feed_chip[engine]),
        .count     (queue_count[engine])
    );

    assign loader_codegen_take[engine] = (filling && (fill_engine_q == engine[0])) ? fill_take
        : feed_take[engine];
  end

  assign loader_sequencer_feed_count = queue_count;
  assign loader_codegen_restart = restart_q;
  assign loader_codegen_slot = slot_q;

endmodule
