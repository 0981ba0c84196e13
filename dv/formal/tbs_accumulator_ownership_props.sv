// Ownership and per-bin order of the accumulator, checked by the formal proof
//
// We follow which buffers the post-correlator holds from the job and release handshakes and
// keep the post-correlator to its side of the protocol. The accumulation pipeline is read from
// its stage registers, so the per-bin orders need no counters that could start out of step.
//
// The environment is the post-correlator as built, and no freer: it reads only a buffer it
// holds, its first read of a job comes two or more cycles after it took the job (the job
// queue and the request are both registered), it never reads a buffer in the cycle of that
// buffer's release (the release is registered behind the last read), and it releases only a
// buffer it holds. Read order and pair numbers are left free, so the orders are proven for any
// order of reads.
module tbs_accumulator_ownership_props
  import tbs_pkg::*;
#(
    parameter  int unsigned PAIRS  = 4,
    localparam int unsigned WORD_W = (PAIRS > 1) ? $clog2(PAIRS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic [1:0] chip_valid,
    input logic       job_valid,
    input logic       job_ready,
    input logic       job_buffer,
    input logic       request_valid,
    input logic       request_buffer,
    input logic       response_valid,
    input logic       release_valid,
    input logic       release_buffer,

    // Ownership state
    input logic [BUFFERS-1:0] buffer_correlate,
    input logic [BUFFERS-1:0] job_pending,
    input logic               job_head,
    input logic               accepted,
    input logic               buffer,
    input logic [BUFFERS-1:0] clean,
    input logic [BUFFERS-1:0] released,
    input logic [        1:0] chip_accept_s0,
    input logic [        1:0] chip_buffer_s0,

    // Accumulation pipeline, s1 to s3 of each RAM lane and s1 to s2 of the wrap lane
    input logic                   clear_done_q,
    input logic [1:0]             rmw_bank_read_valid,
    input logic [1:0]             rmw_bank_read_buffer,
    input logic [1:0][WORD_W-1:0] rmw_bank_read_word,
    input logic [1:0]             rmw_valid_s2,
    input logic [1:0]             rmw_buffer_s2,
    input logic [1:0][WORD_W-1:0] rmw_word_s2,
    input logic [1:0]             rmw_bank_write_valid,
    input logic [1:0]             rmw_bank_write_buffer,
    input logic [1:0][WORD_W-1:0] rmw_bank_write_word,
    input logic                   rmw_wrap_valid_s1,
    input logic                   rmw_wrap_buffer_s1,
    input logic                   rmw_wrap_valid,
    input logic                   rmw_wrap_buffer,

    // Read port
    input logic              read_valid_s1,
    input logic              read_buffer_s1,
    input logic [WORD_W-1:0] read_pair_s1,
    input logic              read_clear_s1,
    input logic              read_wrap_hit_s1,
    input logic              read_valid_s2,

    // Read request copies of the banks, by buffer, lane and half
    input logic [BUFFERS-1:0][1:0][1:0]             bank_read_enable_s1,
    input logic [BUFFERS-1:0][1:0][1:0][WORD_W-1:0] bank_read_addr_s1
);

  // Buffers the post-correlator holds, for how many cycles (up to three), and the cycle after a
  // release
  logic [BUFFERS-1:0]      held_q;
  logic [BUFFERS-1:0][1:0] held_age_q;
  logic [BUFFERS-1:0]      released_q;
  logic [BUFFERS-1:0]      accepting;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_accepting
    assign accepting[b] = job_valid && job_ready && (job_buffer == 1'(b));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= '0;
      held_age_q <= '0;
      released_q <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        released_q[b] <= release_valid && (release_buffer == 1'(b));
        if (accepting[b]) begin
          held_q[b]     <= 1'b1;
          held_age_q[b] <= 2'd1;
        end else if (release_valid && (release_buffer == 1'(b))) begin
          held_q[b]     <= 1'b0;
          held_age_q[b] <= '0;
        end else if (held_q[b] && (held_age_q[b] != 2'd3)) begin
          held_age_q[b] <= held_age_q[b] + 2'd1;
        end
      end
    end
  end

  // Post-correlator and chip stream side of the protocol
  always_comb begin
    if (rst_n) begin
      if (request_valid) begin
        assume (held_q[request_buffer] && (held_age_q[request_buffer] >= 2'd2));
        assume (!(release_valid && (release_buffer == request_buffer)));
      end
      if (release_valid) begin
        assume (held_q[release_buffer]);
      end
    end
  end

  // Words the accumulator reached since the post-correlator last took the buffer
  logic [PAIRS-1:0] touched_q[BUFFERS];
  logic [BUFFERS-1:0] wrap_touched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q      <= '{default: '0};
      wrap_touched_q <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (accepting[b]) begin
          touched_q[b]      <= '0;
          wrap_touched_q[b] <= 1'b0;
        end else begin
          for (int lane = 0; lane < 2; lane++) begin
            if (rmw_bank_read_valid[lane] && (rmw_bank_read_buffer[lane] == 1'(b))) begin
              touched_q[b][rmw_bank_read_word[lane]] <= 1'b1;
            end
          end
          if (rmw_wrap_valid_s1 && (rmw_wrap_buffer_s1 == 1'(b))) begin
            wrap_touched_q[b] <= 1'b1;
          end
        end
      end
    end
  end

  // Request to response distance
  logic [ACC_READ_LATENCY-1:0] request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      request_q <= {request_q[ACC_READ_LATENCY-2:0], request_valid};
    end
  end

  // Any accumulation operation of a buffer still in flight, from the stage registers
  function automatic logic wrap_in_flight(input logic b);
    return (rmw_wrap_valid_s1 && (rmw_wrap_buffer_s1 == b))
        || (rmw_wrap_valid && (rmw_wrap_buffer == b));
  endfunction

  function automatic logic buffer_in_flight(input logic b);
    logic busy;
    busy = wrap_in_flight(b);
    for (int lane = 0; lane < 2; lane++) begin
      busy |= (rmw_bank_read_valid[lane] && (rmw_bank_read_buffer[lane] == b))
          || (rmw_valid_s2[lane] && (rmw_buffer_s2[lane] == b))
          || (rmw_bank_write_valid[lane] && (rmw_bank_write_buffer[lane] == b));
    end
    return busy;
  endfunction

  // An accumulation read, add or write of a word still in flight
  function automatic logic word_in_flight(input logic b, input logic [WORD_W-1:0] w,
                                          input int lane);
    return (rmw_bank_read_valid[lane] && (rmw_bank_read_buffer[lane] == b)
            && (rmw_bank_read_word[lane] == w))
        || (rmw_valid_s2[lane] && (rmw_buffer_s2[lane] == b) && (rmw_word_s2[lane] == w))
        || (rmw_bank_write_valid[lane] && (rmw_bank_write_buffer[lane] == b)
            && (rmw_bank_write_word[lane] == w));
  endfunction

  always_comb begin
    if (rst_n) begin
      for (int b = 0; b < BUFFERS; b++) begin
        // Exactly one owner: CORRELATE means queued for or held by the post-correlator
        assert (buffer_correlate[b] == (job_pending[b] || held_q[b]));
        assert (!(job_pending[b] && held_q[b]));

        // A clean buffer is idle and owned by the accumulator, or is being released now
        assert (!clean[b] || ((!buffer_correlate[b] || released[b])
                              && !(accepted && (buffer == 1'(b)))));
        assert (!released[b] || (release_valid && (release_buffer == 1'(b)) && held_q[b]));

        // Only the last operations of a capture are in flight when the post-correlator takes
        // its buffer: an operation in stage k started before the take, so the buffer has been
        // held for fewer than k cycles, and all have landed before its first read reaches the
        // banks
        for (int lane = 0; lane < 2; lane++) begin
          if (rmw_bank_read_valid[lane] && (rmw_bank_read_buffer[lane] == 1'(b))) begin
            assert (!held_q[b]);
            assert (!(read_valid_s1 && (read_buffer_s1 == 1'(b))));
          end
          if (rmw_valid_s2[lane] && (rmw_buffer_s2[lane] == 1'(b))) begin
            assert (!held_q[b] || (held_age_q[b] < 2'd2));
          end
          if (rmw_bank_write_valid[lane] && (rmw_bank_write_buffer[lane] == 1'(b))) begin
            assert (!held_q[b] || (held_age_q[b] < 2'd3));
            assert (clear_done_q);
            assert (!(read_valid_s1 && read_clear_s1 && (read_buffer_s1 == 1'(b))));
          end
        end
        if (rmw_wrap_valid_s1 && (rmw_wrap_buffer_s1 == 1'(b))) begin
          assert (!held_q[b]);
        end
        if (rmw_wrap_valid && (rmw_wrap_buffer == 1'(b))) begin
          assert (!held_q[b] || (held_age_q[b] < 2'd2));
          assert (!(read_valid_s1 && read_clear_s1 && (read_buffer_s1 == 1'(b))
                    && read_wrap_hit_s1));
        end

        // Words reached since the last take belong to the next capture
        assert (!(|touched_q[b]) || !held_q[b]);
        assert (!wrap_touched_q[b] || !held_q[b]);
        assert (!released_q[b] || (!(|touched_q[b]) && !wrap_touched_q[b] && !held_q[b]));
      end

      // The capture being accumulated owns its buffer, which may be released in the cycle
      // its first chip arrives
      assert (!accepted || !buffer_correlate[buffer]);
      for (int c = 0; c < 2; c++) begin
        assert (!chip_accept_s0[c] || !buffer_correlate[chip_buffer_s0[c]]
                || released[chip_buffer_s0[c]]);
      end

      // A job is offered from the cycle after its hand-over, in hand-over order
      assert (job_valid == job_pending[job_head]);
      assert (!(|job_pending) || job_pending[job_head]);

      // The post-correlator reads a bin only after its last accumulation write has landed,
      // and in fact after every accumulation operation of the buffer has
      if (read_valid_s1) begin
        assert (held_q[read_buffer_s1]);
        assert (!word_in_flight(read_buffer_s1, read_pair_s1, 0));
        assert (!word_in_flight(read_buffer_s1, read_pair_s1, 1));
        assert (!(read_wrap_hit_s1 && wrap_in_flight(read_buffer_s1)));
        assert (!buffer_in_flight(read_buffer_s1));
      end

      // The next capture reaches a bin only after the post-correlator has cleared it
      if (read_valid_s1 && read_clear_s1) begin
        assert (!touched_q[read_buffer_s1][read_pair_s1]);
        for (int lane = 0; lane < 2; lane++) begin
          assert (!(rmw_bank_read_valid[lane] && (rmw_bank_read_buffer[lane] == read_buffer_s1)
                    && (rmw_bank_read_word[lane] == read_pair_s1)));
        end
        if (read_wrap_hit_s1) begin
          assert (!wrap_touched_q[read_buffer_s1]);
          assert (!wrap_in_flight(read_buffer_s1));
        end
      end

      // Every bank's registered read request is the request of s1
      for (int b = 0; b < BUFFERS; b++) begin
        for (int lane = 0; lane < 2; lane++) begin
          for (int half = 0; half < 2; half++) begin
            assert (bank_read_enable_s1[b][lane][half]
                    == ((rmw_bank_read_valid[lane] && (rmw_bank_read_buffer[lane] == 1'(b)))
                        || (read_valid_s1 && (read_buffer_s1 == 1'(b)))));
            if (rmw_bank_read_valid[lane] && (rmw_bank_read_buffer[lane] == 1'(b))) begin
              assert (bank_read_addr_s1[b][lane][half] == rmw_bank_read_word[lane]);
            end
            if (read_valid_s1 && (read_buffer_s1 == 1'(b))) begin
              assert (bank_read_addr_s1[b][lane][half] == read_pair_s1);
            end
          end
        end
      end

      // Reachability of the cases above
      cover (read_valid_s1 && read_clear_s1 && release_valid && (release_buffer == read_buffer_s1));
      cover (job_valid && job_ready && rmw_bank_write_valid[0] && rmw_bank_write_valid[1]);
      cover (released_q[0] && chip_accept_s0[0] && (chip_buffer_s0[0] == 1'b0));
      cover (released[0] && chip_accept_s0[0] && (chip_buffer_s0[0] == 1'b0));
      cover (request_valid && (held_age_q[request_buffer] == 2'd2));
      cover (request_valid && (held_age_q[request_buffer] == 2'd2) && rmw_bank_write_valid[0]
             && (rmw_bank_write_buffer[0] == request_buffer));
      cover (read_valid_s1 && read_wrap_hit_s1 && read_clear_s1);
      cover (&job_pending);

      // Read data exactly ACC_READ_LATENCY cycles after the request
      assert (read_valid_s1 == request_q[0]);
      assert (read_valid_s2 == request_q[1]);
      assert (response_valid == request_q[ACC_READ_LATENCY-1]);
    end
  end

endmodule
