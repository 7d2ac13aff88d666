// Widths, settings and tags private to the acquisition engine
package msl_acq_pkg;

  import msl_pkg::*;

  // Code phases and hypotheses
  localparam int unsigned CodeChips = 1023;
  localparam int unsigned CodeRegW = 1024;
  localparam int unsigned HalfChips = 2 * CodeChips;
  localparam int unsigned HalfChipW = 11;
  localparam int unsigned NumCorr = 512;
  localparam int unsigned CorrIndexW = $clog2(NumCorr);
  localparam int unsigned NumGroups = 4;
  localparam int unsigned GroupW = $clog2(NumGroups);
  localparam int unsigned FillChips = 4;

  // Search settings
  localparam int unsigned MaxBins = 64;
  localparam int unsigned BinW = $clog2(MaxBins);
  localparam int unsigned BinsFieldW = 7;
  localparam int unsigned MsFieldW = 5;
  localparam int unsigned MaxSnapshotMs = 20;
  localparam int unsigned ThresholdW = 16;
  localparam int unsigned ThresholdFracW = 8;
  localparam int unsigned RequantW = 12;

  // Register fields shared by the writes and the readback
  localparam int unsigned CodeSeed1Lsb = 0;
  localparam int unsigned CodeSeed2Lsb = 10;
  localparam int unsigned CodeSourceBit = 20;
  localparam int unsigned CodeSlotLsb = 21;
  localparam int unsigned SearchBinsLsb = 0;
  localparam int unsigned SearchCoherentLsb = 8;
  localparam int unsigned SearchDwellsLsb = 16;
  localparam int unsigned SecondLsb = 16;
  localparam int unsigned StatusDoneBit = 0;
  localparam int unsigned StatusFoundBit = 1;
  localparam int unsigned StatusHandedOffBit = 2;
  localparam int unsigned StatusHandoffRefusedBit = 3;
  localparam int unsigned StatusStartRefusedBit = 4;
  localparam int unsigned StatusErrorLsb = 5;

  // Snapshot
  localparam int unsigned SamplesPerMs = HalfChips;
  localparam int unsigned SnapIndexW = 16;
  localparam int unsigned SnapWords = 1280;
  localparam int unsigned SnapAddrW = $clog2(SnapWords);
  localparam int unsigned SnapWordW = 128;
  localparam int unsigned CodesPerWord = SnapWordW / SlotW;
  localparam int unsigned CodeInWordW = $clog2(CodesPerWord);

  // Decimation of one ring word: offsets 0 to 8, at most 8 completed samples
  localparam int unsigned MaxOffset = 8;
  localparam int unsigned NumOffsets = MaxOffset + 1;
  localparam int unsigned OffsetW = 4;
  localparam int unsigned DecPosW = NcoW + OffsetW;
  localparam int unsigned DecSumW = 12;
  localparam logic [NcoW-1:0] DecIncMin = NcoW'(1) << 25;
  localparam logic [NcoW-1:0] DecIncMax = NcoW'(1) << 31;

  // Datapath widths
  localparam int unsigned WipeW = 5;
  localparam int unsigned CorrW = 16;
  localparam int unsigned CohW = 20;
  localparam int unsigned PowerW = 40;

  // Increment constants: 2 x 1.023 MHz in 1/256 Hz, and 2^52 / 2.046 MHz in UQ12.20
  localparam logic [31:0] DecFreq = 32'd523776000;
  localparam logic [31:0] DecRateK = 32'h83333B66;
  localparam logic [31:0] NominalCodeFreq = 32'd261888000;

  // Register reset values: bins 500 Hz apart, a peak over 1.5 times the second, ACQ_REQUANT 12
  localparam logic [31:0] BinStepReset = 32'd128000;
  localparam logic [ThresholdW-1:0] ThresholdReset = ThresholdW'(16'h0180);
  localparam logic [RequantW-1:0] RequantReset = RequantW'(12);

  typedef logic signed [WipeW-1:0] wipe_t;
  typedef logic signed [CorrW-1:0] corr_t;
  typedef logic signed [CohW-1:0] coh_t;
  typedef logic [PowerW-1:0] power_t;
  typedef logic [HalfChipW-1:0] half_chip_t;
  typedef logic [BinW-1:0] bin_t;

  typedef enum logic [2:0] {
    AcqErrNone = 3'd0,
    AcqErrAborted = 3'd1,
    AcqErrStreamBreak = 3'd2,
    AcqErrOverrun = 3'd3,
    AcqErrBadConfig = 3'd4
  } acq_error_e;

  // Settings held in the register block, static while a search is busy
  typedef struct packed {
    chan_code_cfg_t code;
    logic [31:0] center_freq;
    logic [31:0] bin_step;
    logic [BinsFieldW-1:0] bin_count;
    logic [MsFieldW-1:0] coherent;
    logic [MsFieldW-1:0] dwells;
    sample_index_t snapshot;
    logic [ThresholdW-1:0] threshold;
    chan_t handoff_chan;
    logic handoff;
    logic [31:0] code_freq;
    logic [RequantW-1:0] requant;
  } acq_cfg_t;

  // Place of one millisecond in the search
  typedef struct packed {
    logic [GroupW-1:0] group;
    bin_t bin;
    logic first_ms;
    logic last_ms;
    logic first_dwell;
    logic last_dwell;
    logic first_bin;
    logic last_bin;
  } ms_ctx_t;

  // Tag of one streamed snapshot sample
  typedef struct packed {
    logic unit_first;
    logic ms_first;
    logic ms_last;
    ms_ctx_t ctx;
  } stream_tag_t;

  // Hypothesis store entry, one 128-bit word
  typedef struct packed {
    logic [1:0] spare;
    coh_t coh_i;
    coh_t coh_q;
    power_t noncoh;
    power_t max_value;
    bin_t max_bin;
  } hyp_entry_t;

  // Per-phase maximum table entry, two 39-bit macro words
  localparam int unsigned MaxEntryW = 78;

  typedef struct packed {
    logic [MaxEntryW-PowerW-BinW-1:0] spare;
    bin_t bin;
    power_t value;
  } max_entry_t;

  typedef struct packed {
    logic valid;
    power_t value;
    half_chip_t phase;
    bin_t bin;
  } peak_t;

  // Outcome of a search for the status and result registers
  typedef struct packed {
    peak_t peak;
    peak_t second;
    logic  found;
  } acq_result_t;

  typedef struct packed {
    logic   handed_off;
    logic   refused;
    block_t block;
  } acq_handoff_status_t;

  // Rotation by cos - j sin, as in the wipe-off
  function automatic logic [2*WipeW-1:0] rotate(level_t i, level_t q, logic [TrigW-1:0] octant);
    logic signed [WipeW-1:0] cos_value;
    logic signed [WipeW-1:0] sin_value;
    logic signed [WipeW-1:0] i_wide;
    logic signed [WipeW-1:0] q_wide;
    wipe_t                   out_i;
    wipe_t                   out_q;
    cos_value = WipeW'(carrier_cos(octant));
    sin_value = WipeW'(carrier_sin(octant));
    i_wide    = WipeW'(i);
    q_wide    = WipeW'(q);
    out_i     = i_wide * cos_value + q_wide * sin_value;
    out_q     = q_wide * cos_value - i_wide * sin_value;
    return {out_i, out_q};
  endfunction

  // Register map and sequencer states
  typedef enum logic [AxilAddrW-1:0] {
    RegCtrl         = 16'h0400,
    RegCode         = 16'h0404,
    RegCenterFreq   = 16'h0408,
    RegBinStep      = 16'h040C,
    RegSearch       = 16'h0410,
    RegSnapshotLo   = 16'h0414,
    RegSnapshotHi   = 16'h0418,
    RegThreshold    = 16'h041C,
    RegHandoffChan  = 16'h0420,
    RegCodeFreq     = 16'h0424,
    RegRequant      = 16'h0428,
    RegHandoffBlock = 16'h042C,
    RegPeakLo       = 16'h0430,
    RegPeakHi       = 16'h0434,
    RegPeakPhase    = 16'h0438,
    RegPeakBin      = 16'h043C,
    RegSecondLo     = 16'h0440,
    RegSecondHi     = 16'h0444,
    RegStatus       = 16'h0448,
    RegCycles       = 16'h044C,
    RegStartLo      = 16'h0450,
    RegStartHi      = 16'h0454
  } acq_reg_e;

  typedef enum logic [3:0] {
    CtrlIdle,
    CtrlMultiply,
    CtrlPrepare,
    CtrlPrepareWait,
    CtrlCapture,
    CtrlFillWait,
    CtrlSearch,
    CtrlSettle,
    CtrlDrain,
    CtrlScan,
    CtrlResult
  } acq_ctrl_state_e;

  typedef enum logic [2:0] {
    FillIdle,
    FillLfsr,
    FillRequest,
    FillShift,
    FillDrain
  } code_fill_state_e;

  typedef enum logic [1:0] {
    OwnerNone,
    OwnerAcq,
    OwnerHost
  } code_mem_owner_e;

  typedef enum logic [3:0] {
    HoIdle,
    HoThreshold,
    HoCompare,
    HoDelta,
    HoMultiply,
    HoSum,
    HoFold,
    HoFrequency,
    HoOffer,
    HoWait
  } handoff_state_e;

  // Increments formed by the rate multiplier at the start of a search, in issue order
  typedef enum logic [1:0] {
    IncCarrier,
    IncDecimation,
    IncBinStep,
    IncDone
  } acq_inc_e;

endpackage
