// One-read one-write synchronous RAM, on fakeregfile_128x64 macros above 4,096 bits
//
// A read and a write of the same address in one cycle return the old word.
module tbs_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_ADDR_W = 7;

  // Callers rely on a same-cycle read of a word being written returning the old word (the
  // accumulator's clearing read does), so any macro placed here must read before it writes.
  if (WIDTH * DEPTH > FLOP_LIMIT_BITS) begin : g_macro

    localparam int unsigned ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_BITS;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam logic [PADDED_W-1:0] WRITE_MASK = PADDED_W'({WIDTH{1'b1}});

    logic [MACRO_ADDR_W-1:0] write_word;
    logic [MACRO_ADDR_W-1:0] read_word;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [PADDED_W-1:0] write_data_padded;
    logic [ROWS-1:0] row_write_enable;
    logic [ROWS-1:0] row_read_enable;
    // The padding bits above WIDTH are never written and never read back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][PADDED_W-1:0] row_read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign write_word = write_addr[MACRO_ADDR_W-1:0];
      assign read_word  = read_addr[MACRO_ADDR_W-1:0];
      assign write_row  = write_addr[ADDR_W-1:MACRO_ADDR_W];
      assign read_row   = read_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign write_word = MACRO_ADDR_W'(write_addr);
      assign read_word  = MACRO_ADDR_W'(read_addr);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    assign write_data_padded = PADDED_W'(write_data);

    // Row enables
    for (genvar row = 0; row < ROWS; row++) begin : g_row_enable
      assign row_write_enable[row] = write_enable && (write_row == ROW_W'(row));
      assign row_read_enable[row]  = read_enable && (read_row == ROW_W'(row));
    end

    // Macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_read_enable[row]),
            .wen_in   (row_write_enable[row]),
            .raddr_in (read_word),
            .waddr_in (write_word),
            .wdata_in (write_data_padded[column*MACRO_BITS+:MACRO_BITS]),
            .wmask_in (WRITE_MASK[column*MACRO_BITS+:MACRO_BITS]),
            .rdata_out(row_read_data[row][column*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // Read row select
    // Only the addressed row's macros see ren_in, so the others hold their last word and the
    // select register alone decides what read_data shows between reads. Rows past the last one
    // read as zero, so the select never indexes past the array.
    if (ROWS > 1) begin : g_row_select
      localparam int unsigned ROW_SLOTS = 2 ** ROW_W;

      logic [ROW_W-1:0] read_row_q;
      logic [ROW_SLOTS-1:0][PADDED_W-1:0] slot_read_data;

      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row_q <= read_row;
        end
      end

      for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_slot
        if (slot < ROWS) begin : g_used
          assign slot_read_data[slot] = row_read_data[slot];
        end else begin : g_unused
          assign slot_read_data[slot] = '0;
        end
      end

      assign read_data = slot_read_data[read_row_q][WIDTH-1:0];
    end else begin : g_single_row
      assign read_data = row_read_data[0][WIDTH-1:0];
    end

  end else begin : g_flops

    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        storage[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= storage[read_addr];
      end
    end

  end

endmodule
