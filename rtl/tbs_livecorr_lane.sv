// One live-correlator lane: the on-time and mid-chip sums of one window tap
//
// Each chip of the cycle is passed, negated or zeroed by its own code chip, and the two weighted
// chips are added into a registered step, so the three-input sum is split at that register. The
// step then joins the running sum. At a capture end the finished sum goes into the lane's slot of
// the result bank, and the sum restarts from the part of the cycle that belongs to the next
// capture (chip 1 when chip 0 ended a capture, else nothing). Every capture start also restarts
// the sum, so whatever an abandoned capture left behind is dropped.
module tbs_livecorr_lane
  import tbs_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  chip_sample_t [1:0] chip_ontime,
    input  chip_sample_t [1:0] chip_midchip,
    input  logic         [1:0] chip_valid,
    input  logic         [1:0] chip_start,
    input  logic         [1:0] chip_end,
    input  code_chip_e   [1:0] chip_code,
    input  logic               bank_write,
    output tap_t               bank_ontime,
    output tap_t               bank_midchip
);

  localparam int unsigned RAILS = 4;
  localparam int unsigned WEIGHED_W = CHIP_W + 1;
  localparam int unsigned STEP_W = CHIP_W + 2;

  logic signed [   CHIP_W-1:0] sample    [    2] [RAILS];
  logic signed [WEIGHED_W-1:0] weighed   [    2] [RAILS];
  logic signed [   STEP_W-1:0] step      [RAILS];
  logic signed [WEIGHED_W-1:0] opening   [RAILS];

  logic                        active_q;
  logic                        restart_q;
  logic                        fresh_q;
  logic                        write_q;
  logic                        live_q;
  logic signed [   STEP_W-1:0] step_q    [RAILS];
  logic signed [WEIGHED_W-1:0] opening_q [RAILS];
  logic signed [    TAP_W-1:0] sum_q     [RAILS];
  logic signed [    TAP_W-1:0] sum       [RAILS];
  logic signed [    TAP_W-1:0] bank_q    [RAILS];

  // Rails: on-time i and q, mid-chip i and q
  for (genvar c = 0; c < 2; c++) begin : g_chip
    assign sample[c][0] = chip_ontime[c].i;
    assign sample[c][1] = chip_ontime[c].q;
    assign sample[c][2] = chip_midchip[c].i;
    assign sample[c][3] = chip_midchip[c].q;

    for (genvar r = 0; r < RAILS; r++) begin : g_rail
      always_comb begin
        unique case ({
          chip_valid[c], chip_code[c]
        })
          {1'b1, CHIP_PLUS} : weighed[c][r] = WEIGHED_W'(sample[c][r]);
          {1'b1, CHIP_MINUS} : weighed[c][r] = -WEIGHED_W'(sample[c][r]);
          default: weighed[c][r] = '0;
        endcase
      end
    end
  end

  // Split of the cycle at a capture end, or before chip 1 when it starts a capture
  logic split;

  assign split = chip_end[0] || (chip_valid[1] && chip_start[1]);

  for (genvar r = 0; r < RAILS; r++) begin : g_split
    always_comb begin
      if (split) begin
        step[r]    = STEP_W'(weighed[0][r]);
        opening[r] = weighed[1][r];
      end else begin
        step[r]    = STEP_W'(weighed[0][r]) + STEP_W'(weighed[1][r]);
        opening[r] = '0;
      end
    end
  end

  // Step register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      restart_q <= 1'b0;
      fresh_q   <= 1'b0;
      write_q   <= 1'b0;
    end else begin
      active_q  <= |chip_valid;
      restart_q <= |(chip_valid & chip_end) || (chip_valid[1] && chip_start[1]);
      fresh_q   <= chip_valid[0] && chip_start[0];
      write_q   <= bank_write;
    end
  end

  always_ff @(posedge clk) begin
    if (|chip_valid) begin
      step_q    <= step;
      opening_q <= opening;
    end
  end

  // Running sums
  for (genvar r = 0; r < RAILS; r++) begin : g_sum
    assign sum[r] = ((live_q && !fresh_q) ? sum_q[r] : '0) + TAP_W'(step_q[r]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else if (active_q) begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (active_q) begin
      for (int r = 0; r < RAILS; r++) begin
        sum_q[r] <= restart_q ? TAP_W'(opening_q[r]) : sum[r];
      end
    end
  end

  // Result bank slot
  always_ff @(posedge clk) begin
    if (write_q) begin
      bank_q <= sum;
    end
  end

  assign bank_ontime.i  = bank_q[0];
  assign bank_ontime.q  = bank_q[1];
  assign bank_midchip.i = bank_q[2];
  assign bank_midchip.q = bank_q[3];

endmodule
