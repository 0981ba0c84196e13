// Code generator
//
// Four stream engines (tracking, acquisition, correlator main and shadow window) each give a
// sequential run of one slot's chips. The 1024-chip code memory is one word-wide array with a
// single read port, which the memory engines share round-robin with control's register reads.
// An engine that is about to run dry goes first, then one holding less than a word, then a
// control read that has waited a few cycles, then the other engines, then control. A control
// read that has waited much longer goes before every engine, which bounds its latency.
module tbs_codegen
  import tbs_pkg::*;
#(
    localparam int unsigned WORD_W = $bits(code_chip_e) * CODE_MEM_CHIPS / CODE_MEM_WORDS,
    localparam int unsigned TAKE_W = $clog2(CHIP_LANES + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the code length and the slots of the run configuration act here
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t                         control_run_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             control_codegen_mem_write,
    input  logic                             control_codegen_mem_read,
    input  logic       [CODE_MEM_ADDR_W-1:0] control_codegen_mem_addr,
    input  logic       [         WORD_W-1:0] control_codegen_mem_wdata,
    output logic                             codegen_control_mem_rvalid,
    output logic       [         WORD_W-1:0] codegen_control_mem_rdata,
    input  logic                             tracking_codegen_restart,
    input  logic       [     SLOT_IDX_W-1:0] tracking_codegen_slot,
    input  logic       [         TAKE_W-1:0] tracking_codegen_take,
    output code_chip_e [     CHIP_LANES-1:0] codegen_tracking_chip,
    output logic                             codegen_tracking_valid,
    input  logic                             acquisition_codegen_restart,
    input  logic       [     SLOT_IDX_W-1:0] acquisition_codegen_slot,
    input  logic       [         TAKE_W-1:0] acquisition_codegen_take,
    output code_chip_e [     CHIP_LANES-1:0] codegen_acquisition_chip,
    output logic                             codegen_acquisition_valid,
    input  logic                             postcorr_codegen_main_restart,
    input  logic       [     SLOT_IDX_W-1:0] postcorr_codegen_main_slot,
    input  logic       [         TAKE_W-1:0] postcorr_codegen_main_take,
    output code_chip_e [     CHIP_LANES-1:0] codegen_postcorr_main_chip,
    output logic                             codegen_postcorr_main_valid,
    input  logic                             postcorr_codegen_shadow_restart,
    input  logic       [     SLOT_IDX_W-1:0] postcorr_codegen_shadow_slot,
    input  logic       [         TAKE_W-1:0] postcorr_codegen_shadow_take,
    output code_chip_e [     CHIP_LANES-1:0] codegen_postcorr_shadow_chip,
    output logic                             codegen_postcorr_shadow_valid
);

  localparam int unsigned ENGINES = 4;
  localparam int unsigned ENGINE_IDX_W = $clog2(ENGINES);
  localparam int unsigned CONTROL_AGE_LIMIT = 4;
  localparam int unsigned CONTROL_FORCE_LIMIT = 24;
  localparam int unsigned CONTROL_AGE_W = 5;

  typedef enum logic [ENGINE_IDX_W-1:0] {
    ENGINE_TRACKING = 2'd0,
    ENGINE_ACQUISITION = 2'd1,
    ENGINE_MAIN = 2'd2,
    ENGINE_SHADOW = 2'd3
  } engine_e;

  // Engine ports
  logic       [ENGINES-1:0]                      codegen_engine_restart;
  logic       [ENGINES-1:0][     SLOT_IDX_W-1:0] codegen_engine_slot_index;
  logic       [ENGINES-1:0][         TAKE_W-1:0] codegen_engine_take;
  code_chip_e [ENGINES-1:0][     CHIP_LANES-1:0] engine_codegen_chip;
  logic       [ENGINES-1:0]                      engine_codegen_valid;
  logic       [ENGINES-1:0]                      engine_codegen_fetch_request;
  logic       [ENGINES-1:0]                      engine_codegen_fetch_urgent;
  logic       [ENGINES-1:0]                      engine_codegen_fetch_needy;
  logic       [ENGINES-1:0][CODE_MEM_ADDR_W-1:0] engine_codegen_fetch_word;
  logic       [ENGINES-1:0]                      codegen_engine_fetch_grant;
  logic       [ WORD_W-1:0]                      codegen_engine_fetch_data;

  assign codegen_engine_restart[ENGINE_TRACKING]       = tracking_codegen_restart;
  assign codegen_engine_slot_index[ENGINE_TRACKING]    = tracking_codegen_slot;
  assign codegen_engine_take[ENGINE_TRACKING]          = tracking_codegen_take;
  assign codegen_tracking_chip                         = engine_codegen_chip[ENGINE_TRACKING];
  assign codegen_tracking_valid                        = engine_codegen_valid[ENGINE_TRACKING];

  assign codegen_engine_restart[ENGINE_ACQUISITION]    = acquisition_codegen_restart;
  assign codegen_engine_slot_index[ENGINE_ACQUISITION] = acquisition_codegen_slot;
  assign codegen_engine_take[ENGINE_ACQUISITION]       = acquisition_codegen_take;
  assign codegen_acquisition_chip                      = engine_codegen_chip[ENGINE_ACQUISITION];
  assign codegen_acquisition_valid                     = engine_codegen_valid[ENGINE_ACQUISITION];

  assign codegen_engine_restart[ENGINE_MAIN]           = postcorr_codegen_main_restart;
  assign codegen_engine_slot_index[ENGINE_MAIN]        = postcorr_codegen_main_slot;
  assign codegen_engine_take[ENGINE_MAIN]              = postcorr_codegen_main_take;
  assign codegen_postcorr_main_chip                    = engine_codegen_chip[ENGINE_MAIN];
  assign codegen_postcorr_main_valid                   = engine_codegen_valid[ENGINE_MAIN];

  assign codegen_engine_restart[ENGINE_SHADOW]         = postcorr_codegen_shadow_restart;
  assign codegen_engine_slot_index[ENGINE_SHADOW]      = postcorr_codegen_shadow_slot;
  assign codegen_engine_take[ENGINE_SHADOW]            = postcorr_codegen_shadow_take;
  assign codegen_postcorr_shadow_chip                  = engine_codegen_chip[ENGINE_SHADOW];
  assign codegen_postcorr_shadow_valid                 = engine_codegen_valid[ENGINE_SHADOW];

  // Engines
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    tbs_codegen_engine #(
        .WORD_W(WORD_W)
    ) u_engine (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .codegen_engine_restart      (codegen_engine_restart[engine]),
        .codegen_engine_slot         (control_run_cfg.slot[codegen_engine_slot_index[engine]]),
        .codegen_engine_length       (control_run_cfg.code_length),
        .codegen_engine_take         (codegen_engine_take[engine]),
        .engine_codegen_chip         (engine_codegen_chip[engine]),
        .engine_codegen_valid        (engine_codegen_valid[engine]),
        .engine_codegen_fetch_request(engine_codegen_fetch_request[engine]),
        .engine_codegen_fetch_urgent (engine_codegen_fetch_urgent[engine]),
        .engine_codegen_fetch_needy  (engine_codegen_fetch_needy[engine]),
        .engine_codegen_fetch_word   (engine_codegen_fetch_word[engine]),
        .codegen_engine_fetch_grant  (codegen_engine_fetch_grant[engine]),
        .codegen_engine_fetch_data   (codegen_engine_fetch_data)
    );
  end

  // Control read request
  logic                       control_pending_q;
  logic [CODE_MEM_ADDR_W-1:0] control_addr_q;
  logic [  CONTROL_AGE_W-1:0] control_age_q;
  logic                       control_grant;
  logic                       control_aged;
  logic                       control_forced;

  assign control_aged = control_pending_q && (control_age_q >= CONTROL_AGE_W'(CONTROL_AGE_LIMIT));
  assign control_forced = control_pending_q
      && (control_age_q >= CONTROL_AGE_W'(CONTROL_FORCE_LIMIT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_pending_q <= 1'b0;
      control_addr_q    <= '0;
      control_age_q     <= '0;
    end else if (control_grant) begin
      control_pending_q <= 1'b0;
      control_age_q     <= '0;
    end else if (control_codegen_mem_read && !control_pending_q) begin
      control_pending_q <= 1'b1;
      control_addr_q    <= control_codegen_mem_addr;
      control_age_q     <= '0;
    end else if (control_pending_q && !control_forced) begin
      control_age_q <= control_age_q + 1'b1;
    end
  end

  // Read port arbitration
  // Round-robin within each priority class, from the engine after the last one granted
  logic [ENGINE_IDX_W-1:0] round_robin_q;
  logic                    urgent_found;
  logic                    needy_found;
  logic                    request_found;
  logic [ENGINE_IDX_W-1:0] urgent_pick;
  logic [ENGINE_IDX_W-1:0] needy_pick;
  logic [ENGINE_IDX_W-1:0] request_pick;
  logic [ENGINE_IDX_W-1:0] engine_pick;
  logic                    engine_grant_any;

  always_comb begin
    urgent_found  = 1'b0;
    needy_found   = 1'b0;
    request_found = 1'b0;
    urgent_pick   = '0;
    needy_pick    = '0;
    request_pick  = '0;
    for (int offset = ENGINES - 1; offset >= 0; offset--) begin
      logic [ENGINE_IDX_W-1:0] candidate;
      candidate = round_robin_q + ENGINE_IDX_W'(offset);
      if (engine_codegen_fetch_request[candidate] && engine_codegen_fetch_urgent[candidate]) begin
        urgent_found = 1'b1;
        urgent_pick  = candidate;
      end
      if (engine_codegen_fetch_request[candidate] && engine_codegen_fetch_needy[candidate]) begin
        needy_found = 1'b1;
        needy_pick  = candidate;
      end
      if (engine_codegen_fetch_request[candidate]) begin
        request_found = 1'b1;
        request_pick  = candidate;
      end
    end
  end

  always_comb begin
    codegen_engine_fetch_grant = '0;
    engine_grant_any = 1'b0;
    control_grant = 1'b0;
    engine_pick = request_pick;
    if (control_forced) begin
      control_grant = 1'b1;
    end else if (urgent_found) begin
      engine_pick = urgent_pick;
      engine_grant_any = 1'b1;
    end else if (needy_found) begin
      engine_pick = needy_pick;
      engine_grant_any = 1'b1;
    end else if (control_aged) begin
      control_grant = 1'b1;
    end else if (request_found) begin
      engine_grant_any = 1'b1;
    end else begin
      control_grant = control_pending_q;
    end
    codegen_engine_fetch_grant[engine_pick] = engine_grant_any;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_robin_q <= '0;
    end else if (engine_grant_any) begin
      round_robin_q <= engine_pick + 1'b1;
    end
  end

  // Code memory
  // The array has no reset, so a flag per word records whether it was written since reset, and
  // an unwritten word reads as zero chips, which is the reset value of the code memory.
  logic                       read_enable;
  logic [CODE_MEM_ADDR_W-1:0] read_addr;
  logic [         WORD_W-1:0] read_data;
  logic [ CODE_MEM_WORDS-1:0] written_q;
  logic                       read_written_q;
  logic                       control_read_q;

  assign read_enable = engine_grant_any || control_grant;
  assign read_addr   = control_grant ? control_addr_q : engine_codegen_fetch_word[engine_pick];

  tbs_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(CODE_MEM_WORDS)
  ) u_memory (
      .clk         (clk),
      .write_enable(control_codegen_mem_write),
      .write_addr  (control_codegen_mem_addr),
      .write_data  (control_codegen_mem_wdata),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q      <= '0;
      read_written_q <= 1'b0;
      control_read_q <= 1'b0;
    end else begin
      if (control_codegen_mem_write) begin
        written_q[control_codegen_mem_addr] <= 1'b1;
      end
      if (read_enable) begin
        read_written_q <= written_q[read_addr];
      end
      control_read_q <= control_grant;
    end
  end

  assign codegen_engine_fetch_data  = read_written_q ? read_data : '0;
  assign codegen_control_mem_rvalid = control_read_q;
  assign codegen_control_mem_rdata  = control_read_q ? codegen_engine_fetch_data : '0;

endmodule
