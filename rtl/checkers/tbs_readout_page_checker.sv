// Assertions for the readout's page-split burst addresses
module tbs_readout_page_checker
  import tbs_pkg::*;
  import tbs_readout_pkg::*;
#(
    parameter  int unsigned MAX_BURST  = 16,
    localparam int unsigned PAGE_LOW_W = BEAT_BYTES_LOG2 + PAGE_BEATS_LOG2,
    localparam int unsigned PAGE_W     = AXI_ADDR_W - PAGE_LOW_W
) (
    input logic              clk,
    input logic              rst_n,
    input logic              aw_load,
    input logic              aw_start,
    input logic              aw_start_carry,
    input logic              aw_sizing,
    input logic              aw_load_carry,
    input logic              payload_issue,
    input logic              payload_last,
    input logic              payload_cross,
    input logic [PAGE_W-1:0] payload_page,
    input logic [PAGE_W-1:0] payload_page_next,
    input logic [PAGE_W-1:0] slot_page,
    input logic [PAGE_W-1:0] slot_page_next,
    input logic [PAGE_W-1:0] alloc_page,
    input logic [PAGE_W-1:0] alloc_page_next,
    input logic              hdr_load,
    input logic              header_issue,
    input logic              header_last,
    input logic              header_cross,
    input logic [PAGE_W-1:0] header_page,
    input logic [PAGE_W-1:0] header_page_next
);

  // Checks begin at the first reset
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic armed;

  tbs_checker_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  // A page holds this many full bursts, so a payload that has crossed once crosses again only
  // that many bursts later. The header offset moves a payload at most six beats into a page,
  // which still leaves the crossing on the last of those bursts.
  localparam int unsigned SPACING = (1 << PAGE_BEATS_LOG2) / MAX_BURST;
  localparam int unsigned BURSTS_W = 8;

  // Payload bursts since the record's last page change
  logic payload_crossed_q;
  logic [BURSTS_W-1:0] payload_bursts_q;
  logic header_crossed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_crossed_q <= 1'b0;
      payload_bursts_q  <= '0;
      header_crossed_q  <= 1'b0;
    end else begin
      if (aw_load || aw_start) begin
        payload_crossed_q <= aw_start && aw_start_carry;
        payload_bursts_q  <= '0;
      end else if (aw_sizing && aw_load_carry) begin
        payload_crossed_q <= 1'b1;
        payload_bursts_q  <= '0;
      end else if (payload_issue) begin
        payload_crossed_q <= payload_crossed_q || payload_cross;
        payload_bursts_q <= payload_cross ? '0
            : (payload_bursts_q == '1) ? payload_bursts_q : payload_bursts_q + 1'b1;
      end
      if (hdr_load) begin
        header_crossed_q <= 1'b0;
      end else if (header_issue && header_cross) begin
        header_crossed_q <= 1'b1;
      end
    end
  end

  // Page crossings of one payload at least SPACING bursts apart
  payload_crossings_apart_a :
  assert property (@(posedge clk) disable iff (!armed) payload_issue && payload_cross
      && payload_crossed_q |-> 32'(payload_bursts_q) + 1 >= SPACING)
  else
    $error(
        "readout: payload page crossed %0d bursts after the last", $sampled(payload_bursts_q) + 1
    );

  // The next page registered a cycle ahead is the right one wherever it is taken
  payload_next_page_a :
  assert property (@(posedge clk) disable iff (!armed) payload_issue && payload_cross |->
      payload_page_next == payload_page + 1'b1)
  else
    $error("readout: payload crosses into page %0h from page %0h", payload_page_next, payload_page);

  slot_next_page_a :
  assert property (@(posedge clk) disable iff (!armed) aw_sizing && aw_load_carry |->
      slot_page_next == slot_page + 1'b1)
  else
    $error("readout: header offset carries into page %0h from page %0h", slot_page_next, slot_page);

  start_next_page_a :
  assert property (@(posedge clk) disable iff (!armed) aw_start |->
      alloc_page_next == alloc_page + 1'b1)
  else
    $error(
        "readout: a record starts after page %0h with next page %0h", alloc_page, alloc_page_next
    );

  // A header crosses a page once at most
  header_one_crossing_a :
  assert property (@(posedge clk) disable iff (!armed) header_issue && header_cross |->
      !header_crossed_q)
  else $error("readout: a header crossed a page twice");

  header_next_page_a :
  assert property (@(posedge clk) disable iff (!armed) header_issue && header_cross |->
      header_page_next == header_page + 1'b1)
  else $error("readout: header crosses into page %0h from page %0h", header_page_next, header_page);

  // A record's count ends with its last burst
  payload_last_ends_a :
  assert property (@(posedge clk) disable iff (!armed) payload_issue && payload_last |=>
      !payload_issue)
  else $error("readout: a payload burst followed the record's last one without a load");

  header_last_ends_a :
  assert property (@(posedge clk) disable iff (!armed) header_issue && header_last |=>
      !header_issue)
  else $error("readout: a header burst followed the header's last one");

endmodule
