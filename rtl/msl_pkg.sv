// Shared widths, payloads and states of the Mesolite-GNSS baseband
package msl_pkg;

  // Channels
  localparam int unsigned NumChannels = 64;
  localparam int unsigned ChanW = $clog2(NumChannels);
  localparam int unsigned GenW = 2;
  localparam int unsigned NumProfiles = 4;
  localparam int unsigned ProfileW = $clog2(NumProfiles);

  typedef logic [ChanW-1:0] chan_t;
  typedef logic [GenW-1:0] gen_t;

  // Samples and ring words
  localparam int unsigned SlotW = 4;
  localparam int unsigned SamplesPerWord = 16;
  localparam int unsigned PairsPerWord = SamplesPerWord / 2;
  localparam int unsigned SampleBitsW = SlotW * SamplesPerWord;
  localparam int unsigned RingWordW = SampleBitsW + PairsPerWord;
  localparam int unsigned RingDepth = 4096;
  localparam int unsigned RingAddrW = $clog2(RingDepth);
  localparam int unsigned WordsPerBlock = 64;
  localparam int unsigned WordInBlockW = $clog2(WordsPerBlock);
  localparam int unsigned BlockSamples = SamplesPerWord * WordsPerBlock;
  localparam int unsigned RingBlocks = RingDepth / WordsPerBlock;
  localparam int unsigned SampleIndexW = 64;
  localparam int unsigned BlockW = 32;
  localparam int unsigned SampleInWordW = $clog2(SamplesPerWord);

  typedef logic [SampleIndexW-1:0] sample_index_t;
  typedef logic [BlockW-1:0] block_t;
  typedef logic [RingAddrW-1:0] ring_addr_t;

  // One sample slot: I sign, I magnitude, Q sign, Q magnitude. A set sign bit is negative.
  typedef struct packed {
    logic i_sign;
    logic i_mag;
    logic q_sign;
    logic q_mag;
  } sample_slot_t;

  // Sample 0 of a word is the earliest and sits in slot[0]
  typedef struct packed {
    logic [PairsPerWord-1:0] blank;
    sample_slot_t [SamplesPerWord-1:0] slot;
  } ring_word_t;

  // Read request to the sample ring
  typedef struct packed {
    logic       req;
    ring_addr_t addr;
  } ring_read_req_t;

  // Grant and read data from the sample ring
  typedef struct packed {
    logic       gnt;
    logic       valid;
    ring_word_t data;
  } ring_read_rsp_t;

  // Ring word from the front-end port
  typedef struct packed {
    logic       valid;
    ring_word_t word;
  } ring_word_write_t;

  typedef enum logic [1:0] {
    FmtReal1 = 2'd0,
    FmtReal2 = 2'd1,
    FmtComplex2 = 2'd2
  } sample_fmt_e;

  // Two samples of one pair, the earlier one in the lower slot
  typedef struct packed {
    sample_slot_t second;
    sample_slot_t first;
  } sample_pair_t;

  // Code generator
  localparam int unsigned ChipW = 10;
  localparam int unsigned PhaseFracW = 32;
  localparam int unsigned LfsrW = 10;
  localparam int unsigned LfsrStagesW = 4;
  localparam int unsigned CodeSlotW = 4;
  localparam int unsigned SpacingW = 3;
  localparam int unsigned CodeMemWords = 256;
  localparam int unsigned CodeMemWordW = 64;
  localparam int unsigned CodeMemAddrW = $clog2(CodeMemWords);

  // Code memory request, held until the acknowledge
  typedef struct packed {
    logic                    req;
    logic                    we;
    logic [CodeMemAddrW-1:0] addr;
    logic [CodeMemWordW-1:0] wdata;
  } cm_req_t;

  localparam logic [LfsrStagesW-1:0] LfsrStagesMin = LfsrStagesW'(2);
  localparam logic [LfsrStagesW-1:0] LfsrStagesMax = LfsrStagesW'(LfsrW);

  typedef logic [ChipW-1:0] chip_t;

  // Fibonacci LFSR of the code generators, shared by the lane and acquisition
  // A CODE_LFSR write stores each STAGES field clamped, so the generators only see 2 to 10
  function automatic logic [LfsrStagesW-1:0] lfsr_stages_clamp(logic [LfsrStagesW-1:0] stages);
    if (stages < LfsrStagesMin) begin
      return LfsrStagesMin;
    end else if (stages > LfsrStagesMax) begin
      return LfsrStagesMax;
    end
    return stages;
  endfunction

  function automatic logic lfsr_stages_legal(logic [LfsrStagesW-1:0] stages1,
                                             logic [LfsrStagesW-1:0] stages2);
    return (stages1 >= LfsrStagesMin) && (stages1 <= LfsrStagesMax) && (stages2 >= LfsrStagesMin)
        && (stages2 <= LfsrStagesMax);
  endfunction

  function automatic logic [LfsrW-1:0] lfsr_stage_mask(logic [LfsrStagesW-1:0] stages);
    logic [LfsrW-1:0] mask;
    for (int k = 0; k < LfsrW; k++) begin
      mask[k] = (k < stages);
    end
    return mask;
  endfunction

  function automatic logic [LfsrW-1:0] lfsr_step(logic [LfsrW-1:0] state, logic [LfsrW-1:0] taps,
                                                 logic [LfsrW-1:0] mask);
    logic feedback;
    feedback = ^(state & taps & mask);
    return ({state[LfsrW-2:0], feedback}) & mask;
  endfunction

  // Output is stage N, bit N-1 of the state
  function automatic logic lfsr_out(logic [LfsrW-1:0] state, logic [LfsrStagesW-1:0] stages);
    return state[stages-1];
  endfunction

  typedef struct packed {
    chip_t chip;
    logic [PhaseFracW-1:0] frac;
  } code_phase_t;

  typedef enum logic {
    CodeSrcLfsr   = 1'b0,
    CodeSrcMemory = 1'b1
  } code_src_e;

  // Per-channel static code selection, held in the host's channel window
  typedef struct packed {
    code_src_e source;
    logic [CodeSlotW-1:0] slot;
    logic [LfsrW-1:0] seed1;
    logic [LfsrW-1:0] seed2;
  } chan_code_cfg_t;

  // Global code generator settings
  typedef struct packed {
    logic [LfsrW-1:0] taps1;
    logic [LfsrW-1:0] taps2;
    logic [LfsrStagesW-1:0] stages1;
    logic [LfsrStagesW-1:0] stages2;
    chip_t length;
  } code_gen_cfg_t;

  // Carrier and accumulation
  localparam int unsigned NcoW = 32;
  localparam int unsigned TrigW = 3;
  localparam int unsigned AccW = 20;
  localparam int unsigned EpochCountW = 16;
  localparam int unsigned IntLenW = 5;

  // Spacing rule of the loop engine's starts and the lane's changes: 15 code increments plus twice
  // the spacing stay under four chips. SPACING d is d + 1 sixteenths of a chip, so twice the
  // spacing is (d + 1) << SpacingShift in phase units, and the rule becomes
  // 15 * inc < (SpacingSteps - 1 - d) << SpacingShift.
  localparam int unsigned Inc15W = NcoW + 4;
  localparam int unsigned SpacingLimitChips = 4;
  localparam int unsigned SpacingShift = PhaseFracW - 3;
  localparam int unsigned SpacingSteps = SpacingLimitChips << 3;

  function automatic logic spacing_legal(logic [Inc15W-1:0] inc15, logic [SpacingW-1:0] spacing);
    return inc15 < ((Inc15W'(SpacingSteps - 1) - Inc15W'(spacing)) << SpacingShift);
  endfunction

  typedef logic signed [AccW-1:0] acc_t;

  typedef enum logic [1:0] {
    TapEarly  = 2'd0,
    TapPrompt = 2'd1,
    TapLate   = 2'd2
  } tap_e;

  typedef struct packed {
    acc_t i;
    acc_t q;
  } iq_acc_t;

  typedef struct packed {
    iq_acc_t early;
    iq_acc_t prompt;
    iq_acc_t late;
  } epl_acc_t;

  // Tracking configuration read at block start and applied at a prompt epoch
  typedef struct packed {
    logic [SpacingW-1:0] spacing_m1;
    logic [IntLenW-1:0]  int_len_m1;
    logic [ProfileW-1:0] profile;
  } track_cfg_t;

  // NCO rates, one rate-table entry
  typedef struct packed {
    logic [NcoW-1:0] code_inc;
    logic [NcoW-1:0] carr_inc;
  } rates_t;

  // Channel context, stored in the context RAM (2 x 256 bits)
  localparam int unsigned ContextW = 512;
  localparam int unsigned ContextUsedW = ChipW + PhaseFracW + 4 * NcoW + 2 * LfsrW + 2 + 10 * AccW
    + 4 + EpochCountW + 1 + 2 * NcoW + 2 * (SpacingW + IntLenW + ProfileW) + 5;
  localparam int unsigned ContextSpareW = ContextW - ContextUsedW;

  typedef struct packed {
    // NCO state at the first sample of next_block
    code_phase_t code_phase;
    logic [NcoW-1:0] code_inc;
    logic [NcoW-1:0] carr_phase;
    logic [NcoW-1:0] carr_inc;
    logic [NcoW-1:0] carr_cycles;
    // Code generator state at chip code_phase.chip - 1 (mod L). A fresh context
    // holds no state here and the lane slews from the channel's seeds.
    logic [LfsrW-1:0] lfsr1;
    logic [LfsrW-1:0] lfsr2;
    logic fresh;
    // The code phase moved without the generator, so the lane reloads it from the seeds and
    // steps to the chip at the next block's start. Tap epochs are kept, unlike a fresh context.
    logic reslew;
    // Running sum of the epoch each tap is in, and dumps waiting for the late crossing
    epl_acc_t acc;
    iq_acc_t early_dump;
    iq_acc_t prompt_dump;
    // Epoch of the prompt and late running sums relative to epoch_count, of the early
    // sum relative to the prompt sum, and late samples of epoch -1
    logic early_ahead;
    logic prompt_behind;
    logic late_behind;
    logic late_discard;
    // Prompt epoch index of the first sample of next_block (a boundary when prompt_behind)
    logic [EpochCountW-1:0] epoch_count;
    // Rate-table copy waiting for the first word of next_block
    logic rates_pending;
    rates_t rates_next;
    // Configuration of the current prompt epoch and of the dumped one
    track_cfg_t cfg;
    track_cfg_t dump_cfg;
    logic cfg_changed;
    logic dump_cfg_changed;
    // Measurement latch waiting for the next prompt boundary, and markers of the
    // current and the dumped prompt epochs
    logic latch_pending;
    logic latch_marker;
    logic dump_latch_marker;
    logic [ContextSpareW-1:0] spare;
  } context_t;

  // Channel state machine
  typedef enum logic [1:0] {
    ChIdle = 2'd0,
    ChActive = 2'd1,
    ChStopping = 2'd2,
    ChSleeping = 2'd3
  } chan_state_e;

  // Why a channel stopped, reported in its status
  typedef enum logic [2:0] {
    StopNone = 3'd0,
    StopHost = 3'd1,
    StopOverrun = 3'd2,
    StopStreamBreak = 3'd3
  } stop_cause_e;

  // Scheduler to lane: one block of one channel
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    block_t block;
    context_t ctx;
    track_cfg_t cfg_host;
    chan_code_cfg_t code_cfg;
    rates_t rates;
  } lane_job_t;

  typedef struct packed {
    logic      valid;
    lane_job_t job;
  } lane_job_write_t;

  // Lane to scheduler: context write-back after a block
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    context_t ctx;
    // Next block holds a prompt epoch boundary, and its epoch number
    logic next_has_epoch;
    logic [EpochCountW-1:0] next_epoch;
  } lane_writeback_t;

  // Lane to loop-engine mailbox: one 1 ms epoch of one channel
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic [EpochCountW-1:0] epoch;
    epl_acc_t acc;
    track_cfg_t cfg;
    logic cfg_changed;
    logic latch_marker;
  } epoch_rec_t;

  // Strobed lane outputs: an epoch record, a context write-back and a spacing refusal
  typedef struct packed {
    logic       valid;
    epoch_rec_t rec;
  } lane_rec_write_t;

  typedef struct packed {
    logic            valid;
    lane_writeback_t wb;
  } lane_wb_write_t;

  typedef struct packed {
    logic  valid;
    chan_t chan;
  } spacing_refusal_t;

  // Epoch acknowledgement, loop engine to scheduler
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic [EpochCountW-1:0] epoch;
  } epoch_ack_t;

  typedef struct packed {
    logic       valid;
    epoch_ack_t ack;
  } epoch_ack_write_t;

  // Init command into the scheduler: a channel's start, with refuse set on a start that the loop
  // engine found illegal
  typedef struct packed {
    chan_t chan;
    logic refuse;
    block_t start_block;
    code_phase_t code_phase;
    logic [NcoW-1:0] code_inc;
    logic [NcoW-1:0] carr_phase;
    logic [NcoW-1:0] carr_inc;
    track_cfg_t cfg;
  } sched_cmd_t;

  typedef struct packed {
    logic       valid;
    sched_cmd_t cmd;
  } sched_cmd_write_t;

  // Context of a channel's first block: the programmed phases, fresh code state
  function automatic context_t context_init(sched_cmd_t cmd);
    context_t ctx;
    ctx            = '0;
    ctx.code_phase = cmd.code_phase;
    ctx.code_inc   = cmd.code_inc;
    ctx.carr_phase = cmd.carr_phase;
    ctx.carr_inc   = cmd.carr_inc;
    ctx.fresh      = 1'b1;
    ctx.cfg        = cmd.cfg;
    return ctx;
  endfunction

  // Scheduler status events
  typedef struct packed {
    chan_state_e state;
    gen_t gen;
    stop_cause_e cause;
    logic refused;
    logic spacing_refused;
  } chan_status_t;

  // Channel state, activity and stop flags and the start refusal, from the scheduler
  typedef struct packed {
    chan_status_t [NumChannels-1:0] status;
    logic [NumChannels-1:0] active;
    logic [NumChannels-1:0] stopped;
    logic refused;
  } sched_status_t;

  // Host start request, from the channel window. Refuse marks a hand-off the host found busy,
  // which goes through the start path only so that the scheduler refuses it.
  typedef struct packed {
    chan_t chan;
    logic refuse;
    block_t start_block;
    code_phase_t code_phase;
    logic [NcoW-1:0] carr_phase;
    logic signed [31:0] carr_freq;
    logic [31:0] code_freq;
    track_cfg_t cfg;
  } loop_start_t;

  // Host open-loop rate update
  typedef struct packed {
    chan_t chan;
    rates_t rates;
    logic [EpochCountW-1:0] epoch;
  } ol_update_t;

  // Channel starts and open-loop updates from the host to the loop engine
  typedef struct packed {
    logic        start_valid;
    loop_start_t start;
    logic        ol_valid;
    ol_update_t  ol;
    logic        open_loop_valid;
    chan_t       open_loop_chan;
    logic        open_loop;
  } host_loop_t;

  // Measurement latch slot, written by the lane at the latch sample. It carries the low half of
  // the latch sample and the sequence number of the latch that the job took.
  localparam int unsigned LatchLowW = 32;

  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic [15:0] latch_id;
    logic [LatchLowW-1:0] latch_low;
    logic [15:0] latch_seq;
    code_phase_t code_phase;
    logic [EpochCountW-1:0] epoch_count;
    logic [NcoW-1:0] carr_phase;
    logic [NcoW-1:0] carr_cycles;
    logic [NcoW-1:0] code_inc;
    logic [NcoW-1:0] carr_inc;
  } meas_slot_t;

  // Slot write strobe from the lane to the measurement unit
  typedef struct packed {
    logic       valid;
    meas_slot_t slot;
  } meas_slot_write_t;

  // Loop-engine outputs appended to an epoch record
  typedef enum logic [1:0] {
    LoopOpen = 2'd0,
    LoopFll  = 2'd1,
    LoopPll  = 2'd2
  } loop_mode_e;

  // Discriminators and filter state of a closed-loop record, for the record's spare beats
  typedef struct packed {
    logic update;
    logic nu_valid;
    logic fll_lock;
    logic pll_lock;
    logic loss;
    logic bit_sync;
    logic wake;
    logic [4:0] grid;
    logic [4:0] pll_count;
    logic [4:0] fll_count;
    logic [15:0] tau;
    logic [15:0] phi;
    logic [15:0] nu;
    logic [15:0] cn0_ratio;
    logic [31:0] doppler;
    logic [31:0] code_freq;
    logic [31:0] carr_freq;
  } loop_trace_t;

  typedef struct packed {
    loop_mode_e mode;
    logic lock;
    logic [15:0] cn0;
    rates_t rates;
    loop_trace_t trace;
  } loop_out_t;

  // Epoch record with the loop engine's outputs appended
  typedef struct packed {
    epoch_rec_t rec;
    loop_out_t  loop;
  } epoch_out_t;

  // Record strobe from the loop engine to data extraction
  typedef struct packed {
    logic       valid;
    epoch_out_t out;
  } loop_out_write_t;

  // Front-end configuration, quasi-static levels crossed into the sample clock
  localparam int unsigned BlankWindowW = 4;
  localparam int unsigned BlankThresholdW = 7;

  typedef struct packed {
    sample_fmt_e format;
    logic iq_swap;
    logic spectral_inv;
    logic blank_pin;
    logic blank_det;
    logic [BlankWindowW-1:0] blank_window_m1;
    logic [BlankThresholdW-1:0] blank_threshold;
  } fe_cfg_t;

  // Stall count and STALL_LIMIT, in core cycles
  localparam int unsigned StallCountW = 32;

  // AGC statistics of one window
  localparam int unsigned AgcCountW = 32;

  typedef struct packed {
    logic [AgcCountW-1:0] i_mag;
    logic [AgcCountW-1:0] q_mag;
    logic [AgcCountW-1:0] i_neg;
    logic [AgcCountW-1:0] q_neg;
    logic [AgcCountW-1:0] blanked;
  } agc_stats_t;

  // AGC counts of one ring word, window length in words and window sequence number
  localparam int unsigned AgcWordCountW = $clog2(SamplesPerWord + 1);
  localparam int unsigned AgcWindowW = 16;
  localparam int unsigned AgcSeqW = 32;

  typedef struct packed {
    logic [AgcWordCountW-1:0] i_mag;
    logic [AgcWordCountW-1:0] q_mag;
    logic [AgcWordCountW-1:0] i_neg;
    logic [AgcWordCountW-1:0] q_neg;
    logic [AgcWordCountW-1:0] blanked;
  } agc_word_counts_t;

  // Statistics of the last AGC window, its sequence number and the end-of-window strobe
  typedef struct packed {
    agc_stats_t         stats;
    logic [AgcSeqW-1:0] seq;
    logic               done;
  } agc_report_t;

  // Front-end, stream and code generator settings from the host registers
  typedef struct packed {
    fe_cfg_t               fe;
    code_gen_cfg_t         code_gen;
    logic [31:0]           stall_limit;
    logic [AgcWindowW-1:0] agc_window;
    logic                  agc_restart;
    logic                  stream_clear;
    logic                  fe_enable;
    logic [31:0]           rate_k;
  } host_cfg_t;

  // Measurement latch configuration
  typedef struct packed {
    logic enable;
    logic [31:0] period_int;
    logic [15:0] period_frac;
    logic period_held;
    sample_index_t first;
  } meas_cfg_t;

  // Latch sequence number, latch id, channels done at one latch, the distance the writer must be
  // past a latch before it advances, and the smallest legal MEAS_PERIOD_INT
  localparam int unsigned LatchSeqW = 16;
  localparam int unsigned LatchIdW = 16;
  localparam int unsigned LatchDoneCountW = $clog2(NumChannels + 1);
  localparam int unsigned LatchLeadSamples = 67_584;
  localparam int unsigned MinLatchPeriod = 131_072;

  typedef logic [LatchSeqW-1:0] latch_seq_t;
  typedef logic [LatchIdW-1:0] latch_id_t;

  // Latch completion report from the measurement unit to the host
  typedef struct packed {
    latch_seq_t                 seq;
    logic [LatchDoneCountW-1:0] count;
    logic                       done;
  } meas_done_t;

  // Measurement latch: strobe, latch sample, the writer position it waits for, id and sequence
  typedef struct packed {
    logic          valid;
    sample_index_t sample;
    sample_index_t after;
    latch_id_t     id;
    latch_seq_t    seq;
  } meas_latch_t;

  // Slot held by a channel in the measurement unit, shown to the lane
  typedef struct packed {
    logic held;
    gen_t gen;
  } meas_hold_t;

  // Fixed read latency of the ring ports, request cycle to data
  localparam int unsigned RingReadLatency = 2;

  // Records to the DMA writer, 64 bytes each
  localparam int unsigned RecordBeats = 8;
  localparam int unsigned RecordBeatW = 64;
  localparam int unsigned RecordW = RecordBeats * RecordBeatW;

  typedef logic [RecordW-1:0] record_t;

  typedef enum logic [7:0] {
    RecEpoch = 8'd1,
    RecMeas  = 8'd2,
    RecNav   = 8'd3
  } record_type_e;

  typedef enum logic [1:0] {
    RingEpoch = 2'd0,
    RingMeas  = 2'd1,
    RingNav   = 2'd2
  } dma_ring_e;

  localparam int unsigned NumDmaRings = 3;

  // Record images
  // Fields are declared from beat 7 down to beat 0, so the packed layout is the memory image with
  // beat 0 in bits 63:0. Reserved fields are named by beat and bits and are always 0.
  typedef struct packed {
    // beat 7
    logic [31:0]            code_freq;
    logic [31:0]            doppler;
    // beat 6
    logic [15:0]            cn0_ratio;
    logic [15:0]            nu;
    logic [15:0]            phi;
    logic [15:0]            tau;
    // beat 5
    logic [NcoW-1:0]        carr_inc;
    logic [NcoW-1:0]        code_inc;
    // beat 4
    logic [31:0]            carr_freq;
    logic                   wake;
    logic [4:0]             fll_count;
    logic [4:0]             pll_count;
    logic [4:0]             grid;
    logic                   bit_sync;
    logic                   loss;
    logic                   pll_lock;
    logic                   fll_lock;
    logic                   nu_valid;
    logic                   update;
    logic [ProfileW-1:0]    profile;
    logic [IntLenW-1:0]     int_len_m1;
    logic [SpacingW-1:0]    spacing_m1;
    // beats 3 to 1
    logic [31:0]            late_q;
    logic [31:0]            late_i;
    logic [31:0]            prompt_q;
    logic [31:0]            prompt_i;
    logic [31:0]            early_q;
    logic [31:0]            early_i;
    // beat 0
    logic [15:0]            cn0;
    logic [EpochCountW-1:0] epoch;
    logic [8:0]             reserved_0_31_23;
    logic                   lock;
    loop_mode_e             mode;
    logic                   latch_marker;
    logic                   cfg_changed;
    gen_t                   gen;
    logic [1:0]             reserved_0_15_14;
    chan_t                  chan;
    record_type_e           rec_type;
  } epoch_record_t;

  // Beats 6 and 7 of the measurement record, from data extraction
  typedef struct packed {
    // beat 7
    logic [46:0] reserved_7_63_17;
    logic [16:0] tow;
    // beat 6
    logic [36:0] reserved_6_63_27;
    logic        inverted;
    logic        frame_sync;
    logic        bit_sync;
    logic [2:0]  reserved_6_23_21;
    logic [4:0]  bit_epoch;
    logic [15:0] bit_count;
  } meas_data_beats_t;

  typedef struct packed {
    meas_data_beats_t       data;
    // beat 5
    logic [NcoW-1:0]        carr_inc;
    logic [NcoW-1:0]        code_inc;
    // beat 4
    logic [NcoW-1:0]        carr_cycles;
    logic [NcoW-1:0]        carr_phase;
    // beat 3
    logic [15:0]            reserved_3_63_48;
    logic [EpochCountW-1:0] marked_epoch;
    logic [15:0]            reserved_3_31_16;
    logic [EpochCountW-1:0] prompt_epoch;
    // beat 2
    logic [PhaseFracW-1:0]  code_frac;
    logic [31-ChipW:0]      reserved_2_31_10;
    chip_t                  code_chip;
    // beat 1
    sample_index_t          latch_sample;
    // beat 0
    logic [15:0]            cn0;
    logic [15:0]            latch_seq;
    logic [8:0]             reserved_0_31_23;
    logic                   lock;
    loop_mode_e             mode;
    logic [1:0]             reserved_0_19_18;
    gen_t                   gen;
    logic [1:0]             reserved_0_15_14;
    chan_t                  chan;
    record_type_e           rec_type;
  } meas_record_t;

  function automatic record_t encode_epoch_record(epoch_out_t out);
    epoch_record_t image;
    image              = '0;
    image.rec_type     = RecEpoch;
    image.chan         = out.rec.chan;
    image.gen          = out.rec.gen;
    image.cfg_changed  = out.rec.cfg_changed;
    image.latch_marker = out.rec.latch_marker;
    image.mode         = out.loop.mode;
    image.lock         = out.loop.lock;
    image.epoch        = out.rec.epoch;
    image.cn0          = out.loop.cn0;
    image.early_i      = 32'(signed'(out.rec.acc.early.i));
    image.early_q      = 32'(signed'(out.rec.acc.early.q));
    image.prompt_i     = 32'(signed'(out.rec.acc.prompt.i));
    image.prompt_q     = 32'(signed'(out.rec.acc.prompt.q));
    image.late_i       = 32'(signed'(out.rec.acc.late.i));
    image.late_q       = 32'(signed'(out.rec.acc.late.q));
    image.spacing_m1   = out.rec.cfg.spacing_m1;
    image.int_len_m1   = out.rec.cfg.int_len_m1;
    image.profile      = out.rec.cfg.profile;
    image.update       = out.loop.trace.update;
    image.nu_valid     = out.loop.trace.nu_valid;
    image.fll_lock     = out.loop.trace.fll_lock;
    image.pll_lock     = out.loop.trace.pll_lock;
    image.loss         = out.loop.trace.loss;
    image.bit_sync     = out.loop.trace.bit_sync;
    image.grid         = out.loop.trace.grid;
    image.pll_count    = out.loop.trace.pll_count;
    image.fll_count    = out.loop.trace.fll_count;
    image.wake         = out.loop.trace.wake;
    image.carr_freq    = out.loop.trace.carr_freq;
    image.code_inc     = out.loop.rates.code_inc;
    image.carr_inc     = out.loop.rates.carr_inc;
    image.tau          = out.loop.trace.tau;
    image.phi          = out.loop.trace.phi;
    image.nu           = out.loop.trace.nu;
    image.cn0_ratio    = out.loop.trace.cn0_ratio;
    image.doppler      = out.loop.trace.doppler;
    image.code_freq    = out.loop.trace.code_freq;
    return image;
  endfunction

  // AXI widths
  localparam int unsigned AxilAddrW = 16;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiIdW = 2;

  // Unit register ports
  // The host forwards an access in a unit's address range as one request strobe, and the unit
  // answers with exactly one response strobe, one to 15 cycles later. A hole in the range is
  // answered with error set and rdata 0.
  typedef enum logic [2:0] {
    UnitNone = 3'd0,
    UnitRateSwitch = 3'd1,
    UnitLoop = 3'd2,
    UnitAcq = 3'd3,
    UnitPower = 3'd4,
    UnitData = 3'd5
  } reg_unit_e;

  localparam int unsigned NumRegUnits = 6;
  localparam int unsigned RegUnitTimeout = 15;
  localparam int unsigned UnitOffsetW = 8;

  typedef struct packed {
    logic write;
    logic [AxilAddrW-1:0] addr;
    logic [AxilDataW-1:0] wdata;
  } unit_reg_req_t;

  typedef struct packed {
    logic error;
    logic [AxilDataW-1:0] rdata;
  } unit_reg_rsp_t;

  // 0x00C0-0x00FF rate switch, 0x0200-0x03FF loop filters, 0x0400-0x04FF acquisition,
  // 0x0500-0x05FF power, 0x0600-0x06FF data extraction
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic reg_unit_e reg_unit_of(logic [AxilAddrW-1:0] addr);
    reg_unit_e unit;
    unit = UnitNone;
    if (addr[AxilAddrW-1:6] == 10'h003) begin
      unit = UnitRateSwitch;
    end else if (addr[AxilAddrW-1:9] == 7'h01) begin
      unit = UnitLoop;
    end else if (addr[AxilAddrW-1:8] == 8'h04) begin
      unit = UnitAcq;
    end else if (addr[AxilAddrW-1:8] == 8'h05) begin
      unit = UnitPower;
    end else if (addr[AxilAddrW-1:8] == 8'h06) begin
      unit = UnitData;
    end
    return unit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Data extraction to the loop engine: bit edge found for a channel. Epoch is the record that
  // completed bit sync and edge is the epoch number of a bit's first epoch, modulo 20.
  localparam int unsigned BitEpochs = 20;
  localparam int unsigned BitEdgeW = $clog2(BitEpochs);

  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic [EpochCountW-1:0] epoch;
    logic [BitEdgeW-1:0] edge_pos;
  } bit_sync_t;

  // Data-extraction fields appended to an epoch record on its way to the record writer and the
  // measurement join. Bit_epoch is the record's epoch within its bit.
  typedef struct packed {
    logic bit_sync;
    logic frame_sync;
    logic inverted;
    logic [15:0] bit_count;
    logic [BitEdgeW-1:0] bit_epoch;
    logic [16:0] tow;
  } data_status_t;

  typedef struct packed {
    epoch_out_t   epoch;
    data_status_t data;
  } data_out_t;

  // Acquisition hand-off: the host writes these into the channel's window and starts it as a
  // CH_CMD start would, with carrier phase 0 and the channel's own CH_TRACK
  typedef struct packed {
    chan_t chan;
    chan_code_cfg_t code_cfg;
    block_t start_block;
    code_phase_t code_phase;
    logic signed [31:0] carr_freq;
    logic [31:0] code_freq;
  } acq_handoff_t;

  // Hand-off offer from the acquisition engine, and the host's answer
  typedef struct packed {
    logic         valid;
    acq_handoff_t handoff;
  } acq_handoff_req_t;

  typedef struct packed {
    logic ready;
    logic done;
    logic refused;
  } acq_handoff_rsp_t;

  // Propagation across a duty-cycle gap and rescale across a rate switch, done on a channel's
  // context by the scheduler's arithmetic unit
  localparam int unsigned PropBlocksW = 24;
  localparam int unsigned RsScaleW = 32;
  localparam int unsigned RsDeadW = 32;

  typedef enum logic {
    PropWake    = 1'b0,
    PropRescale = 1'b1
  } prop_mode_e;

  // Blocks is W - n for a wake. Dead_advance marks a rescale at block B, which also advances
  // the phases over the dead interval.
  typedef struct packed {
    prop_mode_e mode;
    chan_t chan;
    gen_t gen;
    context_t ctx;
    logic [PropBlocksW-1:0] blocks;
    logic dead_advance;
  } prop_req_t;

  typedef struct packed {
    chan_t chan;
    gen_t gen;
    context_t ctx;
    logic has_epoch;
  } prop_rsp_t;

  // Increment scale (UQ8.24) and dead interval (UQ24.8) of a rate switch
  typedef struct packed {
    logic [RsScaleW-1:0] inc_scale;
    logic [RsDeadW-1:0]  dead;
  } rs_scale_t;

  // Sequencer to scheduler. Sleep is high in SLEEP, OFF and WAKE, propagate in WAKE only.
  typedef struct packed {
    logic   sleep;
    logic   propagate;
    block_t off_block;
    block_t wake_block;
  } pwr_sched_t;

  // Rate switch to scheduler. Go rises once B and the dead interval are known.
  typedef struct packed {
    logic armed;
    logic go;
    block_t block;
    rs_scale_t scale;
  } rs_sched_t;

  // Rate switch state, commit and switched rates toward the host registers
  typedef struct packed {
    logic        armed;
    logic        commit;
    logic [31:0] rate_k;
    logic [31:0] period_int;
    logic [15:0] period_frac;
    logic        irq;
  } rs_host_t;

  // Scheduler to loop engine: scale the channel's rate-table entry and convert with the new
  // rate constant from now on
  typedef struct packed {
    chan_t chan;
    gen_t  gen;
  } rescale_req_t;

  typedef struct packed {
    logic         valid;
    rescale_req_t req;
  } rescale_write_t;

  // CH_TRACK setting written with AT_EPOCH, waiting for its boundary
  typedef struct packed {
    logic pending;
    logic [EpochCountW-1:0] epoch;
    track_cfg_t cfg;
  } track_pend_t;

  // Settings of one channel, read by the scheduler from the host's window RAM at every pick
  typedef struct packed {
    track_cfg_t cfg;
    track_pend_t pend;
    chan_code_cfg_t code_cfg;
  } chan_settings_t;

  // Sleep groups of the memories
  typedef struct packed {
    logic ring;
    logic track;
    logic acq;
  } mem_sleep_t;

  // Groups whose sleep fell at least MemWakeCycles cycles ago, same fields as mem_sleep_t
  typedef mem_sleep_t mem_awake_t;

  localparam int unsigned MemWakeCycles = 4;

  // Power statistics, counter u of PWR_COUNT
  typedef enum logic [3:0] {
    PwrCycles   = 4'd0,
    PwrLane     = 4'd1,
    PwrAcq      = 4'd2,
    PwrLoop     = 4'd3,
    PwrData     = 4'd4,
    PwrMeas     = 4'd5,
    PwrDma      = 4'd6,
    PwrSched    = 4'd7,
    PwrRing     = 4'd8,
    PwrFeCore   = 4'd9,
    PwrHostChan = 4'd10
  } pwr_count_e;

  localparam int unsigned NumPwrCounts = 11;

  // Interrupt sources, bit positions of IRQ_STATUS
  localparam int unsigned IrqChanStop = 0;
  localparam int unsigned IrqStreamBreak = 1;
  localparam int unsigned IrqMeasDone = 2;
  localparam int unsigned IrqRingFull = 3;
  localparam int unsigned IrqRingError = 4;
  localparam int unsigned IrqAgc = 5;
  localparam int unsigned IrqAcqDone = 6;
  localparam int unsigned IrqLossOfLock = 7;
  localparam int unsigned IrqRefused = 8;
  localparam int unsigned IrqFrameSync = 9;
  localparam int unsigned IrqFrameLoss = 10;
  localparam int unsigned IrqRateSwitch = 11;
  localparam int unsigned IrqWake = 12;
  localparam int unsigned IrqUnitTimeout = 13;
  localparam int unsigned NumIrq = 14;

  // Measurement latch preparation and conversion states
  typedef enum logic [1:0] {
    PrepIdle,
    PrepLow,
    PrepMiddle,
    PrepHigh
  } latch_prep_e;

  typedef enum logic [3:0] {
    ConvIdle,
    ConvBase,
    ConvDiffLow,
    ConvDiffMiddle,
    ConvDiffHigh,
    ConvMulLow,
    ConvMulHigh,
    ConvWait,
    ConvSumLow,
    ConvSumHigh,
    ConvDeadLow,
    ConvDeadMiddle,
    ConvDeadHigh,
    ConvAddLow,
    ConvAddMiddle,
    ConvAddHigh
  } latch_conv_e;

  // Loop and data status of one epoch record, waiting in the measurement join
  localparam int unsigned Cn0W = 16;

  typedef struct packed {
    chan_t index;
    gen_t gen;
    loop_mode_e mode;
    logic lock;
    logic [Cn0W-1:0] cn0;
    logic [EpochCountW-1:0] epoch;
    data_status_t data;
  } meas_join_t;

  // Sample levels and the 3-bit carrier table of the numerics, shared by the lane and
  // acquisition. Cos and sin are taken at the centre of each octant.
  localparam int unsigned LevelW = 3;

  typedef logic signed [LevelW-1:0] level_t;

  function automatic level_t sample_level(logic sign, logic magnitude);
    level_t value;
    value = magnitude ? 3'sd3 : 3'sd1;
    return sign ? -value : value;
  endfunction

  function automatic level_t carrier_cos(logic [TrigW-1:0] octant);
    level_t value;
    unique case (octant)
      3'd0, 3'd7: value = 3'sd2;
      3'd1, 3'd6: value = 3'sd1;
      3'd2, 3'd5: value = -3'sd1;
      default:    value = -3'sd2;
    endcase
    return value;
  endfunction

  function automatic level_t carrier_sin(logic [TrigW-1:0] octant);
    level_t value;
    unique case (octant)
      3'd1, 3'd2: value = 3'sd2;
      3'd0, 3'd3: value = 3'sd1;
      3'd4, 3'd7: value = -3'sd1;
      default:    value = -3'sd2;
    endcase
    return value;
  endfunction

endpackage
