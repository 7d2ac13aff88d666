// Acquisition registers behind the unit register port
//
// Every request is decoded in its own cycle and answered in the next. The settings are read by
// the engine directly, so a write to one of them while busy is refused. A start while busy
// only sets START_REFUSED, and the result registers change only when a search ends without an
// error.
`include "msl_assert.svh"

module msl_acq_regs
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // unit register port
    input  logic                       req_valid_i,
    input  unit_reg_req_t              req_i,
    output logic                       rsp_valid_o,
    output unit_reg_rsp_t              rsp_o,
    // engine
    input  logic                       busy_i,
    output acq_cfg_t                   cfg_o,
    output logic                       start_o,
    output logic                       abort_o,
    input  logic                       done_i,
    input  acq_error_e                 error_i,
    input  acq_result_t                result_i,
    input  acq_handoff_status_t        handoff_i,
    input  logic                [31:0] cycles_i,
    input  sample_index_t              snapshot_i
);

  localparam int unsigned CtrlStart = 0;
  localparam int unsigned CtrlBusy = 1;
  localparam int unsigned CtrlHandoff = 3;
  localparam int unsigned CtrlAbort = 4;
  localparam int unsigned HiW = PowerW - AxilDataW;

  // Settings
  acq_cfg_t                 cfg_q;
  logic                     write_ok;
  logic                     setting;
  logic     [AxilAddrW-1:0] addr;

  assign addr    = {req_i.addr[AxilAddrW-1:2], 2'b00};
  assign setting = (addr >= RegCode) && (addr <= RegRequant);

  // Status and results
  logic                       done_q;
  logic                       found_q;
  logic                       handed_off_q;
  logic                       handoff_refused_q;
  logic                       start_refused_q;
  acq_error_e                 error_q;
  peak_t                      peak_q;
  peak_t                      second_q;
  block_t                     handoff_block_q;
  logic       [         31:0] cycles_q;
  logic       [      HiW-1:0] peak_hi_q;
  logic       [      HiW-1:0] second_hi_q;
  logic       [AxilDataW-1:0] start_hi_q;

  // Decode
  logic                       write;
  logic                       read;
  logic                       known;
  logic                       error;
  logic       [AxilDataW-1:0] rdata;

  assign write = req_valid_i && req_i.write;
  assign read  = req_valid_i && !req_i.write;

  always_comb begin
    known = 1'b1;
    rdata = '0;
    unique case (addr)
      RegCtrl: begin
        rdata[CtrlBusy]    = busy_i;
        rdata[CtrlHandoff] = cfg_q.handoff;
      end
      RegCode: begin
        rdata[CodeSeed1Lsb+:LfsrW]    = cfg_q.code.seed1;
        rdata[CodeSeed2Lsb+:LfsrW]    = cfg_q.code.seed2;
        rdata[CodeSourceBit]          = cfg_q.code.source;
        rdata[CodeSlotLsb+:CodeSlotW] = cfg_q.code.slot;
      end
      RegCenterFreq:   rdata = cfg_q.center_freq;
      RegBinStep:      rdata = cfg_q.bin_step;
      RegSearch: begin
        rdata[SearchBinsLsb+:BinsFieldW]   = cfg_q.bin_count;
        rdata[SearchCoherentLsb+:MsFieldW] = cfg_q.coherent;
        rdata[SearchDwellsLsb+:MsFieldW]   = cfg_q.dwells;
      end
      RegSnapshotLo:   rdata = {cfg_q.snapshot[AxilDataW-1:SampleInWordW], SampleInWordW'(0)};
      RegSnapshotHi:   rdata = cfg_q.snapshot[SampleIndexW-1:AxilDataW];
      RegThreshold:    rdata = 32'(cfg_q.threshold);
      RegHandoffChan:  rdata = 32'(cfg_q.handoff_chan);
      RegCodeFreq:     rdata = cfg_q.code_freq;
      RegRequant:      rdata = 32'(cfg_q.requant);
      RegHandoffBlock: rdata = handoff_block_q;
      RegPeakLo:       rdata = peak_q.value[AxilDataW-1:0];
      RegPeakHi:       rdata = 32'(peak_hi_q);
      RegPeakPhase: begin
        rdata[HalfChipW-1:0]        = peak_q.phase;
        rdata[SecondLsb+:HalfChipW] = second_q.phase;
      end
      RegPeakBin: begin
        rdata[BinW-1:0]        = peak_q.bin;
        rdata[SecondLsb+:BinW] = second_q.bin;
      end
      RegSecondLo:     rdata = second_q.value[AxilDataW-1:0];
      RegSecondHi:     rdata = 32'(second_hi_q);
      RegStatus: begin
        rdata[StatusDoneBit]                      = done_q;
        rdata[StatusFoundBit]                     = found_q;
        rdata[StatusHandedOffBit]                 = handed_off_q;
        rdata[StatusHandoffRefusedBit]            = handoff_refused_q;
        rdata[StatusStartRefusedBit]              = start_refused_q;
        rdata[StatusErrorLsb+:$bits(acq_error_e)] = error_q;
      end
      RegCycles:       rdata = cycles_q;
      RegStartLo:      rdata = snapshot_i[AxilDataW-1:0];
      RegStartHi:      rdata = start_hi_q;
      default:         known = 1'b0;
    endcase
  end

  // Results are read only, and settings are static while busy
  logic read_only;

  assign read_only = addr >= RegHandoffBlock;
  assign write_ok  = known && !read_only && !(setting && busy_i);
  assign error     = !known || (req_i.write && !write_ok);

  // Commands
  logic ctrl_write;

  assign ctrl_write = write && (addr == RegCtrl);
  assign abort_o    = ctrl_write && req_i.wdata[CtrlAbort] && busy_i;
  assign start_o    = ctrl_write && req_i.wdata[CtrlStart] && !req_i.wdata[CtrlAbort] && !busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q           <= '0;
      cfg_q.bin_step  <= BinStepReset;
      cfg_q.bin_count <= BinsFieldW'(MaxBins);
      cfg_q.coherent  <= MsFieldW'(1);
      cfg_q.dwells    <= MsFieldW'(1);
      cfg_q.threshold <= ThresholdReset;
      cfg_q.code_freq <= NominalCodeFreq;
      cfg_q.requant   <= RequantReset;
    end else if (write && write_ok) begin
      unique case (addr)
        RegCtrl: begin
          if (!busy_i) begin
            cfg_q.handoff <= req_i.wdata[CtrlHandoff];
          end
        end
        RegCode: begin
          cfg_q.code.seed1  <= req_i.wdata[CodeSeed1Lsb+:LfsrW];
          cfg_q.code.seed2  <= req_i.wdata[CodeSeed2Lsb+:LfsrW];
          cfg_q.code.source <= code_src_e'(req_i.wdata[CodeSourceBit]);
          cfg_q.code.slot   <= req_i.wdata[CodeSlotLsb+:CodeSlotW];
        end
        RegCenterFreq:  cfg_q.center_freq <= req_i.wdata;
        RegBinStep:     cfg_q.bin_step <= req_i.wdata;
        RegSearch: begin
          cfg_q.bin_count <= req_i.wdata[SearchBinsLsb+:BinsFieldW];
          cfg_q.coherent  <= req_i.wdata[SearchCoherentLsb+:MsFieldW];
          cfg_q.dwells    <= req_i.wdata[SearchDwellsLsb+:MsFieldW];
        end
        RegSnapshotLo:  cfg_q.snapshot[31:0] <= {req_i.wdata[31:SampleInWordW], SampleInWordW'(0)};
        RegSnapshotHi:  cfg_q.snapshot[SampleIndexW-1:AxilDataW] <= req_i.wdata;
        RegThreshold:   cfg_q.threshold <= req_i.wdata[ThresholdW-1:0];
        RegHandoffChan: cfg_q.handoff_chan <= req_i.wdata[ChanW-1:0];
        RegCodeFreq:    cfg_q.code_freq <= req_i.wdata;
        RegRequant:     cfg_q.requant <= req_i.wdata[RequantW-1:0];
        default:        ;
      endcase
    end
  end

  assign cfg_o = cfg_q;

  // Status and results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q            <= 1'b0;
      found_q           <= 1'b0;
      handed_off_q      <= 1'b0;
      handoff_refused_q <= 1'b0;
      start_refused_q   <= 1'b0;
      error_q           <= AcqErrNone;
      peak_q            <= '0;
      second_q          <= '0;
      handoff_block_q   <= '0;
      cycles_q          <= '0;
    end else begin
      if (start_o) begin
        done_q            <= 1'b0;
        found_q           <= 1'b0;
        handed_off_q      <= 1'b0;
        handoff_refused_q <= 1'b0;
        start_refused_q   <= 1'b0;
        error_q           <= AcqErrNone;
      end else if (ctrl_write && req_i.wdata[CtrlStart] && !req_i.wdata[CtrlAbort] && busy_i) begin
        start_refused_q <= 1'b1;
      end
      if (done_i) begin
        done_q   <= 1'b1;
        error_q  <= error_i;
        cycles_q <= cycles_i;
        if (error_i == AcqErrNone) begin
          found_q           <= result_i.found;
          peak_q            <= result_i.peak;
          second_q          <= result_i.second;
          handed_off_q      <= handoff_i.handed_off;
          handoff_refused_q <= handoff_i.refused;
          if (handoff_i.handed_off || handoff_i.refused) begin
            handoff_block_q <= handoff_i.block;
          end
        end
      end
    end
  end

  // High halves captured by the low reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_hi_q   <= '0;
      second_hi_q <= '0;
      start_hi_q  <= '0;
    end else if (read) begin
      if (addr == RegPeakLo) begin
        peak_hi_q <= peak_q.value[PowerW-1:AxilDataW];
      end
      if (addr == RegSecondLo) begin
        second_hi_q <= second_q.value[PowerW-1:AxilDataW];
      end
      if (addr == RegStartLo) begin
        start_hi_q <= snapshot_i[SampleIndexW-1:AxilDataW];
      end
    end
  end

  // Response
  logic          rsp_valid_q;
  unit_reg_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= req_valid_i;
      if (req_valid_i) begin
        rsp_q.error <= error;
        rsp_q.rdata <= (error || req_i.write) ? '0 : rdata;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  logic unused_valid;

  assign unused_valid = ^{peak_q.valid, second_q.valid};

  `MSL_ASSERT(OneCommand, !(start_o && abort_o), clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(RequestKnown, req_valid_i, clk_i, rst_ni)

endmodule
