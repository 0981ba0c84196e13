// One accumulator bank of bins, built from rows of one-read one-write RAM
//
// Word w sits in row w / ROW_WORDS. The read request arrives a cycle before the read, and every
// row registers its own copy of it with the row already decoded, so each macro's read address
// and enable pins are driven straight from flops. A row select register picks the right row's
// data, which holds between reads like the RAM's own.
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
    input  logic              read_enable_s0,
    input  logic              read_addr_load_s0,
    input  logic [ADDR_W-1:0] read_addr_s0,
    output logic              read_enable_s1,
    output logic [ADDR_W-1:0] read_addr_s1,
    output bin_t              read_data
);

  localparam int unsigned ROWS = WORDS / ROW_WORDS;
  localparam int unsigned ROW_ADDR_W = (ROW_WORDS > 1) ? $clog2(ROW_WORDS) : 1;

  if (ROWS > 1) begin : g_rows

    localparam int unsigned ROW_W = $clog2(ROWS);

    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row_s0;
    logic [ROW_W-1:0] read_row_s1;
    logic [ROW_W-1:0] read_row_q;
    logic [ROWS-1:0] row_read_enable_s1;
    logic [ROWS-1:0][ROW_ADDR_W-1:0] row_read_word_s1;
    bin_t [ROWS-1:0] row_read_data;

    assign write_row   = write_addr[ADDR_W-1-:ROW_W];
    assign read_row_s0 = read_addr_s0[ADDR_W-1-:ROW_W];

    for (genvar row = 0; row < ROWS; row++) begin : g_row

      logic row_read_s0;

      // Read request copy of this row's macros
      // The address copies of all rows, and of the other bank of the lane, are equal, so
      // synthesis must be kept from merging them back into one register.
      (* keep *) logic row_read_enable_copy_s1;
      (* keep *) logic [ROW_ADDR_W-1:0] row_read_word_copy_s1;

      assign row_read_s0 = read_enable_s0 && (read_row_s0 == ROW_W'(row));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_read_enable_copy_s1 <= 1'b0;
        end else begin
          row_read_enable_copy_s1 <= row_read_s0;
        end
      end

      always_ff @(posedge clk) begin
        if (read_addr_load_s0) begin
          row_read_word_copy_s1 <= read_addr_s0[ROW_ADDR_W-1:0];
        end
      end

      assign row_read_enable_s1[row] = row_read_enable_copy_s1;
      assign row_read_word_s1[row]   = row_read_word_copy_s1;

      tbs_ram_1r1w #(
          .WIDTH($bits(bin_t)),
          .DEPTH(ROW_WORDS)
      ) u_ram (
          .clk         (clk),
          .write_enable(write_enable && (write_row == ROW_W'(row))),
          .write_addr  (write_addr[ROW_ADDR_W-1:0]),
          .write_data  (write_data),
          .read_enable (row_read_enable_s1[row]),
          .read_addr   (row_read_word_s1[row]),
          .read_data   (row_read_data[row])
      );

    end

    // Row of the read
    always_comb begin
      read_row_s1 = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (row_read_enable_s1[row]) begin
          read_row_s1 |= ROW_W'(row);
        end
      end
    end

    assign read_enable_s1 = |row_read_enable_s1;
    assign read_addr_s1   = {read_row_s1, row_read_word_s1[read_row_s1]};

    // Row select
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_q <= '0;
      end else if (read_enable_s1) begin
        read_row_q <= read_row_s1;
      end
    end

    assign read_data = row_read_data[read_row_q];

  end else begin : g_one_row

    // Read request copy, kept apart from the other bank's
    (* keep *) logic read_enable_copy_s1;
    (* keep *) logic [ADDR_W-1:0] read_addr_copy_s1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_enable_copy_s1 <= 1'b0;
      end else begin
        read_enable_copy_s1 <= read_enable_s0;
      end
    end

    always_ff @(posedge clk) begin
      if (read_addr_load_s0) begin
        read_addr_copy_s1 <= read_addr_s0;
      end
    end

    assign read_enable_s1 = read_enable_copy_s1;
    assign read_addr_s1   = read_addr_copy_s1;

    tbs_ram_1r1w #(
        .WIDTH($bits(bin_t)),
        .DEPTH(WORDS)
    ) u_ram (
        .clk         (clk),
        .write_enable(write_enable),
        .write_addr  (write_addr),
        .write_data  (write_data),
        .read_enable (read_enable_s1),
        .read_addr   (read_addr_s1),
        .read_data   (read_data)
    );

  end

endmodule
