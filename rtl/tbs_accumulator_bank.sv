// One accumulator bank of bins, built from rows of one-read one-write RAM
//
// Word w sits in row w / ROW_WORDS. Only the addressed row sees the read enable, so a row
// select register picks the right row's data, which holds between reads like the RAM's own.
module tbs_accumulator_bank
  import tbs_pkg::*;
#(
    parameter int unsigned WORDS = 512,
    parameter int unsigned ROW_WORDS = 128,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  bin_t              write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output bin_t              read_data
);

  localparam int unsigned ROWS = WORDS / ROW_WORDS;
  localparam int unsigned ROW_ADDR_W = (ROW_WORDS > 1) ? $clog2(ROW_WORDS) : 1;

  if (ROWS > 1) begin : g_rows

    localparam int unsigned ROW_W = $clog2(ROWS);

    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;
    bin_t [ ROWS-1:0] row_read_data;

    assign write_row = write_addr[ADDR_W-1-:ROW_W];
    assign read_row  = read_addr[ADDR_W-1-:ROW_W];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      tbs_ram_1r1w #(
          .WIDTH($bits(bin_t)),
          .DEPTH(ROW_WORDS)
      ) u_ram (
          .clk         (clk),
          .write_enable(write_enable && (write_row == ROW_W'(row))),
          .write_addr  (write_addr[ROW_ADDR_W-1:0]),
          .write_data  (write_data),
          .read_enable (read_enable && (read_row == ROW_W'(row))),
          .read_addr   (read_addr[ROW_ADDR_W-1:0]),
          .read_data   (row_read_data[row])
      );
    end

    // Row select
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_q <= '0;
      end else if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    assign read_data = row_read_data[read_row_q];

  end else begin : g_one_row

    tbs_ram_1r1w #(
        .WIDTH($bits(bin_t)),
        .DEPTH(WORDS)
    ) u_ram (
        .clk         (clk),
        .write_enable(write_enable),
        .write_addr  (write_addr),
        .write_data  (write_data),
        .read_enable (read_enable),
        .read_addr   (read_addr),
        .read_data   (read_data)
    );

  end

endmodule
