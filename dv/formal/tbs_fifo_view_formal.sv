// Words of one tbs_fifo in order, oldest first, and the invariants of its counts and pointers
module tbs_fifo_view_formal #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          check,
    input  logic                          fresh,
    input  logic                          active,
    input  logic                          head_valid,
    input  logic                          skid_valid,
    input  logic                          read_pending,
    input  logic [  WIDTH-1:0]            head_data,
    input  logic [  WIDTH-1:0]            skid_data,
    input  logic [  WIDTH-1:0]            read_data,
    input  logic [  WIDTH-1:0]            storage     [DEPTH],
    input  logic [ ADDR_W-1:0]            read_addr,
    input  logic [ ADDR_W-1:0]            write_addr,
    input  logic [COUNT_W-1:0]            stored,
    input  logic [COUNT_W-1:0]            count,
    output logic [  DEPTH+2:0][WIDTH-1:0] element
);

  logic [COUNT_W+1:0] stage;
  logic [ADDR_W:0] write_expected;

  always_comb begin
    element = '0;
    stage   = '0;
    if (head_valid) begin
      element[stage] = head_data;
      stage = stage + 1'b1;
    end
    if (skid_valid) begin
      element[stage] = skid_data;
      stage = stage + 1'b1;
    end
    if (read_pending) begin
      element[stage] = read_data;
      stage = stage + 1'b1;
    end
    for (int word = 0; word < int'(DEPTH); word++) begin
      if (COUNT_W'(word) < stored) begin
        element[stage+word] = storage[(32'(read_addr)+word)%DEPTH];
      end
    end
    write_expected = (ADDR_W + 1)'((32'(read_addr) + 32'(stored)) % DEPTH);
  end

  always_ff @(posedge clk) begin
    if (check) begin
      assert (active);
      assert (!skid_valid || head_valid);
      assert (2'(head_valid) + 2'(skid_valid) + 2'(read_pending) <= 2'd2);
      assert (stored <= COUNT_W'(DEPTH));
      assert (32'(count) == 32'(head_valid) + 32'(skid_valid) + 32'(read_pending) + 32'(stored));
      assert (count <= COUNT_W'(DEPTH));
      assert (32'(read_addr) < DEPTH);
      assert ({1'b0, write_addr} == write_expected);
    end
    if (fresh) begin
      assert (!active && !head_valid && !skid_valid && !read_pending);
      assert (stored == '0 && count == '0 && read_addr == '0 && write_addr == '0);
    end
  end

endmodule
