// Formal harness of tbs_fifo: a reference queue, and nothing lost, duplicated or reordered
module tbs_fifo_formal #(
    parameter int unsigned WIDTH  = 4,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned SLICES = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic               push_ready;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] queue_q          [DEPTH];
  logic [COUNT_W-1:0] queue_count_q;
  logic               first_q = 1'b1;
  logic               started_q = 1'b0;

  tbs_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .SLICES(SLICES)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // Reset in the first cycle
  // The solver starts registers anywhere, so these two start from declared values, and the
  // FIFO itself starts from a reset.
  always_ff @(posedge clk) begin
    first_q   <= 1'b0;
    started_q <= 1'b1;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Reference queue, head in entry 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + COUNT_W'(push_valid && push_ready)
          - COUNT_W'(pop_valid && pop_ready);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [WIDTH-1:0] shifted;
      shifted = (pop_valid && pop_ready && entry + 1 < DEPTH) ? queue_q[entry+1] : queue_q[entry];
      if (pop_valid && pop_ready) begin
        queue_q[entry] <= shifted;
      end
    end
    if (push_valid && push_ready) begin
      queue_q[INDEX_W'(queue_count_q-COUNT_W'(pop_valid&&pop_ready))] <= push_data;
    end
  end

  // Properties, also in tbs_fifo_checker as concurrent assertions
  always_comb begin
    if (rst_n && started_q) begin
      assert (count == queue_count_q);
      assert (count <= COUNT_W'(DEPTH));
      assert (!push_ready || count < COUNT_W'(DEPTH));
      assert ((count != '0) == pop_valid);
      assert (!pop_valid || pop_data == queue_q[0]);
    end
  end

endmodule
