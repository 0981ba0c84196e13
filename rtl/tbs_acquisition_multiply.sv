// Pipelined unsigned product for the acquisition thresholds
//
// Both operands are cut into bytes, the second into exactly two, and all byte products are
// formed in one stage. Each later stage adds the byte products of one column to the running sum
// shifted down by a byte and retires the low byte of the sum, so no add is wider than 18 bits
// however wide the first operand is.
module tbs_acquisition_multiply #(
    parameter int unsigned X_W = 42,
    parameter int unsigned Y_W = 16,
    parameter int unsigned TAG_W = 1,
    localparam int unsigned PRODUCT_W = X_W + Y_W,
    localparam int unsigned BYTE_W = 8,
    localparam int unsigned CHUNKS = (X_W + BYTE_W - 1) / BYTE_W,
    localparam int unsigned LATENCY = CHUNKS + 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 issue_valid,
    input  logic [      X_W-1:0] issue_x,
    input  logic [      Y_W-1:0] issue_y,
    input  logic [    TAG_W-1:0] issue_tag,
    output logic                 result_valid,
    output logic [    TAG_W-1:0] result_tag,
    output logic [PRODUCT_W-1:0] result_product,
    output logic                 busy
);

  localparam int unsigned PART_W = 2 * BYTE_W;
  localparam int unsigned RUNNING_W = PART_W + 2;
  localparam int unsigned WIDE_W = BYTE_W * CHUNKS;
  localparam int unsigned QUEUE_W = PART_W * CHUNKS;
  localparam int unsigned RETIRED_W = BYTE_W * CHUNKS;

  logic [LATENCY-1:0] valid_q;
  logic [TAG_W-1:0] tag_q[LATENCY];
  logic [WIDE_W-1:0] x_s0_q;
  logic [2*BYTE_W-1:0] y_s0_q;
  logic [RUNNING_W-1:0] running_q[CHUNKS+1];
  logic [QUEUE_W-1:0] low_queue_q[CHUNKS];
  logic [QUEUE_W-1:0] high_queue_q[CHUNKS];
  logic [RETIRED_W-1:0] retired_q[CHUNKS+1];

  initial begin
    assert (Y_W > BYTE_W && Y_W <= 2 * BYTE_W)
    else $fatal(1, "tbs_acquisition_multiply: Y_W must be 9 to 16");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      tag_q[0] <= issue_tag;
    end
    for (int stage = 1; stage < LATENCY; stage++) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // Operands
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      x_s0_q <= WIDE_W'(issue_x);
      y_s0_q <= (2 * BYTE_W)'(issue_y);
    end
  end

  // Byte products
  // Column 0 holds only x0 * y0, which starts the running sum. The other products queue up by
  // column, x(k) * y0 in the low queue and x(k-1) * y1 in the high queue.
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      running_q[0]   <= RUNNING_W'(PART_W'(x_s0_q[BYTE_W-1:0]) * PART_W'(y_s0_q[BYTE_W-1:0]));
      low_queue_q[0] <= '0;
      for (int chunk = 1; chunk < CHUNKS; chunk++) begin
        low_queue_q[0][(chunk-1)*PART_W+:PART_W] <=
            PART_W'(x_s0_q[chunk*BYTE_W+:BYTE_W]) * PART_W'(y_s0_q[BYTE_W-1:0]);
      end
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        high_queue_q[0][chunk*PART_W+:PART_W] <=
            PART_W'(x_s0_q[chunk*BYTE_W+:BYTE_W]) * PART_W'(y_s0_q[2*BYTE_W-1:BYTE_W]);
      end
      retired_q[0] <= '0;
    end

    // Columns
    for (int column = 1; column <= CHUNKS; column++) begin
      if (valid_q[column]) begin
        running_q[column] <= RUNNING_W'(running_q[column-1] >> BYTE_W)
            + RUNNING_W'(low_queue_q[column-1][PART_W-1:0])
            + RUNNING_W'(high_queue_q[column-1][PART_W-1:0]);
        retired_q[column] <= retired_q[column-1]
            | (RETIRED_W'(running_q[column-1][BYTE_W-1:0]) << (BYTE_W * (column - 1)));
        if (column < CHUNKS) begin
          low_queue_q[column]  <= low_queue_q[column-1] >> PART_W;
          high_queue_q[column] <= high_queue_q[column-1] >> PART_W;
        end
      end
    end
  end

  assign result_valid = valid_q[LATENCY-1];
  assign result_tag = tag_q[LATENCY-1];
  assign result_product = PRODUCT_W'({running_q[CHUNKS], retired_q[CHUNKS]});
  assign busy = |valid_q;

endmodule
