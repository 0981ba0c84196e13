// Register read views of the control unit, one decoder shared by the read and the write port
module tbs_control_views
  import tbs_pkg::*;
  import tbs_control_pkg::*;
(
    input  logic           [         1:0][AXIL_ADDR_W-1:2] regs_views_addr,
    input  logic           [        15:0]                  regs_views_status,
    input  logic           [IRQ_BITS-1:0]                  regs_views_irq_status,
    input  logic           [IRQ_BITS-1:0]                  regs_views_irq_enable,
    input  logic           [         1:0]                  regs_views_run_kind,
    input  logic           [        31:0]                  regs_views_capture_count,
    input  logic           [        31:0]                  regs_views_time_lo,
    input  logic           [        31:0]                  regs_views_time_hi,
    input  logic           [        31:0]                  regs_views_trigger_time_lo,
    input  logic           [        31:0]                  regs_views_trigger_time_hi,
    input  logic           [        31:0]                  regs_views_captures_started,
    input  logic           [        31:0]                  regs_views_captures_dropped,
    input  logic           [        31:0]                  regs_views_records_published,
    input  logic           [        31:0]                  regs_views_records_discarded,
    input  logic           [        31:0]                  regs_views_slip_total,
    input  logic           [        31:0]                  regs_views_slip_last,
    input  logic                                           regs_views_dc_measure,
    input  ingress_stats_t                                 ingress_control_stats,
    input  logic           [         7:0]                  regs_views_stat_power_hi,
    input  logic           [         4:0]                  regs_views_stat_window,
    input  run_regs_t                                      regs_views_run_shadow,
    input  capture_regs_t                                  regs_views_capture_shadow,
    input  scramble_regs_t                                 regs_views_scramble_shadow,
    input  acq_status_t                                    acquisition_control_status,
    input  track_status_t                                  tracking_control_status,
    input  logic           [        31:0]                  missrun_regs_run_period_lo,
    input  logic           [        31:0]                  missrun_regs_run_period_hi,
    input  logic           [        31:0]                  missrun_regs_start_lo,
    input  logic           [        31:0]                  missrun_regs_start_hi,
    input  logic           [        31:0]                  missrun_regs_length,
    input  logic           [        31:4]                  regs_views_ring_base_lo,
    input  logic           [         7:0]                  regs_views_ring_base_hi,
    input  logic           [        23:4]                  regs_views_ring_stride,
    input  logic           [        15:0]                  regs_views_ring_count,
    input  logic           [        15:0]                  readout_control_producer,
    input  logic           [        15:0]                  regs_views_ring_consumer,
    output logic           [         1:0][           31:0] views_regs_view,
    output logic           [         1:0]                  views_regs_mapped
);

  logic [31:0] acq_status_word;
  logic [31:0] track_status_word;

  // The high power bits read through STAT_POWER_HI, which the register file latches
  logic unused_power_high;
  assign unused_power_high = ^ingress_control_stats.power[39:32];

  always_comb begin
    acq_status_word = '0;
    acq_status_word[1:0] = acquisition_control_status.state;
    acq_status_word[15:8] = acquisition_control_status.run_count;
    track_status_word = '0;
    track_status_word[1:0] = tracking_control_status.stage;
    track_status_word[2] = tracking_control_status.carrier_lock;
    track_status_word[3] = tracking_control_status.code_lock;
  end

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      views_regs_view[port]   = '0;
      views_regs_mapped[port] = 1'b1;
      unique casez ({
        regs_views_addr[port][AXIL_ADDR_W-1:2], 2'b00
      })
        ADDR_ID: views_regs_view[port] = BLOCK_ID;
        ADDR_VERSION: views_regs_view[port] = BLOCK_VERSION;
        ADDR_CTRL: views_regs_view[port] = '0;
        ADDR_STATUS: views_regs_view[port] = 32'(regs_views_status);
        ADDR_IRQ_STATUS: views_regs_view[port] = 32'(regs_views_irq_status);
        ADDR_IRQ_ENABLE: views_regs_view[port] = 32'(regs_views_irq_enable);
        ADDR_RUN_CONTROL: views_regs_view[port] = 32'(regs_views_run_kind);
        ADDR_CAPTURE_COUNT: views_regs_view[port] = regs_views_capture_count;
        ADDR_TIME_LO: views_regs_view[port] = regs_views_time_lo;
        ADDR_TIME_HI: views_regs_view[port] = regs_views_time_hi;
        ADDR_TRIGGER_TIME_LO: views_regs_view[port] = regs_views_trigger_time_lo;
        ADDR_TRIGGER_TIME_HI: views_regs_view[port] = regs_views_trigger_time_hi;
        ADDR_CAPTURES_STARTED: views_regs_view[port] = regs_views_captures_started;
        ADDR_CAPTURES_DROPPED: views_regs_view[port] = regs_views_captures_dropped;
        ADDR_RECORDS_PUBLISHED: views_regs_view[port] = regs_views_records_published;
        ADDR_RECORDS_DISCARDED: views_regs_view[port] = regs_views_records_discarded;
        ADDR_SLIP_TOTAL: views_regs_view[port] = regs_views_slip_total;
        ADDR_SLIP_LAST: views_regs_view[port] = regs_views_slip_last;
        ADDR_DC_CONTROL: views_regs_view[port] = 32'(regs_views_dc_measure);
        ADDR_STAT_POWER_LO: views_regs_view[port] = ingress_control_stats.power[31:0];
        ADDR_STAT_POWER_HI: views_regs_view[port] = 32'(regs_views_stat_power_hi);
        ADDR_STAT_PEAK: views_regs_view[port] = 32'(ingress_control_stats.peak);
        ADDR_CLIP_TOTAL: views_regs_view[port] = ingress_control_stats.clip_total;
        ADDR_STAT_DC:
        views_regs_view[port] = {
          4'd0, ingress_control_stats.dc_q, 4'd0, ingress_control_stats.dc_i
        };
        ADDR_STAT_WINDOW: views_regs_view[port] = 32'(regs_views_stat_window);
        ADDR_MODE: views_regs_view[port] = 32'(regs_views_run_shadow.mode);
        ADDR_CODE_LENGTH: views_regs_view[port] = 32'(regs_views_run_shadow.code_length);
        ADDR_CODE_COUNT: views_regs_view[port] = 32'(regs_views_capture_shadow.code_count);
        ADDR_PERIODS: views_regs_view[port] = 32'(regs_views_capture_shadow.periods);
        ADDR_FORMAT: views_regs_view[port] = 32'(regs_views_capture_shadow.format);
        ADDR_FLOOR_REMOVAL: views_regs_view[port] = 32'(regs_views_capture_shadow.floor_removal);
        ADDR_BIN_OFFSET: views_regs_view[port] = 32'(regs_views_run_shadow.bin_offset);
        ADDR_NOISE_WINDOW:
        views_regs_view[port] = {
          12'd0, regs_views_capture_shadow.noise_log2, 6'd0, regs_views_capture_shadow.noise_start
        };
        ADDR_CARRIER_FREQ: views_regs_view[port] = regs_views_run_shadow.carrier_freq;
        ADDR_CARRIER_PHASE: views_regs_view[port] = regs_views_run_shadow.carrier_phase;
        ADDR_TIMING_STEP_LO: views_regs_view[port] = regs_views_run_shadow.timing_step[31:0];
        ADDR_TIMING_STEP_HI: views_regs_view[port] = 32'(regs_views_run_shadow.timing_step[34:32]);
        ADDR_TIMING_PHASE: views_regs_view[port] = regs_views_run_shadow.timing_phase;
        ADDR_DC_SHIFT: views_regs_view[port] = 32'(regs_views_run_shadow.dc_shift);
        ADDR_DC_OFFSET:
        views_regs_view[port] = {
          4'd0, regs_views_run_shadow.dc_offset_q, 4'd0, regs_views_run_shadow.dc_offset_i
        };
        ADDR_FP_CONTROL:
        views_regs_view[port] = {
          9'd0, regs_views_capture_shadow.fp_window, regs_views_capture_shadow.fp_threshold
        };
        ADDR_TAP_SPACING: views_regs_view[port] = 32'(regs_views_capture_shadow.tap_spacing);
        ADDR_SCR_CONTROL:
        views_regs_view[port] = {
          16'd0, regs_views_scramble_shadow.periodic_count, 7'd0, regs_views_scramble_shadow.enable
        };
        ADDR_SCR_BURST: views_regs_view[port] = 32'(regs_views_scramble_shadow.burst_periods);
        ADDR_SCR_WINDOW:
        views_regs_view[port] = {
          5'd0,
          regs_views_scramble_shadow.noise_log2,
          2'd0,
          regs_views_scramble_shadow.noise_start,
          6'd0,
          regs_views_scramble_shadow.window_start
        };
        ADDR_SCR_MATCH: views_regs_view[port] = 32'(regs_views_scramble_shadow.match_factor);
        ADDR_SCR_ANCHOR_LO: views_regs_view[port] = regs_views_scramble_shadow.anchor[31:0];
        ADDR_SCR_ANCHOR_HI:
        views_regs_view[port] = 32'(regs_views_scramble_shadow.anchor[RUN_PERIOD_W-1:32]);
        {ADDR_SCR_KEY_BASE[15:4], 4'b??00} : views_regs_view[port] = '0;
        {
          ADDR_SCR_COUNTER_BASE[15:4], 4'b??00
        } :
        views_regs_view[port] = regs_views_scramble_shadow.counter[KS_BLOCK_W-1-32*regs_views_addr[port][3:2]-:32];
        ADDR_RUN_PERIOD_LO: views_regs_view[port] = missrun_regs_run_period_lo;
        ADDR_RUN_PERIOD_HI: views_regs_view[port] = missrun_regs_run_period_hi;
        ADDR_MISS_RUN_START_LO: views_regs_view[port] = missrun_regs_start_lo;
        ADDR_MISS_RUN_START_HI: views_regs_view[port] = missrun_regs_start_hi;
        ADDR_MISS_RUN_LENGTH: views_regs_view[port] = missrun_regs_length;
        ADDR_ACQ_CONTROL: views_regs_view[port] = 32'(regs_views_run_shadow.acq_segments);
        ADDR_ACQ_DETECT: views_regs_view[port] = 32'(regs_views_run_shadow.acq_detect);
        ADDR_ACQ_BIT: views_regs_view[port] = 32'(regs_views_run_shadow.acq_bit);
        ADDR_ACQ_COUNTS:
        views_regs_view[port] = {
          12'd0,
          regs_views_run_shadow.acq_noise_shift,
          regs_views_run_shadow.acq_loss_count,
          regs_views_run_shadow.acq_lock_count
        };
        ADDR_TRACK_CONTROL:
        views_regs_view[port] = {
          27'd0, regs_views_run_shadow.track_fll_enable, regs_views_run_shadow.track_log2_periods
        };
        ADDR_PLL_GAINS:
        views_regs_view[port] = {
          19'd0, regs_views_run_shadow.pll_integral, 3'd0, regs_views_run_shadow.pll_proportional
        };
        ADDR_DLL_GAINS:
        views_regs_view[port] = {
          19'd0, regs_views_run_shadow.dll_integral, 3'd0, regs_views_run_shadow.dll_proportional
        };
        ADDR_FLL_GAIN: views_regs_view[port] = 32'(regs_views_run_shadow.fll_shift);
        ADDR_LOCK_THRESHOLD:
        views_regs_view[port] = {
          regs_views_run_shadow.code_threshold, regs_views_run_shadow.lock_threshold
        };
        ADDR_ACQ_STATUS: views_regs_view[port] = acq_status_word;
        ADDR_ACQ_PHASE: views_regs_view[port] = 32'(acquisition_control_status.phase);
        ADDR_ACQ_NOISE: views_regs_view[port] = acquisition_control_status.noise;
        ADDR_ACQ_DWELLS: views_regs_view[port] = acquisition_control_status.dwells;
        ADDR_ACQ_EVENTS:
        views_regs_view[port] = {
          acquisition_control_status.misses, acquisition_control_status.detections
        };
        ADDR_TRACK_STATUS: views_regs_view[port] = track_status_word;
        ADDR_TRACK_FREQ: views_regs_view[port] = tracking_control_status.freq;
        ADDR_TRACK_RATE: views_regs_view[port] = tracking_control_status.rate;
        ADDR_TRACK_ERRORS:
        views_regs_view[port] = {
          tracking_control_status.code_error, tracking_control_status.phase_error
        };
        {
          ADDR_SLOT_BASE[15:6], 6'b??_??00
        } : begin
          unique case (regs_views_addr[port][3:2])
            SLOT_REG_KIND:
            views_regs_view[port] = 32'(regs_views_run_shadow.slot[regs_views_addr[port][5:4]].kind);
            SLOT_REG_LFSR_A:
            views_regs_view[port] = {
              4'd0,
              regs_views_run_shadow.slot[regs_views_addr[port][5:4]].lfsr_a.degree,
              4'd0,
              regs_views_run_shadow.slot[regs_views_addr[port][5:4]].lfsr_a.seed,
              regs_views_run_shadow.slot[regs_views_addr[port][5:4]].lfsr_a.taps
            };
            SLOT_REG_LFSR_B:
            views_regs_view[port] = {
              4'd0,
              regs_views_run_shadow.slot[regs_views_addr[port][5:4]].lfsr_b.degree,
              4'd0,
              regs_views_run_shadow.slot[regs_views_addr[port][5:4]].lfsr_b.seed,
              regs_views_run_shadow.slot[regs_views_addr[port][5:4]].lfsr_b.taps
            };
            SLOT_REG_MEM_BASE:
            views_regs_view[port] = 32'(regs_views_run_shadow.slot[regs_views_addr[port][5:4]].mem_base);
          endcase
        end
        ADDR_RING_BASE_LO: views_regs_view[port] = {regs_views_ring_base_lo, 4'd0};
        ADDR_RING_BASE_HI: views_regs_view[port] = 32'(regs_views_ring_base_hi);
        ADDR_RING_STRIDE: views_regs_view[port] = {8'd0, regs_views_ring_stride, 4'd0};
        ADDR_RING_COUNT: views_regs_view[port] = 32'(regs_views_ring_count);
        ADDR_RING_PRODUCER: views_regs_view[port] = 32'(readout_control_producer);
        ADDR_RING_CONSUMER: views_regs_view[port] = 32'(regs_views_ring_consumer);
        default: views_regs_mapped[port] = 1'b0;
      endcase
    end
  end

endmodule
