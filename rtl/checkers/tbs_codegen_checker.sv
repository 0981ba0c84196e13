// Assertions for tbs_codegen: code stream handshakes, bank arbitration, control reads, rings
module tbs_codegen_checker
  import tbs_pkg::*;
#(
    parameter int unsigned ENGINES = 4,
    parameter int unsigned BANKS = 2,
    parameter int unsigned BUFFER_CHIPS = 64,
    localparam int unsigned FILL_W = $clog2(BUFFER_CHIPS) + 1,
    localparam int unsigned TAKE_W = $clog2(CHIP_LANES + 1)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic       [ENGINES-1:0]                 engine_restart,
    input logic       [ENGINES-1:0][    TAKE_W-1:0] engine_take,
    input code_chip_e [ENGINES-1:0][CHIP_LANES-1:0] engine_chip,
    input logic       [ENGINES-1:0]                 engine_valid,
    input logic       [ENGINES-1:0]                 engine_request,
    input logic       [ENGINES-1:0]                 engine_grant,
    input logic       [ENGINES-1:0][     BANKS-1:0] engine_bank_request,
    input logic       [ENGINES-1:0][    FILL_W-1:0] engine_filled,
    input logic       [ENGINES-1:0][    FILL_W-1:0] engine_room,
    input logic                                     control_codegen_mem_read,
    input logic                                     control_pending_q,
    input logic                                     control_grant,
    input logic       [  BANKS-1:0]                 control_bank_pending,
    input logic       [  BANKS-1:0]                 control_bank_grant,
    input logic       [  BANKS-1:0]                 bank_read_enable,
    input logic                                     codegen_control_mem_rvalid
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

  // A restarted engine shows chips within this many cycles, even when every engine restarts
  // at once on a memory slot and all their first reads queue at the banks
  localparam int unsigned RESTART_LIMIT = 12;
  localparam int unsigned CONTROL_WAIT_LIMIT = 25;
  localparam int unsigned COUNT_W = 5;

  logic [ENGINES-1:0][COUNT_W-1:0] restart_wait_q;
  logic [ENGINES-1:0]              waiting_q;
  logic [COUNT_W-1:0]              control_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_wait_q <= '0;
      waiting_q      <= '0;
      control_wait_q <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (engine_restart[engine]) begin
          waiting_q[engine]      <= 1'b1;
          restart_wait_q[engine] <= '0;
        end else if (engine_valid[engine]) begin
          waiting_q[engine] <= 1'b0;
        end else if (waiting_q[engine]) begin
          restart_wait_q[engine] <= restart_wait_q[engine] + 1'b1;
        end
      end
      control_wait_q <= control_pending_q ? control_wait_q + 1'b1 : '0;
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine

    // Known stream outputs, never the reserved chip
    valid_known_a :
    assert property (@(posedge clk) disable iff (!armed) !$isunknown(engine_valid[engine]))
    else $error("tbs_codegen: engine %0d valid unknown", engine);

    chips_legal_a :
    assert property (@(posedge clk) disable iff (!armed) engine_valid[engine] |-> !$isunknown(
        engine_chip[engine]
    ) && engine_chip[engine][0] != CHIP_RESERVED && engine_chip[engine][1] != CHIP_RESERVED &&
        engine_chip[engine][2] != CHIP_RESERVED)
    else $error("tbs_codegen: engine %0d shows an unknown or reserved chip", engine);

    // Consumer rule: take only what is shown
    take_when_valid_a :
    assert property (@(posedge clk) disable iff (!armed)
        engine_take[engine] != '0 && !engine_restart[engine] |-> engine_valid[engine])
    else $error("tbs_codegen: engine %0d take while not valid", engine);

    // Shown chips hold until taken
    hold_a :
    assert property (@(posedge clk) disable iff (!armed)
        engine_valid[engine] && engine_take[engine] == '0 && !engine_restart[engine]
        |=> engine_valid[engine] && $stable(
        engine_chip[engine]
    ))
    else $error("tbs_codegen: engine %0d chips changed or vanished without a take", engine);

    // Chips after a restart within a bound
    restart_progress_a :
    assert property (@(posedge clk) disable iff (!armed)
        restart_wait_q[engine] < COUNT_W'(RESTART_LIMIT))
    else
      $error(
          "tbs_codegen: engine %0d without chips %0d cycles after restart",
          engine,
          restart_wait_q[engine]
      );

    // Ring accounting
    ring_bounds_a :
    assert property (@(posedge clk) disable iff (!armed)
        (FILL_W + 1)'(engine_filled[engine]) + (FILL_W + 1)'(engine_room[engine])
        <= (FILL_W + 1)'(BUFFER_CHIPS))
    else
      $error(
          "tbs_codegen: engine %0d ring holds %0d and has room for %0d",
          engine,
          engine_filled[engine],
          engine_room[engine]
      );

    grant_to_requester_a :
    assert property (@(posedge clk) disable iff (!armed)
        engine_grant[engine] |-> engine_request[engine])
    else $error("tbs_codegen: engine %0d granted without a request", engine);

  end

  // Bank read ports
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [ENGINES-1:0] bank_request;
    logic [ENGINES-1:0] bank_grant;

    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_request
      assign bank_request[engine] = engine_bank_request[engine][bank];
      assign bank_grant[engine]   = engine_grant[engine] && bank_request[engine];
    end

    one_grant_a :
    assert property (@(posedge clk) disable iff (!armed) $onehot0(
        {bank_grant, control_bank_grant[bank]}
    ))
    else $error("tbs_codegen: more than one read grant on bank %0d", bank);

    work_conserving_a :
    assert property (@(posedge clk) disable iff (!armed)
        (|bank_request || control_bank_pending[bank]) |-> bank_read_enable[bank])
    else $error("tbs_codegen: bank %0d idle with a request waiting", bank);

  end

  // A requesting engine asks exactly one bank
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_request_bank
    one_bank_a :
    assert property (@(posedge clk) disable iff (!armed) $onehot0(
        engine_bank_request[engine]
    ) && (engine_request[engine] == |engine_bank_request[engine]))
    else $error("tbs_codegen: engine %0d asks the wrong banks", engine);
  end

  // Control reads
  one_read_outstanding_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_codegen_mem_read |-> !control_pending_q)
  else $error("tbs_codegen: control read while another is outstanding");

  control_grant_pending_a :
  assert property (@(posedge clk) disable iff (!armed) control_grant |-> control_pending_q)
  else $error("tbs_codegen: control granted with no read pending");

  read_data_a :
  assert property (@(posedge clk) disable iff (!armed) codegen_control_mem_rvalid == $past(
      control_grant
  ))
  else $error("tbs_codegen: read data not one cycle after the control grant");

  control_wait_a :
  assert property (@(posedge clk) disable iff (!armed)
      control_wait_q < COUNT_W'(CONTROL_WAIT_LIMIT))
  else $error("tbs_codegen: control read waited %0d cycles", control_wait_q);

  // Reset
  // Checked from the first reset the checker has seen. A reset that is already low when the
  // simulation starts has had no falling edge, so the flops only take it at a clock edge.
  idle_in_reset_a :
  assert property (@(posedge clk) reset_seen && !rst_n |-> engine_valid == '0 && !codegen_control_mem_rvalid)
  else $error("tbs_codegen: valid output during reset");

endmodule
