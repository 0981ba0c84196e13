// Code generator
//
// Four stream engines (tracking, acquisition, correlator main and shadow window) each give a
// sequential run of one slot's chips. The code memory is split into even-word and odd-word banks
// with a read port each, and each bank is shared round-robin by the engines whose next word it
// holds and by control's register reads. An engine holding less than a word goes first, and a
// control read that has waited long enough overtakes the engines.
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
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_SELECT_W = $clog2(BANKS);
  localparam int unsigned BANK_WORDS = CODE_MEM_WORDS / BANKS;
  localparam int unsigned BANK_ADDR_W = CODE_MEM_ADDR_W - BANK_SELECT_W;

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
  logic       [ENGINES-1:0]                      engine_codegen_fetch_needy;
  logic       [ENGINES-1:0][CODE_MEM_ADDR_W-1:0] engine_codegen_fetch_word;
  logic       [ENGINES-1:0]                      codegen_engine_fetch_grant;
  logic       [ENGINES-1:0][         WORD_W-1:0] codegen_engine_fetch_data;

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
        .engine_codegen_fetch_needy  (engine_codegen_fetch_needy[engine]),
        .engine_codegen_fetch_word   (engine_codegen_fetch_word[engine]),
        .codegen_engine_fetch_grant  (codegen_engine_fetch_grant[engine]),
        .codegen_engine_fetch_data   (codegen_engine_fetch_data[engine])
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

  // Bank of each request
  logic [ENGINES-1:0][BANKS-1:0] engine_bank_request;
  logic [ENGINES-1:0][BANKS-1:0] engine_bank_needy;
  logic [  BANKS-1:0]            control_bank_pending;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        engine_bank_request[engine][bank] = engine_codegen_fetch_request[engine]
            && (engine_codegen_fetch_word[engine][BANK_SELECT_W-1:0] == BANK_SELECT_W'(bank));
        engine_bank_needy[engine][bank] = engine_bank_request[engine][bank]
            && engine_codegen_fetch_needy[engine];
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      control_bank_pending[bank] = control_pending_q
          && (control_addr_q[BANK_SELECT_W-1:0] == BANK_SELECT_W'(bank));
    end
  end

  // Bank arbitration
  // Round-robin within each priority class, from the engine after the last one granted
  logic [BANKS-1:0][ENGINE_IDX_W-1:0] round_robin_q;
  logic [BANKS-1:0]                   needy_found;
  logic [BANKS-1:0]                   request_found;
  logic [BANKS-1:0][ENGINE_IDX_W-1:0] needy_pick;
  logic [BANKS-1:0][ENGINE_IDX_W-1:0] request_pick;
  logic [BANKS-1:0][ENGINE_IDX_W-1:0] engine_pick;
  logic [BANKS-1:0]                   engine_grant_any;
  logic [BANKS-1:0]                   control_bank_grant;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      needy_found[bank]   = 1'b0;
      request_found[bank] = 1'b0;
      needy_pick[bank]    = '0;
      request_pick[bank]  = '0;
      for (int offset = ENGINES - 1; offset >= 0; offset--) begin
        logic [ENGINE_IDX_W-1:0] candidate;
        candidate = round_robin_q[bank] + ENGINE_IDX_W'(offset);
        if (engine_bank_needy[candidate][bank]) begin
          needy_found[bank] = 1'b1;
          needy_pick[bank]  = candidate;
        end
        if (engine_bank_request[candidate][bank]) begin
          request_found[bank] = 1'b1;
          request_pick[bank]  = candidate;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      engine_grant_any[bank]   = 1'b0;
      control_bank_grant[bank] = 1'b0;
      engine_pick[bank]        = request_pick[bank];
      if (control_forced && control_bank_pending[bank]) begin
        control_bank_grant[bank] = 1'b1;
      end else if (needy_found[bank]) begin
        engine_pick[bank]      = needy_pick[bank];
        engine_grant_any[bank] = 1'b1;
      end else if (control_aged && control_bank_pending[bank]) begin
        control_bank_grant[bank] = 1'b1;
      end else if (request_found[bank]) begin
        engine_grant_any[bank] = 1'b1;
      end else begin
        control_bank_grant[bank] = control_bank_pending[bank];
      end
    end
  end

  always_comb begin
    codegen_engine_fetch_grant = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (engine_grant_any[bank]) begin
        codegen_engine_fetch_grant[engine_pick[bank]] = 1'b1;
      end
    end
  end

  assign control_grant = |control_bank_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_robin_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (engine_grant_any[bank]) begin
          round_robin_q[bank] <= engine_pick[bank] + 1'b1;
        end
      end
    end
  end

  // Code memory banks
  // The arrays have no reset, so a flag per word records whether it was written since reset,
  // and an unwritten word reads as zero chips, which is the reset value of the code memory.
  // A write and a read of the same word in one cycle return the old word.
  logic [         BANKS-1:0]                  bank_write_enable;
  logic [         BANKS-1:0]                  bank_read_enable;
  logic [         BANKS-1:0][BANK_ADDR_W-1:0] bank_read_addr;
  logic [         BANKS-1:0][     WORD_W-1:0] bank_read_data;
  logic [         BANKS-1:0][     WORD_W-1:0] bank_word;
  logic [CODE_MEM_WORDS-1:0]                  written_q;
  logic [         BANKS-1:0]                  read_written_q;
  logic                                       control_read_q;
  logic [ BANK_SELECT_W-1:0]                  control_bank_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [CODE_MEM_ADDR_W-1:0] read_word;

    assign bank_write_enable[bank] = control_codegen_mem_write
        && (control_codegen_mem_addr[BANK_SELECT_W-1:0] == BANK_SELECT_W'(bank));
    assign bank_read_enable[bank] = engine_grant_any[bank] || control_bank_grant[bank];
    assign read_word = control_bank_grant[bank] ? control_addr_q
        : engine_codegen_fetch_word[engine_pick[bank]];
    assign bank_read_addr[bank] = read_word[CODE_MEM_ADDR_W-1:BANK_SELECT_W];

    tbs_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_WORDS)
    ) u_memory (
        .clk         (clk),
        .write_enable(bank_write_enable[bank]),
        .write_addr  (control_codegen_mem_addr[CODE_MEM_ADDR_W-1:BANK_SELECT_W]),
        .write_data  (control_codegen_mem_wdata),
        .read_enable (bank_read_enable[bank]),
        .read_addr   (bank_read_addr[bank]),
        .read_data   (bank_read_data[bank])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_written_q[bank] <= 1'b0;
      end else if (bank_read_enable[bank]) begin
        read_written_q[bank] <= written_q[read_word];
      end
    end

    assign bank_word[bank] = read_written_q[bank] ? bank_read_data[bank] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (control_codegen_mem_write) begin
      written_q[control_codegen_mem_addr] <= 1'b1;
    end
  end

  // Read data to the engines
  // An engine's word arrives the cycle after its grant, from the bank its word address chose
  logic [ENGINES-1:0][BANK_SELECT_W-1:0] engine_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_bank_q <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (codegen_engine_fetch_grant[engine]) begin
          engine_bank_q[engine] <= engine_codegen_fetch_word[engine][BANK_SELECT_W-1:0];
        end
      end
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_fetch_data
    assign codegen_engine_fetch_data[engine] = bank_word[engine_bank_q[engine]];
  end

  // Read data to control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_read_q <= 1'b0;
      control_bank_q <= '0;
    end else begin
      control_read_q <= control_grant;
      if (control_grant) begin
        control_bank_q <= control_addr_q[BANK_SELECT_W-1:0];
      end
    end
  end

  assign codegen_control_mem_rvalid = control_read_q;
  assign codegen_control_mem_rdata  = control_read_q ? bank_word[control_bank_q] : '0;

endmodule
