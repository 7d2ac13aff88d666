// Register offsets and field positions shared by the host port units
package msl_host_pkg;

  import msl_pkg::*;

  // Address map
  localparam int unsigned RegAddrW = 7;
  localparam logic [AxilAddrW-1:0] RingBlockBase = 16'h0100;
  localparam logic [AxilAddrW-1:0] ChanWindowBase = 16'h1000;
  localparam logic [AxilAddrW-1:0] CodeMemBase = 16'h2000;
  localparam int unsigned RingStrideW = 5;
  localparam int unsigned ChanStrideW = 6;
  localparam int unsigned CodeMemWindowW = 11;

  // Global register offsets
  localparam logic [AxilAddrW-1:0] AddrId = 16'h0000;
  localparam logic [AxilAddrW-1:0] AddrVersion = 16'h0004;
  localparam logic [AxilAddrW-1:0] AddrFeCfg = 16'h0010;
  localparam logic [AxilAddrW-1:0] AddrFeBlank = 16'h0014;
  localparam logic [AxilAddrW-1:0] AddrFeRateK = 16'h0018;
  localparam logic [AxilAddrW-1:0] AddrFeStallLimit = 16'h001C;
  localparam logic [AxilAddrW-1:0] AddrFeStatus = 16'h0020;
  localparam logic [AxilAddrW-1:0] AddrFeLost = 16'h0024;
  localparam logic [AxilAddrW-1:0] AddrSampleIndexLo = 16'h0028;
  localparam logic [AxilAddrW-1:0] AddrSampleIndexHi = 16'h002C;
  localparam logic [AxilAddrW-1:0] AddrAgcWindow = 16'h0030;
  localparam logic [AxilAddrW-1:0] AddrAgcSeq = 16'h0034;
  localparam logic [AxilAddrW-1:0] AddrAgcIMag = 16'h0038;
  localparam logic [AxilAddrW-1:0] AddrAgcQMag = 16'h003C;
  localparam logic [AxilAddrW-1:0] AddrAgcINeg = 16'h0040;
  localparam logic [AxilAddrW-1:0] AddrAgcQNeg = 16'h0044;
  localparam logic [AxilAddrW-1:0] AddrAgcBlanked = 16'h0048;
  localparam logic [AxilAddrW-1:0] AddrCodeLfsr = 16'h0060;
  localparam logic [AxilAddrW-1:0] AddrCodeLength = 16'h0064;
  localparam logic [AxilAddrW-1:0] AddrMeasCtrl = 16'h0080;
  localparam logic [AxilAddrW-1:0] AddrMeasPeriodInt = 16'h0084;
  localparam logic [AxilAddrW-1:0] AddrMeasPeriodFrac = 16'h0088;
  localparam logic [AxilAddrW-1:0] AddrMeasFirstLo = 16'h008C;
  localparam logic [AxilAddrW-1:0] AddrMeasFirstHi = 16'h0090;
  localparam logic [AxilAddrW-1:0] AddrMeasStatus = 16'h0094;
  localparam logic [AxilAddrW-1:0] AddrMeasNextLo = 16'h0098;
  localparam logic [AxilAddrW-1:0] AddrMeasNextHi = 16'h009C;
  localparam logic [AxilAddrW-1:0] AddrIrqStatus = 16'h0180;
  localparam logic [AxilAddrW-1:0] AddrIrqEnable = 16'h0184;
  localparam logic [AxilAddrW-1:0] AddrCyclesLo = 16'h01A0;
  localparam logic [AxilAddrW-1:0] AddrCyclesHi = 16'h01A4;
  localparam logic [AxilAddrW-1:0] AddrLaneCyclesLo = 16'h01A8;
  localparam logic [AxilAddrW-1:0] AddrLaneCyclesHi = 16'h01AC;
  localparam logic [AxilAddrW-1:0] AddrChActiveLo = 16'h01C0;
  localparam logic [AxilAddrW-1:0] AddrChActiveHi = 16'h01C4;
  localparam logic [AxilAddrW-1:0] AddrChStoppedLo = 16'h01C8;
  localparam logic [AxilAddrW-1:0] AddrChStoppedHi = 16'h01CC;
  localparam logic [AxilAddrW-1:0] AddrUnitTimeout = 16'h01D0;

  // Register word offsets inside a ring block
  localparam int unsigned RingRegW = 3;
  localparam logic [RingRegW-1:0] RingBaseLo = 3'd0;
  localparam logic [RingRegW-1:0] RingBaseHi = 3'd1;
  localparam logic [RingRegW-1:0] RingCfg = 3'd2;
  localparam logic [RingRegW-1:0] RingWriteIndex = 3'd3;
  localparam logic [RingRegW-1:0] RingReadIndex = 3'd4;
  localparam logic [RingRegW-1:0] RingDrops = 3'd5;
  localparam logic [RingRegW-1:0] RingStatus = 3'd6;

  // Register word offsets inside a channel window
  localparam int unsigned ChanFieldW = 4;
  typedef logic [ChanFieldW-1:0] chan_field_t;
  localparam chan_field_t ChCmd = 4'd0;
  localparam chan_field_t ChStatus = 4'd1;
  localparam chan_field_t ChCfg = 4'd2;
  localparam chan_field_t ChTrack = 4'd3;
  localparam chan_field_t ChSeeds = 4'd4;
  localparam chan_field_t ChStartBlock = 4'd5;
  localparam chan_field_t ChCodeChip = 4'd6;
  localparam chan_field_t ChCodeFrac = 4'd7;
  localparam chan_field_t ChCarrPhase = 4'd8;
  localparam chan_field_t ChCarrFreq = 4'd9;
  localparam chan_field_t ChCodeFreq = 4'd10;
  localparam chan_field_t ChOlCodeInc = 4'd11;
  localparam chan_field_t ChOlCarrInc = 4'd12;
  localparam chan_field_t ChOlEpoch = 4'd13;
  localparam chan_field_t ChEpoch = 4'd14;
  localparam chan_field_t ChData = 4'd15;
  localparam int unsigned ChanDataW = 8;

  // Row of the window RAM, split over two 256-bit macros. The low half holds what a start and
  // the scheduler read, and two CH_TRACK slots of which flops in msl_host_chan mark the one in
  // force.
  localparam int unsigned WinHalfW = 256;

  typedef struct packed {
    logic [NcoW-1:0] ol_code_inc;
    logic [NcoW-1:0] ol_carr_inc;
    logic [EpochCountW-1:0] ol_epoch;
  } win_high_t;

  typedef struct packed {
    block_t start_block;
    code_phase_t code_phase;
    logic [NcoW-1:0] carr_phase;
    logic [31:0] carr_freq;
    logic [31:0] code_freq;
    logic open_loop;
    chan_code_cfg_t code_cfg;
    track_cfg_t [1:0] track;
  } win_low_t;

  // Start fields of a row, which every answer of the window carries
  typedef struct packed {
    block_t start_block;
    code_phase_t code_phase;
    logic [NcoW-1:0] carr_phase;
    logic [31:0] carr_freq;
    logic [31:0] code_freq;
    track_cfg_t cfg;
  } win_start_t;

  // Host requests to the channel windows
  typedef enum logic [1:0] {
    ChanOpRead    = 2'd0,
    ChanOpWrite   = 2'd1,
    ChanOpHandoff = 2'd2
  } chan_op_e;

  // Request sequence of the register port
  typedef enum logic [4:0] {
    StIdle        = 5'd0,
    StAcceptWrite = 5'd1,
    StAcceptRead  = 5'd2,
    StDecode      = 5'd3,
    StApply       = 5'd4,
    StGather      = 5'd5,
    StStart       = 5'd6,
    StCodeMem     = 5'd7,
    StReadLaunch  = 5'd8,
    StReadWait    = 5'd9,
    StReadOut     = 5'd10,
    StWriteResp   = 5'd11,
    StReadResp    = 5'd12,
    StStartWait   = 5'd13,
    StUnitWait    = 5'd14,
    StHandoff     = 5'd15,
    StHandoffWait = 5'd16
  } front_state_e;

  // Target of a decoded address
  typedef enum logic [2:0] {
    KindNone    = 3'd0,
    KindGlobal  = 3'd1,
    KindRing    = 3'd2,
    KindChan    = 3'd3,
    KindCodeMem = 3'd4,
    KindUnit    = 3'd5
  } req_kind_e;

  // What the answer of a channel window completes
  typedef enum logic [1:0] {
    ChanWaitWrite = 2'd0,
    ChanWaitStart = 2'd1,
    ChanWaitOl    = 2'd2
  } chan_wait_e;

  // Host side of the window RAM port
  typedef enum logic [1:0] {
    HostIdle  = 2'd0,
    HostWait  = 2'd1,
    HostRead  = 2'd2,
    HostWrite = 2'd3
  } win_port_e;

  // Fixed values
  localparam logic [AxilDataW-1:0] IdValue = 32'h4D53_4C31;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [15:0] VersionMinor = 16'd0;
  localparam logic [AxilDataW-1:0] VersionValue = {VersionMajor, 8'h00, VersionMinor};
  localparam logic [AxilDataW-1:0] RateKReset = 32'h0863_7BD0;
  localparam logic [LfsrW-1:0] Taps1Reset = 10'h204;
  localparam logic [LfsrW-1:0] Taps2Reset = 10'h3A6;
  localparam logic [LfsrStagesW-1:0] StagesReset = 4'd10;
  localparam chip_t CodeLengthReset = 10'd1023;
  localparam logic [AxilDataW-1:0] MeasPeriodReset = 32'd32_000_000;

  // Record rings
  localparam int unsigned RingSizeLog2W = 5;
  localparam int unsigned RingSizeLog2Max = 16;
  localparam int unsigned RecordOffsetW = 6;

  // Ring registers toward the record writer
  typedef struct packed {
    logic [NumDmaRings-1:0]                    enable;
    logic [NumDmaRings-1:0][AxiAddrW-1:0]      base;
    logic [NumDmaRings-1:0][RingSizeLog2W-1:0] size_log2;
    logic [NumDmaRings-1:0][31:0]              read_index;
    logic [NumDmaRings-1:0]                    sync;
    logic [NumDmaRings-1:0]                    restart;
    logic [NumDmaRings-1:0]                    drops_clear;
  } dma_ring_ctrl_t;

  // Ring status from the record writer
  typedef struct packed {
    logic [NumDmaRings-1:0][31:0] write_index;
    logic [NumDmaRings-1:0][31:0] drops;
    logic [NumDmaRings-1:0]       halted;
    logic [NumDmaRings-1:0][1:0]  resp;
    logic [NumDmaRings-1:0]       busy;
    logic                         full;
    logic                         error;
  } dma_ring_status_t;

  // Unit register ports
  // A unit access ends with SLVERR when no answer has come by this many cycles after the
  // request, well above the one to RegUnitTimeout cycles a unit may take.
  localparam int unsigned UnitWaitLimit = 64;
  localparam int unsigned UnitTimeoutCountW = 16;
  localparam int unsigned UnitOwedLsb = 16;

  // AXI responses
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // Command values of CH_CMD
  localparam logic [1:0] CmdStart = 2'd1;
  localparam logic [1:0] CmdStop = 2'd2;

  // CH_TRACK image: 2:0 spacing, 7:3 integration length, 9:8 profile
  localparam int unsigned TrackIntLenLsb = SpacingW;
  localparam int unsigned TrackProfileLsb = SpacingW + IntLenW;
  localparam int unsigned TrackW = TrackProfileLsb + ProfileW;

  function automatic track_cfg_t track_from_word(logic [TrackW-1:0] word);
    track_cfg_t cfg;
    cfg.spacing_m1 = word[0+:SpacingW];
    cfg.int_len_m1 = word[TrackIntLenLsb+:IntLenW];
    cfg.profile    = word[TrackProfileLsb+:ProfileW];
    return cfg;
  endfunction

  function automatic logic [AxilDataW-1:0] track_to_word(track_cfg_t cfg);
    logic [AxilDataW-1:0] word;
    word                            = '0;
    word[0+:SpacingW]               = cfg.spacing_m1;
    word[TrackIntLenLsb+:IntLenW]   = cfg.int_len_m1;
    word[TrackProfileLsb+:ProfileW] = cfg.profile;
    return word;
  endfunction

endpackage
