// Global and ring registers of the host port, with the interrupt status and the
// cycle counters. Writes arrive as a one-cycle strobe with the captured address
// and data, and a read strobe registers the selected word for the next cycle.
// The registers, the interrupt status and each counter have their own gate, opened by
// the strobe, event or count that changes them, and only the cycle prescaler sees
// every edge.
`include "msl_assert.svh"

module msl_host_regs
  import msl_pkg::*;
  import msl_host_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               test_mode_i,
    input  logic                               force_clocks_i,
    input  logic                               we_i,
    input  logic                               re_i,
    input  logic             [  AxilAddrW-1:0] addr_i,
    input  logic             [  AxilDataW-1:0] wdata_i,
    output logic             [  AxilDataW-1:0] rdata_o,
    output logic                               irq_o,
    // front end, stream monitor and AGC
    output fe_cfg_t                            fe_cfg_o,
    output logic                               fe_enable_o,
    output logic             [           31:0] rate_k_o,
    output logic             [           31:0] stall_limit_o,
    output logic             [           15:0] agc_window_o,
    output logic                               agc_restart_o,
    output logic                               stream_clear_o,
    input  logic                               stream_break_i,
    input  logic                               break_i,
    input  logic                               clearing_i,
    input  logic             [           31:0] lost_count_i,
    input  sample_index_t                      sample_index_i,
    input  agc_stats_t                         agc_stats_i,
    input  logic             [           31:0] agc_seq_i,
    input  logic                               agc_done_i,
    // code generator and channels
    output code_gen_cfg_t                      code_gen_cfg_o,
    input  logic             [NumChannels-1:0] chan_active_i,
    input  logic             [NumChannels-1:0] chan_stopped_i,
    input  logic                               refused_i,
    input  logic                               lane_enable_i,
    // unit events
    input  logic                               acq_done_i,
    input  logic                               loss_of_lock_i,
    input  logic                               frame_sync_i,
    input  logic                               frame_loss_i,
    // rate switch and power control
    input  logic                               rs_commit_i,
    input  logic             [           31:0] rs_rate_k_i,
    input  logic             [           31:0] rs_period_int_i,
    input  logic             [           15:0] rs_period_frac_i,
    input  logic                               rs_irq_i,
    input  logic                               wake_irq_i,
    // unit register ports
    input  logic                               unit_timeout_i,
    input  logic             [NumRegUnits-1:0] unit_owed_i,
    // measurements
    output meas_cfg_t                          meas_cfg_o,
    output logic                               meas_enable_set_o,
    input  sample_index_t                      meas_next_i,
    input  logic             [           15:0] meas_done_seq_i,
    input  logic             [            6:0] meas_done_count_i,
    input  logic                               meas_done_i,
    // record rings
    output dma_ring_ctrl_t                     ring_ctrl_o,
    input  dma_ring_status_t                   ring_status_i
);

  localparam int unsigned RingIndexW = $clog2(NumDmaRings + 1);

  // Address fields
  logic                  ring_access;
  logic [RingIndexW-1:0] addr_ring;
  logic [  RingRegW-1:0] addr_ring_reg;
  logic [ AxilDataW-1:0] global_rdata;
  logic [ AxilDataW-1:0] global_rdata_q;

  assign ring_access   = (addr_i[AxilAddrW-1:RingStrideW+RingIndexW] ==
                          RingBlockBase[AxilAddrW-1:RingStrideW+RingIndexW]);
  assign addr_ring = addr_i[RingStrideW+:RingIndexW];
  assign addr_ring_reg = addr_i[2+:RingRegW];

  // Register clock
  // Open for a strobe, a rate-switch commit and the edge that ends each one-cycle output
  logic regs_pulse;
  logic regs_en;
  logic regs_clk;

  assign regs_en = we_i || re_i || rs_commit_i || regs_pulse || force_clocks_i || !rst_ni;

  msl_clock_gate u_regs_clock_gate (
      .clk_i      (clk_i),
      .en_i       (regs_en),
      .test_mode_i(test_mode_i),
      .clk_o      (regs_clk)
  );

  // Global registers
  logic          [               31:0]                           sample_hi_q;
  logic          [               31:0]                           meas_hi_q;
  logic          [               31:0]                           cycles_hi_cap_q;
  logic          [               31:0]                           lane_hi_cap_q;
  logic          [                6:0]                           fe_cfg_q;
  logic          [   BlankWindowW-1:0]                           blank_window_q;
  logic          [BlankThresholdW-1:0]                           blank_threshold_q;
  logic          [               31:0]                           rate_k_q;
  logic          [               31:0]                           stall_limit_q;
  logic          [               15:0]                           agc_window_q;
  code_gen_cfg_t                                                 code_gen_q;
  logic                                                          meas_enable_q;
  logic          [               31:0]                           meas_period_int_q;
  logic          [               15:0]                           meas_period_frac_q;
  logic                                                          meas_period_held_q;
  sample_index_t                                                 meas_first_q;
  logic          [    NumDmaRings-1:0][AxiAddrW-1:RecordOffsetW] ring_base_q;
  logic          [    NumDmaRings-1:0]                           ring_enable_q;
  logic          [    NumDmaRings-1:0][       RingSizeLog2W-1:0] ring_size_log2_q;
  logic          [    NumDmaRings-1:0][                    31:0] ring_read_index_q;
  logic          [         NumIrq-1:0]                           irq_enable_q;
  logic                                                          agc_restart_q;
  logic                                                          stream_clear_q;
  logic                                                          meas_enable_set_q;
  logic          [    NumDmaRings-1:0]                           ring_sync_q;
  logic          [    NumDmaRings-1:0]                           ring_restart_q;
  logic          [    NumDmaRings-1:0]                           ring_drops_clear_q;

  always_ff @(posedge regs_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_cfg_q           <= '0;
      blank_window_q     <= '0;
      blank_threshold_q  <= '0;
      rate_k_q           <= RateKReset;
      stall_limit_q      <= '0;
      agc_window_q       <= '0;
      code_gen_q.taps1   <= Taps1Reset;
      code_gen_q.taps2   <= Taps2Reset;
      code_gen_q.stages1 <= StagesReset;
      code_gen_q.stages2 <= StagesReset;
      code_gen_q.length  <= CodeLengthReset;
      meas_enable_q      <= 1'b0;
      meas_period_int_q  <= MeasPeriodReset;
      meas_period_frac_q <= '0;
      meas_period_held_q <= 1'b0;
      meas_first_q       <= '0;
      ring_base_q        <= '0;
      ring_enable_q      <= '0;
      ring_size_log2_q   <= '0;
      ring_read_index_q  <= '0;
      irq_enable_q       <= '0;
      agc_restart_q      <= 1'b0;
      stream_clear_q     <= 1'b0;
      meas_enable_set_q  <= 1'b0;
      ring_sync_q        <= '0;
      ring_restart_q     <= '0;
      ring_drops_clear_q <= '0;
    end else begin
      agc_restart_q      <= 1'b0;
      stream_clear_q     <= 1'b0;
      meas_enable_set_q  <= 1'b0;
      ring_sync_q        <= '0;
      ring_restart_q     <= '0;
      ring_drops_clear_q <= '0;
      if (we_i && ring_access) begin
        unique case (addr_ring_reg)
          RingBaseLo:    ring_base_q[addr_ring][31:RecordOffsetW] <= wdata_i[31:RecordOffsetW];
          RingBaseHi:    ring_base_q[addr_ring][AxiAddrW-1:32] <= wdata_i[AxiAddrW-33:0];
          RingCfg: begin
            ring_enable_q[addr_ring]    <= wdata_i[0];
            ring_size_log2_q[addr_ring] <= wdata_i[8+:RingSizeLog2W];
            ring_sync_q[addr_ring]      <= wdata_i[0];
          end
          RingReadIndex: ring_read_index_q[addr_ring] <= wdata_i;
          RingDrops:     ring_drops_clear_q[addr_ring] <= 1'b1;
          RingStatus:    ring_restart_q[addr_ring] <= wdata_i[0];
          default:       ;
        endcase
      end else if (we_i) begin
        unique case (addr_i)
          AddrFeCfg:        fe_cfg_q <= wdata_i[6:0];
          AddrFeBlank: begin
            blank_window_q    <= wdata_i[0+:BlankWindowW];
            blank_threshold_q <= wdata_i[8+:BlankThresholdW];
          end
          AddrFeRateK:      rate_k_q <= wdata_i;
          AddrFeStallLimit: stall_limit_q <= wdata_i;
          AddrFeStatus:     stream_clear_q <= wdata_i[0];
          AddrAgcWindow: begin
            agc_window_q  <= wdata_i[15:0];
            agc_restart_q <= 1'b1;
          end
          AddrCodeLfsr: begin
            code_gen_q.taps1   <= wdata_i[0+:LfsrW];
            code_gen_q.taps2   <= wdata_i[LfsrW+:LfsrW];
            code_gen_q.stages1 <= lfsr_stages_clamp(wdata_i[2*LfsrW+:LfsrStagesW]);
            code_gen_q.stages2 <= lfsr_stages_clamp(wdata_i[2*LfsrW+LfsrStagesW+:LfsrStagesW]);
          end
          AddrCodeLength:   code_gen_q.length <= wdata_i[ChipW-1:0];
          AddrMeasCtrl: begin
            meas_enable_q     <= wdata_i[0];
            meas_enable_set_q <= wdata_i[0];
          end
          AddrMeasPeriodInt: begin
            meas_period_int_q  <= wdata_i;
            meas_period_held_q <= 1'b1;
          end
          AddrMeasPeriodFrac: begin
            meas_period_frac_q <= wdata_i[15:0];
            meas_period_held_q <= 1'b0;
          end
          AddrMeasFirstLo:  meas_first_q[31:0] <= wdata_i;
          AddrMeasFirstHi:  meas_first_q[63:32] <= wdata_i;
          AddrIrqEnable:    irq_enable_q <= wdata_i[NumIrq-1:0];
          default:          ;
        endcase
      end

      // A completed rate switch loads the new rate constant and the whole latch period
      if (rs_commit_i) begin
        rate_k_q           <= rs_rate_k_i;
        meas_period_int_q  <= rs_period_int_i;
        meas_period_frac_q <= rs_period_frac_i;
        meas_period_held_q <= 1'b0;
      end
    end
  end

  // Configuration outputs
  assign fe_cfg_o.format          = sample_fmt_e'(fe_cfg_q[1:0]);
  assign fe_cfg_o.iq_swap         = fe_cfg_q[2];
  assign fe_cfg_o.spectral_inv    = fe_cfg_q[3];
  assign fe_cfg_o.blank_pin       = fe_cfg_q[5];
  assign fe_cfg_o.blank_det       = fe_cfg_q[6];
  assign fe_cfg_o.blank_window_m1 = blank_window_q;
  assign fe_cfg_o.blank_threshold = blank_threshold_q;
  assign fe_enable_o              = fe_cfg_q[4];
  assign rate_k_o                 = rate_k_q;
  assign stall_limit_o            = stall_limit_q;
  assign agc_window_o             = agc_window_q;
  assign agc_restart_o            = agc_restart_q;
  assign stream_clear_o           = stream_clear_q;
  assign code_gen_cfg_o           = code_gen_q;
  assign meas_cfg_o.enable        = meas_enable_q;
  assign meas_cfg_o.period_int    = meas_period_int_q;
  assign meas_cfg_o.period_frac   = meas_period_frac_q;
  assign meas_cfg_o.period_held   = meas_period_held_q;
  assign meas_cfg_o.first         = meas_first_q;
  assign meas_enable_set_o        = meas_enable_set_q;
  assign ring_ctrl_o.enable       = ring_enable_q;
  assign ring_ctrl_o.size_log2    = ring_size_log2_q;
  assign ring_ctrl_o.read_index   = ring_read_index_q;
  assign ring_ctrl_o.sync         = ring_sync_q;
  assign ring_ctrl_o.restart      = ring_restart_q;
  assign ring_ctrl_o.drops_clear  = ring_drops_clear_q;

  for (genvar r = 0; r < NumDmaRings; r++) begin : g_ring_base
    assign ring_ctrl_o.base[r] = {ring_base_q[r], RecordOffsetW'(0)};
  end

  // One-cycle outputs end on the next edge
  assign regs_pulse = agc_restart_q || stream_clear_q || meas_enable_set_q ||
      (ring_sync_q != '0) || (ring_restart_q != '0) || (ring_drops_clear_q != '0);

  // Interrupt status
  // An event wins over a clear in the same cycle, so the clear mask is applied
  // before the events are merged in.
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_event;
  logic [NumIrq-1:0] irq_clear;
  logic              irq_q;

  always_comb begin
    irq_event                 = '0;
    irq_event[IrqChanStop]    = |chan_stopped_i;
    irq_event[IrqStreamBreak] = break_i;
    irq_event[IrqMeasDone]    = meas_done_i;
    irq_event[IrqRingFull]    = ring_status_i.full;
    irq_event[IrqRingError]   = ring_status_i.error;
    irq_event[IrqAgc]         = agc_done_i;
    irq_event[IrqAcqDone]     = acq_done_i;
    irq_event[IrqLossOfLock]  = loss_of_lock_i;
    irq_event[IrqRefused]     = refused_i;
    irq_event[IrqFrameSync]   = frame_sync_i;
    irq_event[IrqFrameLoss]   = frame_loss_i;
    irq_event[IrqRateSwitch]  = rs_irq_i;
    irq_event[IrqWake]        = wake_irq_i;
    irq_event[IrqUnitTimeout] = unit_timeout_i;
  end

  assign irq_clear = (we_i && (addr_i == AddrIrqStatus)) ? wdata_i[NumIrq-1:0] : '0;

  // Event clock
  // An event opens the gate in the cycle it arrives, so it is taken on that edge. A write can
  // clear a status or stopped bit or change the enables, and the line follows the status one
  // edge later.
  logic event_en;
  logic event_clk;

  assign event_en = (irq_event != '0) || we_i || (irq_q != |(irq_status_q & irq_enable_q)) ||
      force_clocks_i || !rst_ni;

  msl_clock_gate u_event_clock_gate (
      .clk_i      (clk_i),
      .en_i       (event_en),
      .test_mode_i(test_mode_i),
      .clk_o      (event_clk)
  );

  always_ff @(posedge event_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Stopped channels
  logic [NumChannels-1:0] stopped_q;
  logic [NumChannels-1:0] stopped_clear;

  always_comb begin
    stopped_clear = '0;
    if (we_i) begin
      if (addr_i == AddrChStoppedLo) begin
        stopped_clear[31:0] = wdata_i;
      end
      if (addr_i == AddrChStoppedHi) begin
        stopped_clear[63:32] = wdata_i;
      end
    end
  end

  always_ff @(posedge event_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= '0;
    end else begin
      stopped_q <= (stopped_q & ~stopped_clear) | chan_stopped_i;
    end
  end

  // Unit timeouts
  // Any write of UNIT_TIMEOUT clears the count, and a timeout in the same cycle counts after it
  logic [UnitTimeoutCountW-1:0] unit_timeout_count_q;
  logic                         unit_timeout_clear;

  assign unit_timeout_clear = we_i && (addr_i == AddrUnitTimeout);

  always_ff @(posedge event_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_timeout_count_q <= '0;
    end else if (unit_timeout_clear) begin
      unit_timeout_count_q <= UnitTimeoutCountW'(unit_timeout_i);
    end else if (unit_timeout_i && (unit_timeout_count_q != '1)) begin
      unit_timeout_count_q <= unit_timeout_count_q + 1'b1;
    end
  end

  // Cycle counters
  // CYCLES keeps a four-bit prescaler on the free-running clock, whose carry opens the upper part
  // in the cycle it wraps, so both parts move on the same edge. LANE_CYCLES runs on a gate that
  // the lane's enable opens. The carry into each high half is the all-ones test of the part
  // below it, which selects an increment computed beside it.
  localparam int unsigned PrescaleW = 4;

  logic [ PrescaleW-1:0] cycles_prescale_q;
  logic [31-PrescaleW:0] cycles_upper_q;
  logic [          31:0] cycles_lo_q;
  logic [          31:0] cycles_hi_q;
  logic                  cycles_en;
  logic                  cycles_clk;
  logic [          31:0] lane_lo_q;
  logic [          31:0] lane_hi_q;
  logic                  lane_wrap_q;
  logic                  lane_en;
  logic                  lane_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_prescale_q <= '0;
    end else begin
      cycles_prescale_q <= cycles_prescale_q + 1'b1;
    end
  end

  assign cycles_en = (cycles_prescale_q == '1) || !rst_ni;

  msl_clock_gate u_cycles_clock_gate (
      .clk_i      (clk_i),
      .en_i       (cycles_en),
      .test_mode_i(test_mode_i),
      .clk_o      (cycles_clk)
  );

  always_ff @(posedge cycles_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_upper_q <= '0;
      cycles_hi_q    <= '0;
    end else begin
      cycles_upper_q <= cycles_upper_q + 1'b1;
      if (cycles_upper_q == '1) begin
        cycles_hi_q <= cycles_hi_q + 1'b1;
      end
    end
  end

  assign cycles_lo_q = {cycles_upper_q, cycles_prescale_q};

  assign lane_en     = lane_enable_i || !rst_ni;

  msl_clock_gate u_lane_clock_gate (
      .clk_i      (clk_i),
      .en_i       (lane_en),
      .test_mode_i(test_mode_i),
      .clk_o      (lane_clk)
  );

  always_ff @(posedge lane_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_lo_q   <= '0;
      lane_hi_q   <= '0;
      lane_wrap_q <= 1'b0;
    end else begin
      lane_lo_q   <= lane_lo_q + 1'b1;
      lane_wrap_q <= (lane_lo_q == 32'hFFFF_FFFE);
      if (lane_wrap_q) begin
        lane_hi_q <= lane_hi_q + 1'b1;
      end
    end
  end

  // Global read mux
  always_comb begin
    global_rdata = '0;
    if (ring_access) begin
      unique case (addr_ring_reg)
        RingBaseLo:     global_rdata[31:RecordOffsetW] = ring_base_q[addr_ring][31:RecordOffsetW];
        RingBaseHi:     global_rdata[AxiAddrW-33:0] = ring_base_q[addr_ring][AxiAddrW-1:32];
        RingCfg: begin
          global_rdata[0]                = ring_enable_q[addr_ring];
          global_rdata[8+:RingSizeLog2W] = ring_size_log2_q[addr_ring];
        end
        RingWriteIndex: global_rdata = ring_status_i.write_index[addr_ring];
        RingReadIndex:  global_rdata = ring_read_index_q[addr_ring];
        RingDrops:      global_rdata = ring_status_i.drops[addr_ring];
        RingStatus: begin
          global_rdata[0]   = ring_status_i.halted[addr_ring];
          global_rdata[2:1] = ring_status_i.resp[addr_ring];
          global_rdata[3]   = ring_status_i.busy[addr_ring];
        end
        default:        ;
      endcase
    end else begin
      unique case (addr_i)
        AddrId:             global_rdata = IdValue;
        AddrVersion:        global_rdata = VersionValue;
        AddrFeCfg:          global_rdata[6:0] = fe_cfg_q;
        AddrFeBlank: begin
          global_rdata[0+:BlankWindowW]    = blank_window_q;
          global_rdata[8+:BlankThresholdW] = blank_threshold_q;
        end
        AddrFeRateK:        global_rdata = rate_k_q;
        AddrFeStallLimit:   global_rdata = stall_limit_q;
        AddrFeStatus:       global_rdata[1:0] = {clearing_i, stream_break_i};
        AddrFeLost:         global_rdata = lost_count_i;
        AddrSampleIndexLo:  global_rdata = sample_index_i[31:0];
        AddrSampleIndexHi:  global_rdata = sample_hi_q;
        AddrAgcWindow:      global_rdata[15:0] = agc_window_q;
        AddrAgcSeq:         global_rdata = agc_seq_i;
        AddrAgcIMag:        global_rdata = agc_stats_i.i_mag;
        AddrAgcQMag:        global_rdata = agc_stats_i.q_mag;
        AddrAgcINeg:        global_rdata = agc_stats_i.i_neg;
        AddrAgcQNeg:        global_rdata = agc_stats_i.q_neg;
        AddrAgcBlanked:     global_rdata = agc_stats_i.blanked;
        AddrCodeLfsr: begin
          global_rdata = {
            4'b0, code_gen_q.stages2, code_gen_q.stages1, code_gen_q.taps2, code_gen_q.taps1
          };
        end
        AddrCodeLength:     global_rdata[ChipW-1:0] = code_gen_q.length;
        AddrMeasCtrl:       global_rdata[0] = meas_enable_q;
        AddrMeasPeriodInt:  global_rdata = meas_period_int_q;
        AddrMeasPeriodFrac: global_rdata[15:0] = meas_period_frac_q;
        AddrMeasFirstLo:    global_rdata = meas_first_q[31:0];
        AddrMeasFirstHi:    global_rdata = meas_first_q[63:32];
        AddrMeasStatus:     global_rdata[22:0] = {meas_done_count_i, meas_done_seq_i};
        AddrMeasNextLo:     global_rdata = meas_next_i[31:0];
        AddrMeasNextHi:     global_rdata = meas_hi_q;
        AddrIrqStatus:      global_rdata[NumIrq-1:0] = irq_status_q;
        AddrIrqEnable:      global_rdata[NumIrq-1:0] = irq_enable_q;
        AddrCyclesLo:       global_rdata = cycles_lo_q;
        AddrCyclesHi:       global_rdata = cycles_hi_cap_q;
        AddrLaneCyclesLo:   global_rdata = lane_lo_q;
        AddrLaneCyclesHi:   global_rdata = lane_hi_cap_q;
        AddrChActiveLo:     global_rdata = chan_active_i[31:0];
        AddrChActiveHi:     global_rdata = chan_active_i[63:32];
        AddrChStoppedLo:    global_rdata = stopped_q[31:0];
        AddrChStoppedHi:    global_rdata = stopped_q[63:32];
        AddrUnitTimeout: begin
          global_rdata[0+:UnitTimeoutCountW]     = unit_timeout_count_q;
          global_rdata[UnitOwedLsb+:NumRegUnits] = unit_owed_i;
        end
        default:            ;
      endcase
    end
  end

  // High halves captured by low reads
  logic read_launch;

  assign read_launch = re_i && !ring_access;

  always_ff @(posedge regs_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      global_rdata_q  <= '0;
      sample_hi_q     <= '0;
      meas_hi_q       <= '0;
      cycles_hi_cap_q <= '0;
      lane_hi_cap_q   <= '0;
    end else begin
      if (re_i) begin
        global_rdata_q <= global_rdata;
      end
      if (read_launch && (addr_i == AddrSampleIndexLo)) begin
        sample_hi_q <= sample_index_i[63:32];
      end
      if (read_launch && (addr_i == AddrMeasNextLo)) begin
        meas_hi_q <= meas_next_i[63:32];
      end
      if (read_launch && (addr_i == AddrCyclesLo)) begin
        cycles_hi_cap_q <= cycles_hi_q;
      end
      if (read_launch && (addr_i == AddrLaneCyclesLo)) begin
        lane_hi_cap_q <= lane_hi_q;
      end
    end
  end

  assign rdata_o = global_rdata_q;

  `MSL_ASSERT_KNOWN(StrobesKnown, {we_i, re_i}, clk_i, rst_ni)

  // Every strobe, commit, event and count is taken on an edge its gate lets through
  `MSL_ASSERT(StrobeOnOpenEdge, we_i || re_i || rs_commit_i |-> regs_en, clk_i, rst_ni)
  `MSL_ASSERT(EventOnOpenEdge, (irq_event != '0) |-> event_en, clk_i, rst_ni)
  `MSL_ASSERT(CountOnOpenEdge, lane_enable_i |-> lane_en, clk_i, rst_ni)
  `MSL_ASSERT(OneAccess, !(we_i && re_i), clk_i, rst_ni)
  `MSL_ASSERT(RingInRange, (we_i || re_i) && ring_access |-> 32'(addr_ring) < NumDmaRings, clk_i,
              rst_ni)

endmodule
