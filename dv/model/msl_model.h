// Transaction-level reference model of the Mesolite-GNSS front end, channels and records
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace msl {
namespace model {

// Block geometry
constexpr int kChannels = 64;
constexpr int kSamplesPerWord = 16;
constexpr int kPairsPerWord = 8;
constexpr int kWordsPerBlock = 64;
constexpr int kSamplesPerBlock = kSamplesPerWord * kWordsPerBlock;
constexpr int kRingWords = 4096;
constexpr int kBlankDelayPairs = 16;
constexpr int kCodeMemoryWords = 256;
constexpr int kCodeSlotChips = 1024;
constexpr int kRecordBytes = 64;
constexpr int kRecordBeats = 8;
constexpr int kSumBits = 20;

// Record types
constexpr uint8_t kEpochRecordType = 1;
constexpr uint8_t kMeasRecordType = 2;

// Register reset values
constexpr uint32_t kFeRateKReset = 0x08637BD0u;
constexpr uint32_t kCodeLfsrReset = 0x0AAE9A04u;
constexpr uint32_t kLfsrStagesMin = 2;
constexpr uint32_t kLfsrStagesMax = 10;
constexpr uint32_t kCodeLengthReset = 1023u;
constexpr uint32_t kMeasPeriodIntReset = 32000000u;

// Register fields
enum Format : uint32_t { kFormatReal1 = 0, kFormatReal2 = 1, kFormatComplex2 = 2 };

struct FeCfg {
  uint32_t format = kFormatReal1;
  bool iq_swap = false;
  bool spectral_inv = false;
  bool fe_enable = false;
  bool blank_pin = false;
  bool blank_det = false;
  static FeCfg decode(uint32_t value);
  uint32_t encode() const;
};

struct FeBlank {
  uint32_t window = 0;     // W - 1
  uint32_t threshold = 0;  // T, 0 disables
  static FeBlank decode(uint32_t value);
  uint32_t encode() const;
};

struct CodeLfsr {
  uint32_t taps1 = 0x204;
  uint32_t taps2 = 0x3A6;
  uint32_t stages1 = 10;
  uint32_t stages2 = 10;
  // Register fields as stored, with each STAGES field clamped to kLfsrStagesMin..kLfsrStagesMax
  static CodeLfsr decode(uint32_t value);
  uint32_t encode() const;
};

// CODE_LFSR as it reads back after a write of `written`
uint32_t code_lfsr_stored(uint32_t written);

struct ChTrack {
  uint32_t spacing = 0;
  uint32_t int_len = 0;
  uint32_t profile = 0;
  static ChTrack decode(uint32_t value);
  uint32_t encode() const;
  bool operator==(const ChTrack& other) const;
  bool operator!=(const ChTrack& other) const { return !(*this == other); }
};

struct ChCfg {
  uint32_t code_source = 0;  // 0 LFSR, 1 code memory
  uint32_t code_slot = 0;
  bool open_loop = false;
  static ChCfg decode(uint32_t value);
  uint32_t encode() const;
};

// One raw pin sample as it enters fe_data_i and fe_blank_i
struct PinSample {
  uint8_t data = 0;  // 3 I sign, 2 I magnitude, 1 Q sign, 0 Q magnitude
  bool blank = false;
};

// 72-bit ring word: slot s at bits 4s+3:4s of slots, pair p blank at bit p of blank
struct RingWord {
  uint64_t index = 0;  // word number in the stream, sample index / 16
  uint64_t slots = 0;
  uint8_t blank = 0;
  uint32_t ring_address() const { return static_cast<uint32_t>(index % kRingWords); }
  uint8_t slot(int sample) const { return (slots >> (4 * sample)) & 0xF; }
  bool blanked(int sample) const { return (blank >> (sample / 2)) & 1; }
  bool operator==(const RingWord& other) const;
};

struct AgcWindow {
  uint32_t seq = 0;       // AGC_SEQ after this window
  uint64_t last_word = 0; // stream word number that closed the window
  uint32_t i_mag = 0;
  uint32_t q_mag = 0;
  uint32_t i_neg = 0;
  uint32_t q_neg = 0;
  uint32_t blanked = 0;
};

// Global registers the model needs
struct GlobalConfig {
  uint32_t fe_cfg = 0;
  uint32_t fe_blank = 0;
  uint32_t fe_rate_k = kFeRateKReset;
  uint32_t code_lfsr = kCodeLfsrReset;
  uint32_t code_length = kCodeLengthReset;
  uint32_t agc_window = 0;
  uint64_t agc_start_word = 0;  // first stream word counted after the AGC_WINDOW write
  std::array<uint64_t, kCodeMemoryWords> code_memory{};
};

struct MeasConfig {
  bool enable = false;
  uint64_t first = 0;
  uint32_t period_int = kMeasPeriodIntReset;
  uint32_t period_frac = 0;

  // Latch k and later ones restart from a running sum with another period, as a rate switch or a period write
  // leaves them
  struct Restart {
    uint64_t k = 0;
    uint64_t sum_int = 0;
    uint32_t sum_frac = 0;
    uint32_t period_int = 0;
    uint32_t period_frac = 0;
  };
  std::vector<Restart> restarts;  // in k order

  // Host period writes while enabled, as the unit copies them: the step from latch k to k + 1 and later ones add
  // this period. A write seen while MEAS_NEXT shows latch n is copied at the advance to n + 1, so its k is n + 1.
  // When a rate switch converts latch k, its period wins that step and the copy is taken at the next advance.
  struct PeriodCopy {
    uint64_t k = 0;
    uint32_t period_int = 0;
    uint32_t period_frac = 0;
  };
  std::vector<PeriodCopy> copies;  // in k order, a later entry with the same k replaces an earlier one
};

// One sample-rate switch as the design carried it out, with D as RS_DEAD reports it. Every run of a
// scenario with switches is taken as started before the first one was armed.
struct RateSwitch {
  uint64_t block = 0;        // B, the first block at the new rate
  uint32_t inc_scale = 0;    // RS_INC_SCALE
  uint32_t ratio = 0;        // RS_RATIO
  uint32_t dead = 0;         // RS_DEAD
  uint32_t rate_k = 0;       // RS_RATE_K
  uint32_t period_int = 0;   // RS_PERIOD_INT
  uint32_t period_frac = 0;  // RS_PERIOD_FRAC
};

// Host events of one channel run, positioned in sample time
struct TrackWrite {
  uint64_t block = 0;  // seen by the block-start reads of this block and later
  uint32_t value = 0;  // CH_TRACK, AT_EPOCH and APPLY_EPOCH included
};

constexpr uint32_t kTrackAtEpoch = 1u << 15;
constexpr int kTrackApplyEpochShift = 16;

struct OpenLoopUpdate {
  uint16_t epoch = 0;  // CH_OL_EPOCH; lands when record epoch - 2 (mod 2^16) or later is acknowledged
  uint32_t code_inc = 0;
  uint32_t carr_inc = 0;
};

constexpr uint64_t kNoIndex = UINT64_MAX;
constexpr uint64_t kOverrunAge = 63;  // writer block minus next block

// CH_STATUS.CAUSE
enum StopCause : uint32_t { kCauseNone = 0, kCauseHost = 1, kCauseOverrun = 2, kCauseStreamBreak = 3 };

// One accepted or refused start of a channel, with the host's later writes
struct ChannelRun {
  int channel = 0;
  uint32_t cfg = 0;     // CH_CFG
  uint32_t track = 0;   // CH_TRACK at the start
  uint32_t seeds = 0;   // CH_SEEDS
  uint64_t start_block = 0;
  uint32_t code_chip = 0;
  uint32_t code_frac = 0;
  uint32_t carr_phase = 0;
  int32_t carr_freq = 0;   // 1/256 Hz
  uint32_t code_freq = 0;  // 1/256 chip/s
  uint64_t stop_block = UINT64_MAX;  // first block the channel no longer processes
  // Stopped by the host at a block the model does not know. The model runs the channel to the end of the
  // stream, and the design's records must be a prefix of the model's.
  bool stopped_anywhere = false;
  bool stream_break_at_start = false;  // FE_STATUS.STREAM_BREAK was set when the start was written

  // Host timing of the start for the overrun rule: SAMPLE_INDEX when the start was taken, and the number of
  // FIFO clears of the front end before it. Without an index the start block is taken as readable, and a clear
  // stops the run only when it falls after the start block.
  uint64_t start_index = kNoIndex;
  size_t clears_before_start = 0;
  std::vector<TrackWrite> track_writes;       // in block order
  std::vector<OpenLoopUpdate> ol_updates;     // in write order, each written after the previous landed
};

struct RateEntry {
  uint32_t code_inc = 0;
  uint32_t carr_inc = 0;
};

struct LoopStatus {
  uint32_t mode = 0;  // 0 open loop, 1 FLL, 2 PLL
  bool lock = false;
  uint16_t cn0 = 0;
};

// Loop fields of an epoch record, all 0 in open loop
struct LoopFields {
  bool update = false;
  bool nu_valid = false;
  bool fll_lock = false;
  bool pll_lock = false;
  bool loss_of_lock = false;
  bool bit_sync = false;
  uint32_t grid = 0;
  uint32_t pll_count = 0;
  uint32_t fll_count = 0;
  bool wake = false;
  uint32_t carrier_freq = 0;  // 1/256 Hz
  int16_t tau = 0;
  int16_t phi = 0;
  int16_t nu = 0;
  uint16_t cn0_ratio = 0;
  int32_t doppler = 0;        // Q16.16 Hz
  uint32_t code_freq = 0;     // 1/256 chip/s
};

// Epoch record (ring 0)
struct EpochRecord {
  uint32_t channel = 0;
  uint32_t generation = 0;
  bool cfg_changed = false;
  bool latch_marker = false;
  LoopStatus loop;
  uint16_t epoch = 0;
  int32_t early_i = 0;
  int32_t early_q = 0;
  int32_t prompt_i = 0;
  int32_t prompt_q = 0;
  int32_t late_i = 0;
  int32_t late_q = 0;
  uint32_t track = 0;  // CH_TRACK bits 9:0 in force for this epoch's prompt tap
  LoopFields fields;
  RateEntry rates;     // rate-table entry after this record
  uint64_t post_sample = 0;  // sample at which the late tap entered the next epoch (not encoded)
  uint64_t boundary_sample = 0;  // prompt boundary of this epoch, the start sample for record 0 (not encoded)
  bool operator==(const EpochRecord& other) const;
};

// Measurement record (ring 1)
struct MeasRecord {
  uint32_t channel = 0;
  uint32_t generation = 0;
  LoopStatus loop;
  uint16_t latch_seq = 0;
  uint64_t sample = 0;  // S
  uint32_t code_chip = 0;
  uint32_t code_frac = 0;
  uint16_t prompt_epoch = 0;
  uint16_t marked_epoch = 0;
  uint32_t carr_phase = 0;
  uint32_t carr_cycles = 0;
  RateEntry rates;
  size_t meas_span = 0;       // span of the MEAS_CTRL settings whose latch the channel took (not encoded)
  uint64_t post_sample = 0;   // post_sample of the marked record (not encoded)
  bool operator==(const MeasRecord& other) const;
};

using RecordImage = std::array<uint8_t, kRecordBytes>;

RecordImage encode_epoch_record(const EpochRecord& record);
RecordImage encode_meas_record(const MeasRecord& record);
bool decode_epoch_record(const RecordImage& image, EpochRecord* record);
bool decode_meas_record(const RecordImage& image, MeasRecord* record);
uint64_t record_beat(const RecordImage& image, int beat);
std::string describe(const EpochRecord& record);
std::string describe(const MeasRecord& record);

// Closed-loop hook, called as each record of a closed-loop channel is acknowledged. It may
// change the rate-table entry and fills in the loop status and fields of the record. The
// run tells a restart from a later record of the same channel. Without a hook a
// closed-loop channel keeps its initial rates and its loop fields stay 0.
using LoopEngine = std::function<void(const ChannelRun& run, EpochRecord* record, RateEntry* entry)>;

struct DoubleEpoch;

// The same hook for the double-precision channel
using DoubleLoopEngine = std::function<void(const ChannelRun& run, DoubleEpoch* epoch, RateEntry* entry)>;

// Arithmetic helpers
uint32_t code_inc_from_freq(uint32_t code_freq, uint32_t fe_rate_k);
uint32_t carr_inc_from_freq(int32_t carr_freq, uint32_t fe_rate_k);
uint32_t fe_rate_k_from_rate(double sample_rate_hz);
bool spacing_legal(uint32_t code_inc, uint32_t spacing);
uint32_t rs_scale_code(uint32_t increment, uint32_t inc_scale);
uint32_t rs_scale_carr(uint32_t increment, uint32_t inc_scale);
uint32_t rs_dead(uint64_t cycles, uint32_t core_ratio, uint32_t ratio);  // RS_DEAD from M
int cos_table(uint32_t octant);
int sin_table(uint32_t octant);
int32_t wrap_sum(int64_t sum);  // to 20-bit signed

// Code generator
uint32_t lfsr_step(uint32_t state, uint32_t taps, uint32_t stages);
std::vector<uint8_t> lfsr_code(const CodeLfsr& lfsr, uint32_t seeds, uint32_t length);  // code bits 0/1
std::vector<uint8_t> memory_code(const std::array<uint64_t, kCodeMemoryWords>& memory, uint32_t slot,
                                 uint32_t length);
int ca_g2_delay(int prn);          // IS-GPS-200 Table 3-Ia, PRN 1..32
uint32_t ca_g2_seed(int prn);      // SEED2 for CH_SEEDS bits 19:10
uint32_t ca_seeds(int prn);        // CH_SEEDS value with SEED1 all ones
std::vector<uint8_t> ca_code_phase_selector(int prn);  // independent two-tap form, 1023 bits
void store_code(std::array<uint64_t, kCodeMemoryWords>* memory, uint32_t slot, const std::vector<uint8_t>& bits);

// Front end: format, swap, inversion, blanking, packing and AGC
class FrontEnd {
 public:
  explicit FrontEnd(const GlobalConfig& config);
  void push(const PinSample* samples, size_t count);
  void clear();  // FIFO clear: drops words still in the port and rounds the index up to a block
  void flush();  // end of input: words still waiting for detector look-ahead are emitted as if no pulse follows
  const std::vector<RingWord>& words() const { return words_; }
  const std::vector<AgcWindow>& agc_windows() const { return agc_; }
  uint64_t next_sample_index() const;  // where the next word will start
  std::vector<uint64_t> clear_words() const { return clear_words_; }  // first word index after each clear
  uint8_t format_slot(uint8_t pins, uint64_t sample_index) const;

 private:
  void emit_ready(bool final);
  void emit_word(uint64_t word);
  GlobalConfig config_;
  FeCfg fe_cfg_;
  FeBlank fe_blank_;
  uint64_t segment_start_ = 0;  // sample index of the first sample after the last clear
  std::vector<uint8_t> slots_;        // slots of the current segment
  std::vector<uint8_t> pin_blank_;    // per pair of the current segment
  std::vector<uint8_t> det_blank_;    // per pair of the current segment
  std::vector<uint8_t> mag_count_;    // per pair of the current segment
  uint64_t emitted_ = 0;              // words of the current segment emitted
  std::vector<RingWord> words_;
  std::vector<AgcWindow> agc_;
  std::vector<uint64_t> clear_words_;
  AgcWindow agc_running_;
  uint64_t agc_count_ = 0;
};

// Sample stream as the channels see it: ring words indexed by stream word
class SampleStore {
 public:
  explicit SampleStore(const std::vector<RingWord>& words);
  bool has(uint64_t sample) const;
  uint8_t slot(uint64_t sample) const;
  bool blanked(uint64_t sample) const;
  uint64_t end_sample() const { return end_; }  // one past the last sample present
  bool gap_between(uint64_t first_sample, uint64_t last_sample) const;  // true if a sample in range is missing

 private:
  uint64_t begin_ = 0;
  uint64_t end_ = 0;
  std::vector<uint64_t> slots_;
  std::vector<uint8_t> blanks_;
  std::vector<uint8_t> present_;
};

// Latch sample k
uint64_t latch_sample(const MeasConfig& meas, uint64_t k);

// Latch restarts of a list of switches: the first latch at or after each switch block is moved to the new
// time line and later ones add the new period
MeasConfig convert_latches(const MeasConfig& meas, const std::vector<RateSwitch>& switches);

struct ChannelResult {
  int run = 0;
  int channel = 0;
  bool refused = false;
  bool spacing_refused = false;  // CH_STATUS.SPACING_REFUSED at the end
  uint32_t generation = 0;
  uint64_t end_sample = 0;       // one past the last sample processed
  std::vector<uint64_t> sleep_blocks;  // next block of the channel at each off interval it slept through
  uint32_t cause = kCauseNone;   // how the run ended, kCauseNone while it is still active or when refused
  bool stopped() const { return cause == kCauseOverrun || cause == kCauseStreamBreak; }  // CH_STOPPED, CHAN_STOP
  std::vector<EpochRecord> records;
  std::vector<MeasRecord> meas_records;
  std::vector<MeasRecord> unwritten_latches;  // latches taken whose marked record never posted
  uint32_t rescales = 0;          // rate switches applied to the channel
  uint32_t carried_rescales = 0;  // of them with a carried rate copy (rates_next) pending
  uint32_t dead_boundaries = 0;   // prompt boundaries that fell inside a dead interval
};

// Per-sample trace of one channel, for debugging and for the double-precision comparison
struct SampleTrace {
  uint64_t sample = 0;
  uint32_t code_chip = 0;
  uint32_t code_frac = 0;
  int64_t prompt_epoch = 0;
  uint64_t carr = 0;  // {cycles, phase}
  uint32_t octant = 0;
  int wiped_i = 0;
  int wiped_q = 0;
  uint32_t chip_early = 0, chip_prompt = 0, chip_late = 0;
  int64_t epoch_early = 0, epoch_prompt = 0, epoch_late = 0;
};

// Off interval of the duty-cycle sequencer: channels process blocks before off_block, sleep, and are
// propagated to wake_block, where they go on as if they had tracked through the gap
struct SleepInterval {
  uint64_t off_block = 0;   // Boff
  uint64_t on_block = 0;    // Bon
  uint64_t wake_block = 0;  // W
};

// MEAS_CTRL write after the settings of Scenario::meas, placed by SAMPLE_INDEX when it landed. A write with
// meas.enable set loads the latch from meas.first, a write with it clear stops the latch. Channels keep up with
// the writer, so a write reaches every channel at the first block that was not readable when it landed.
struct MeasWrite {
  uint64_t index = 0;
  MeasConfig meas;
};

struct Scenario {
  GlobalConfig global;
  MeasConfig meas;
  std::vector<MeasWrite> meas_writes;  // in host order; span n + 1 starts at write n, span 0 is meas
  std::vector<RateSwitch> switches;  // in block order
  std::vector<ChannelRun> runs;  // in host order; a run of a channel with an earlier run lacking a stop is refused
  std::vector<SleepInterval> sleeps;  // in block order
  LoopEngine loop;
  DoubleLoopEngine loop_double;
};

// A latch that completes and sets MEAS_STATUS and MEAS_DONE. It advances at writer index sample + 67,584, or at its
// load when that comes later, and completes when the last of its records has been written. A record is taken as
// written once the block in which its marked record posted is readable, so index is the earliest writer index of the
// completion. Ring drops and channels stopped with a latch pending are not modelled.
struct LatchCompletion {
  size_t meas_span = 0;
  uint16_t seq = 0;
  uint64_t sample = 0;
  uint32_t records = 0;
  uint64_t index = 0;
  uint32_t status() const { return seq | records << 16; }  // MEAS_STATUS
};

struct Result {
  std::vector<RingWord> words;
  std::vector<AgcWindow> agc;
  std::vector<ChannelResult> channels;  // one per run, same order
  std::vector<uint64_t> latches;        // latch samples inside the stream, over every span
  std::vector<LatchCompletion> completions;  // in index order
  std::vector<RecordImage> epoch_images(int run) const;
  std::vector<RecordImage> meas_images(int run) const;
};

// Runs the channels of a scenario over a finished front end
Result run(const Scenario& scenario, const FrontEnd& front_end);

// Convenience: front end and channels from a flat pin stream without clears
Result run(const Scenario& scenario, const std::vector<PinSample>& samples);

// Single channel with an optional per-sample trace callback
ChannelResult run_channel(const Scenario& scenario, int run, const SampleStore& store, uint32_t generation,
                          const std::function<void(const SampleTrace&)>& trace = nullptr);

// Double-precision channel: the same samples, code, taps and rate rules, with the
// replica taken from exact cos/sin of the full carrier phase and the sums kept in
// double. A closed-loop channel is steered by loop_double. The NCO phases stay on
// the 2^-32 grid of the fixed-point channel, which is 1.3 mHz at 5.714 MHz.
struct DoubleEpoch {
  uint32_t channel = 0;
  uint32_t epoch = 0;
  double early_i = 0, early_q = 0, prompt_i = 0, prompt_q = 0, late_i = 0, late_q = 0;
  uint32_t track = 0;
  bool cfg_changed = false;
  RateEntry rates;  // rate-table entry after this epoch
  uint32_t mode = 0;
  bool lock = false;
  bool update = false;
  double doppler = 0;  // Hz
  double cn0_ratio = 0;  // narrow-wide power ratio of the estimate, 0 before the first cell
  uint64_t post_sample = 0;
};

struct DoubleResult {
  std::vector<DoubleEpoch> epochs;
};

DoubleResult run_channel_double(const Scenario& scenario, int run, const SampleStore& store,
                                const std::function<void(const SampleTrace&)>& trace = nullptr);

}  // namespace model
}  // namespace msl
