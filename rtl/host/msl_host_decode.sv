// Address decode of the register port
// We decode the captured address in the request's decode cycle and keep the result, with the
// addressed channel's state, in flops until the next decode. The checks that turn an access
// into a SLVERR response are formed from those flops.
`include "msl_assert.svh"

module msl_host_decode
  import msl_pkg::*;
  import msl_host_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           decode_i,
    input  logic         [  AxilAddrW-1:0] addr_i,
    input  logic         [AxilDataW/8-1:0] wstrb_i,
    input  logic                           handoff_active_i,
    input  chan_status_t [NumChannels-1:0] chan_status_i,
    input  logic         [NumChannels-1:0] code_source_i,
    input  logic         [NumRegUnits-1:0] unit_owed_i,
    output chan_t                          chan_o,
    output chan_field_t                    field_o,
    output logic                           needs_wake_o,
    output req_kind_e                      kind_o,
    output reg_unit_e                      unit_o,
    output logic                           chan_idle_o,
    output logic                           gen_changed_o,
    output logic                           write_error_o,
    output logic                           read_error_o
);

  localparam logic [AxilDataW/8-1:0] FullStrobe = '1;
  localparam int unsigned RingIndexW = $clog2(NumDmaRings + 1);

  // Address fields
  chan_t                        addr_chan;
  chan_field_t                  addr_field;
  logic        [RingIndexW-1:0] addr_ring;
  logic        [  RingRegW-1:0] addr_ring_reg;

  assign addr_chan     = addr_i[ChanStrideW+:ChanW];
  assign addr_field    = addr_i[2+:ChanFieldW];
  assign addr_ring     = addr_i[RingStrideW+:RingIndexW];
  assign addr_ring_reg = addr_i[2+:RingRegW];

  // Address decode
  req_kind_e dec_kind;
  logic      dec_read_only;
  logic      dec_static;
  reg_unit_e dec_unit;

  assign dec_unit = reg_unit_of(addr_i);

  always_comb begin
    dec_kind      = KindNone;
    dec_read_only = 1'b0;
    dec_static    = 1'b0;
    if (dec_unit != UnitNone) begin
      dec_kind = KindUnit;
    end else if (addr_i[AxilAddrW-1:RingStrideW+RingIndexW] ==
          RingBlockBase[AxilAddrW-1:RingStrideW+RingIndexW]) begin
      if ((32'(addr_ring) < NumDmaRings) && (addr_ring_reg <= RingStatus)) begin
        dec_kind      = KindRing;
        dec_read_only = (addr_ring_reg == RingWriteIndex);
      end
    end else if (addr_i[AxilAddrW-1:ChanStrideW+ChanW] ==
                   ChanWindowBase[AxilAddrW-1:ChanStrideW+ChanW]) begin
      dec_kind      = KindChan;
      dec_read_only = addr_field inside {ChStatus, ChEpoch, ChData};
      dec_static    = addr_field inside {ChCfg, ChSeeds, [ChStartBlock : ChCodeFreq]};
    end else if (addr_i[AxilAddrW-1:CodeMemWindowW] ==
                   CodeMemBase[AxilAddrW-1:CodeMemWindowW]) begin
      dec_kind = KindCodeMem;
    end else begin
      unique case (addr_i)
        AddrId, AddrVersion, AddrFeLost, AddrSampleIndexLo, AddrSampleIndexHi, AddrAgcSeq,
          AddrAgcIMag, AddrAgcQMag, AddrAgcINeg, AddrAgcQNeg, AddrAgcBlanked, AddrMeasStatus,
          AddrMeasNextLo, AddrMeasNextHi, AddrCyclesLo, AddrCyclesHi, AddrLaneCyclesLo,
          AddrLaneCyclesHi, AddrChActiveLo, AddrChActiveHi: begin
          dec_kind      = KindGlobal;
          dec_read_only = 1'b1;
        end
        AddrFeCfg, AddrFeBlank, AddrFeRateK, AddrFeStallLimit, AddrFeStatus, AddrAgcWindow,
          AddrCodeLfsr, AddrCodeLength, AddrMeasCtrl, AddrMeasPeriodInt, AddrMeasPeriodFrac,
          AddrMeasFirstLo, AddrMeasFirstHi, AddrIrqStatus, AddrIrqEnable, AddrChStoppedLo,
          AddrChStoppedHi, AddrUnitTimeout: begin
          dec_kind = KindGlobal;
        end
        default: ;
      endcase
    end
  end

  // Accesses that reach a sleeping memory wait in decode until the memories are awake
  assign needs_wake_o = handoff_active_i || (dec_kind == KindCodeMem)
      || ((dec_kind == KindChan) && (addr_field == ChCmd))
      || ((dec_kind == KindUnit) && (dec_unit inside {UnitLoop, UnitAcq, UnitData}));

  // Decoded request
  req_kind_e kind_q;
  logic      read_only_q;
  logic      static_q;
  logic      chan_idle_q;
  gen_t      chan_gen_q;
  logic      gen_changed_q;
  reg_unit_e unit_q;
  logic      code_mem_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q          <= KindNone;
      read_only_q     <= 1'b0;
      static_q        <= 1'b0;
      chan_idle_q     <= 1'b0;
      chan_gen_q      <= '0;
      gen_changed_q   <= 1'b0;
      unit_q          <= UnitNone;
      code_mem_busy_q <= 1'b0;
    end else begin
      if (decode_i) begin
        kind_q      <= dec_kind;
        read_only_q <= dec_read_only;
        static_q    <= dec_static;
        chan_idle_q <= (chan_status_i[addr_chan].state == ChIdle);
        chan_gen_q  <= chan_status_i[addr_chan].gen;
        unit_q      <= dec_unit;
      end
      gen_changed_q   <= (chan_status_i[addr_chan].gen != chan_gen_q);
      code_mem_busy_q <= 1'b0;
      for (int c = 0; c < NumChannels; c++) begin
        if (code_source_i[c] && (chan_status_i[c].state != ChIdle)) begin
          code_mem_busy_q <= 1'b1;
        end
      end
    end
  end

  // Response checks
  // A unit that still owes the answer of a timed-out access is refused, so that its late
  // answer can never be taken for this one.
  logic unit_owed;

  assign unit_owed = (kind_q == KindUnit) && unit_owed_i[unit_q];

  assign write_error_o = (kind_q == KindNone) || read_only_q || (wstrb_i != FullStrobe) ||
      (static_q && !chan_idle_q) || ((kind_q == KindCodeMem) && code_mem_busy_q) || unit_owed;
  assign read_error_o = (kind_q == KindNone) || ((kind_q == KindCodeMem) && code_mem_busy_q) ||
      unit_owed;

  assign chan_o = addr_chan;
  assign field_o = addr_field;
  assign kind_o = kind_q;
  assign unit_o = unit_q;
  assign chan_idle_o = chan_idle_q;
  assign gen_changed_o = gen_changed_q;

  `MSL_ASSERT(UnitKind, (kind_q == KindUnit) == (unit_q != UnitNone), clk_i, rst_ni)
  `MSL_ASSERT(ReadOnlyKind, read_only_q |-> (kind_q inside {KindGlobal, KindRing, KindChan}),
              clk_i, rst_ni)
  `MSL_ASSERT(StaticOnlyChan, static_q |-> (kind_q == KindChan), clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(DecodeKnown, decode_i, clk_i, rst_ni)

endmodule
