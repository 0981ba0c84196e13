// Synchronous FIFO on a one-read one-write RAM with a show-ahead output stage
module tbs_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned SLICES  = 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic push_fire;
  logic pop_fire;

  logic [ADDR_W-1:0] write_addr_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic [COUNT_W-1:0] stored_q;
  logic [COUNT_W-1:0] count_q;
  logic read_pending_q;
  logic active_q;

  logic head_valid_q;
  logic skid_valid_q;
  logic [WIDTH-1:0] head_data_q;
  logic [WIDTH-1:0] skid_data_q;

  logic [1:0] stage_used;
  logic stage_room_after_pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [WIDTH-1:0] ram_read_data;

  // Handshakes
  assign push_ready = active_q && (count_q < COUNT_W'(DEPTH));
  assign push_fire = push_valid && push_ready;
  assign pop_valid = head_valid_q;
  assign pop_fire = head_valid_q && pop_ready;
  assign pop_data = head_data_q;
  assign count = count_q;

  // Stage room and RAM traffic
  // A read issued now lands a cycle later. We count the word already in flight and take no
  // credit for a pop in that later cycle, so the stage can never overflow. The pop of this
  // cycle does count, which puts pop_ready one gate ahead of the RAM's read enable and keeps
  // a two-entry stage enough for full rate.
  assign stage_used = {1'b0, head_valid_q} + {1'b0, skid_valid_q} + {1'b0, read_pending_q}
      - {1'b0, pop_fire};
  assign stage_room_after_pop = (stage_used <= 2'd1);
  assign ram_read = (stored_q != '0) && stage_room_after_pop;
  assign bypass = push_fire && (stored_q == '0) && stage_room_after_pop;
  assign ram_write = push_fire && !bypass;

  tbs_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk         (clk),
      .write_enable(ram_write),
      .write_addr  (write_addr_q),
      .write_data  (push_data),
      .read_enable (ram_read),
      .read_addr   (read_addr_q),
      .read_data   (ram_read_data)
  );

  // Out of reset
  // push_ready stays low until the first edge after reset, so no push is taken in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // RAM pointers and fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (ram_write) begin
      write_addr_q <= (write_addr_q == LAST_ADDR) ? '0 : write_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_q <= '0;
    end else if (ram_read) begin
      read_addr_q <= (read_addr_q == LAST_ADDR) ? '0 : read_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (ram_write != ram_read) begin
      stored_q <= ram_write ? stored_q + 1'b1 : stored_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= ram_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Output stage
  // The words left after a pop come first, then the word the RAM returns, then a bypassed push.
  // A bypass may land together with the last RAM word, because sending it through the RAM
  // would leave the stage empty for a cycle. The stage room check keeps the total at two.
  logic [1:0] kept_count;
  logic [1:0] stage_count;

  assign kept_count  = {1'b0, head_valid_q} + {1'b0, skid_valid_q} - {1'b0, pop_fire};
  assign stage_count = kept_count + {1'b0, read_pending_q} + {1'b0, bypass};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (pop_fire || read_pending_q || bypass) begin
      head_valid_q <= (stage_count != 2'd0);
      skid_valid_q <= (stage_count == 2'd2);
    end
  end

  // Slice steering
  // With more than one slice, each data slice steers by a kept copy of the read flag and a pop
  // with gates of its own. Synthesis must keep the copies apart, or one flag drives every data
  // bit again. A single slice uses the flag and pop of the control.
  localparam int unsigned SLICE_W = (WIDTH + SLICES - 1) / SLICES;

  logic [SLICES-1:0] slice_pending;
  logic [SLICES-1:0] slice_pop;

  if (SLICES == 0 || (SLICES - 1) * SLICE_W >= WIDTH) begin : g_bad_slices
    $error("tbs_fifo: SLICES must leave every slice at least one bit");
  end

  if (SLICES == 1) begin : g_whole
    assign slice_pending = read_pending_q;
    assign slice_pop = pop_fire;
  end else begin : g_sliced
    (* keep *)logic [SLICES-1:0] read_pending_copy_q;
    (* dont_touch *)
    logic [SLICES-1:0] pop_copy;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pending_copy_q <= '0;
      end else begin
        read_pending_copy_q <= {SLICES{ram_read}};
      end
    end

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_pop
      assign pop_copy[slice] = head_valid_q && pop_ready;
    end

    assign slice_pending = read_pending_copy_q;
    assign slice_pop = pop_copy;
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    localparam int unsigned LOW = slice * SLICE_W;
    localparam int unsigned HIGH = (LOW + SLICE_W < WIDTH) ? LOW + SLICE_W : WIDTH;

    logic [         1:0] slice_kept;
    logic                arrive_valid;
    logic [HIGH-LOW-1:0] arrive_data;
    logic [HIGH-LOW-1:0] arrive_second;
    logic [HIGH-LOW-1:0] kept_first;
    logic                head_load;
    logic                skid_load;

    assign slice_kept = {1'b0, head_valid_q} + {1'b0, skid_valid_q} - {1'b0, slice_pop[slice]};
    assign arrive_valid = slice_pending[slice] || bypass;
    assign arrive_data = slice_pending[slice] ? ram_read_data[HIGH-1:LOW] : push_data[HIGH-1:LOW];
    assign arrive_second = push_data[HIGH-1:LOW];
    assign kept_first = slice_pop[slice] ? skid_data_q[HIGH-1:LOW] : head_data_q[HIGH-1:LOW];
    assign head_load = slice_pop[slice] || (!head_valid_q && arrive_valid);
    assign skid_load = (slice_pop[slice] || arrive_valid) && (slice_kept != 2'd2);

    always_ff @(posedge clk) begin
      if (head_load) begin
        head_data_q[HIGH-1:LOW] <= (slice_kept != 2'd0) ? kept_first : arrive_data;
      end
    end

    always_ff @(posedge clk) begin
      if (skid_load) begin
        skid_data_q[HIGH-1:LOW] <= (slice_kept == 2'd0) ? arrive_second : arrive_data;
      end
    end
  end

endmodule
