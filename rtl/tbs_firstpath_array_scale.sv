// Amplitude scaling of the first-path multiplier array
//
// An amplitude is the 35-lane total times the reciprocal of the pulse energy, shifted down by
// RECIP_SHIFT and rounded to nearest. The reciprocal is taken in three 16-bit chunks, each
// product is registered, and the shifted chunks are added with the rounding half in the next
// stage.
module tbs_firstpath_array_scale
  import tbs_firstpath_pkg::*;
  import tbs_firstpath_table_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  total_valid,
    input  op_tag_t               total_tag,
    input  logic    [TOTAL_W-1:0] total,
    output logic                  scale_valid,
    output op_tag_t               scale_tag,
    output logic    [  AMP_W-1:0] scale_value,
    output logic                  scale_overflow
);

  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = RECIP_W / CHUNK_W;
  localparam int unsigned CHUNK_PROD_W = TOTAL_W + CHUNK_W + 1;
  localparam int unsigned SCALED_W = TOTAL_W + RECIP_W + 1;
  localparam int unsigned WHOLE_W = SCALED_W - RECIP_SHIFT;

  // Total
  logic a_valid_q;
  op_tag_t a_tag_q;
  logic [TOTAL_W-1:0] a_total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= total_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (total_valid) begin
      a_tag_q   <= total_tag;
      a_total_q <= total;
    end
  end

  // Chunk products
  // Each product is written as the sum of the total shifted to every set bit of its chunk. A
  // product by the constant chunk is the same adders after synthesis, but the equivalence
  // checker could not prove that form against the netlist within 30 minutes, and it proves this
  // one in about two and a half.
  logic p_valid_q;
  op_tag_t p_tag_q;
  logic [CHUNKS-1:0][CHUNK_PROD_W-1:0] p_chunk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      p_tag_q <= a_tag_q;
      for (int c = 0; c < int'(CHUNKS); c++) begin
        logic signed [CHUNK_PROD_W-1:0] product;
        product = '0;
        for (int b = 0; b < int'(CHUNK_W); b++) begin
          if (RECIP[c*CHUNK_W+b]) begin
            product = product + (CHUNK_PROD_W'($signed(a_total_q)) <<< b);
          end
        end
        p_chunk_q[c] <= product;
      end
    end
  end

  // Chunks weighted and rounded
  logic s_valid_q;
  op_tag_t s_tag_q;
  logic [WHOLE_W-1:0] s_whole_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid_q <= 1'b0;
    end else begin
      s_valid_q <= p_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p_valid_q) begin
      logic signed [SCALED_W-1:0] scaled;
      s_tag_q <= p_tag_q;
      scaled = SCALED_W'(1) <<< (RECIP_SHIFT - 1);
      for (int c = 0; c < int'(CHUNKS); c++) begin
        scaled = scaled + (SCALED_W'($signed(p_chunk_q[c])) <<< (c * CHUNK_W));
      end
      s_whole_q <= scaled[SCALED_W-1:RECIP_SHIFT];
    end
  end

  logic signed [WHOLE_W-1:0] amp_whole;

  assign amp_whole = $signed(s_whole_q);
  assign scale_valid = s_valid_q;
  assign scale_tag = s_tag_q;
  assign scale_value = AMP_W'(amp_whole);
  assign scale_overflow = !(&amp_whole[WHOLE_W-1:AMP_W-1]) && (|amp_whole[WHOLE_W-1:AMP_W-1]);

endmodule
