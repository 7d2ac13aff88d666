// Channel processing: code and carrier NCOs, taps, epoch records and measurement latches.
// The same engine runs with the 3-bit cos/sin table and integer sums, or with exact
// cos/sin and double sums for the precision comparison. Phases are integer in both,
// because the increments are exact in 2^-32 units and the fixed-point phase is exact.
#include <algorithm>
#include <cmath>
#include <optional>

#include "msl_model.h"
#include "msl_power.h"

namespace msl {
namespace model {

namespace {

constexpr int kTaps = 3;
constexpr int kEarly = 0;
constexpr int kPrompt = 1;
constexpr int kLate = 2;
constexpr int kEpochSlots = 4;
constexpr uint64_t kFracOne = 1ull << 32;
constexpr double kTwoPi = 6.283185307179586476925;

struct FixedReplica {
  using Sum = int64_t;
  static void wipe(int i_value, int q_value, uint64_t carr, Sum* wiped_i, Sum* wiped_q, uint32_t* octant) {
    *octant = static_cast<uint32_t>(carr >> 29) & 7;
    const int cosine = cos_table(*octant);
    const int sine = sin_table(*octant);
    *wiped_i = i_value * cosine + q_value * sine;
    *wiped_q = q_value * cosine - i_value * sine;
  }
};

struct ExactReplica {
  using Sum = double;
  static void wipe(int i_value, int q_value, uint64_t carr, Sum* wiped_i, Sum* wiped_q, uint32_t* octant) {
    *octant = static_cast<uint32_t>(carr >> 29) & 7;
    const double angle = kTwoPi * std::ldexp(static_cast<double>(static_cast<uint32_t>(carr)), -32);
    const double cosine = std::cos(angle);
    const double sine = std::sin(angle);
    *wiped_i = i_value * cosine + q_value * sine;
    *wiped_q = q_value * cosine - i_value * sine;
  }
};

void sample_values(uint8_t slot, uint32_t format, int* i_value, int* q_value) {
  const int i_magnitude = (slot & 0x4) ? 3 : 1;
  const int q_magnitude = (slot & 0x1) ? 3 : 1;
  if (format == kFormatReal1) {
    *i_value = (slot & 0x8) ? -1 : 1;
    *q_value = 0;
  } else if (format == kFormatReal2) {
    *i_value = (slot & 0x8) ? -i_magnitude : i_magnitude;
    *q_value = 0;
  } else {
    *i_value = (slot & 0x8) ? -i_magnitude : i_magnitude;
    *q_value = (slot & 0x2) ? -q_magnitude : q_magnitude;
  }
}

// Epoch m is at or after epoch e in 16-bit epoch numbers
bool epoch_reached(int64_t epoch, uint16_t target) {
  return static_cast<uint16_t>(static_cast<uint16_t>(epoch) - target) < 0x8000;
}

bool ol_update_lands(uint16_t update_epoch, uint64_t record_epoch) {
  const uint16_t target = static_cast<uint16_t>(update_epoch - 2);
  return static_cast<uint16_t>(static_cast<uint16_t>(record_epoch) - target) < 0x8000;
}

// Latch settings of span n, the settings at the start and then one span per MEAS_CTRL write
const MeasConfig& meas_span(const Scenario& scenario, size_t span) {
  return span == 0 ? scenario.meas : scenario.meas_writes[span - 1].meas;
}

// First sample of span n, the first block that was not readable when its write landed
uint64_t meas_span_start(const Scenario& scenario, size_t span) {
  if (span == 0) return 0;
  if (span > scenario.meas_writes.size()) return UINT64_MAX;
  return scenario.meas_writes[span - 1].index / kSamplesPerBlock * kSamplesPerBlock;
}

// Two writes in one block leave only the later one in force
size_t meas_span_at(const Scenario& scenario, uint64_t sample) {
  size_t span = 0;
  while (span < scenario.meas_writes.size() && meas_span_start(scenario, span + 1) <= sample) ++span;
  return span;
}

template <typename Sum>
struct EpochSums {
  int64_t epoch = INT64_MIN;
  Sum i = 0;
  Sum q = 0;
};

struct EpochInfo {
  int64_t epoch = INT64_MIN;
  uint64_t sample = 0;
  ChTrack track;
  bool cfg_changed = false;
  bool marker = false;
};

struct PendingLatch {
  MeasRecord record;
  int64_t target = 0;
};

template <typename Sum>
struct PostedEpoch {
  int64_t epoch = 0;
  uint64_t sample = 0;
  EpochSums<Sum> sums[kTaps];
  EpochInfo info;
  RateEntry in_force;
};

template <typename Replica>
class Engine {
 public:
  using Sum = typename Replica::Sum;

  Engine(const Scenario& scenario, int run, const SampleStore& store, uint32_t generation)
      : scenario_(scenario), run_(scenario.runs.at(run)), store_(store), generation_(generation) {
    const ChCfg cfg = ChCfg::decode(run_.cfg);
    format_ = FeCfg::decode(scenario.global.fe_cfg).format;
    if (format_ == 3) format_ = kFormatComplex2;
    open_loop_ = cfg.open_loop;
    length_ = scenario.global.code_length & 0x3FF;

    const std::vector<uint8_t> bits =
        cfg.code_source ? memory_code(scenario.global.code_memory, cfg.code_slot, length_)
                        : lfsr_code(CodeLfsr::decode(scenario.global.code_lfsr), run_.seeds, length_);
    chips_.resize(bits.size());
    for (size_t n = 0; n < bits.size(); ++n) chips_[n] = bits[n] ? -1 : 1;

    table_.code_inc = code_inc_from_freq(run_.code_freq, scenario.global.fe_rate_k);
    table_.carr_inc = carr_inc_from_freq(run_.carr_freq, scenario.global.fe_rate_k);
    code_inc_ = table_.code_inc;
    carr_inc_ = table_.carr_inc;
    track_ = ChTrack::decode(run_.track);
    written_track_ = track_;
  }

  bool legal_start() const { return length_ > 0 && spacing_legal(code_inc_, track_.spacing); }

  template <typename OnEpoch>
  void run(OnEpoch on_epoch, const std::function<void(const SampleTrace&)>& trace) {
    chip_ = run_.code_chip & 0x3FF;
    frac_ = run_.code_frac;
    epoch_ = 0;
    carr_ = run_.carr_phase;
    boundary_next_ = false;

    for (const RateSwitch& change : scenario_.switches)
      if (change.block < run_.start_block) rescale(change, false);

    const uint64_t start = run_.start_block * kSamplesPerBlock;
    end_sample_ = start;
    info_[0].epoch = 0;
    info_[0].sample = start;
    info_[0].track = track_;
    find_latch(start);
    init_taps();

    for (uint64_t block = run_.start_block; block < run_.stop_block; ++block) {
      if (const SleepInterval* interval = sleep_at(block)) {
        sleep_blocks_.push_back(block);
        wake(block, interval->wake_block);
        block = interval->wake_block;
        end_sample_ = block * kSamplesPerBlock;
        if (block >= run_.stop_block) break;
      }
      const uint64_t first = block * kSamplesPerBlock;
      if (store_.gap_between(first, first + kSamplesPerBlock - 1)) break;

      for (const RateSwitch& change : scenario_.switches)
        if (change.block == block) rescale(change, true);

      // Block-start reads
      take_track_writes(block);
      block_written_ = written_track_;
      block_pending_ = pending_;
      block_pending_track_ = pending_track_;
      block_pending_epoch_ = pending_epoch_;
      block_entry_ = table_;
      block_code_inc_ = code_inc_;

      for (uint64_t sample = first; sample < first + kSamplesPerBlock; ++sample) {
        step(sample, on_epoch, trace);
      }
      end_sample_ = first + kSamplesPerBlock;
    }
  }

  uint64_t end_sample() const { return end_sample_; }
  const std::vector<uint64_t>& sleep_blocks() const { return sleep_blocks_; }
  bool spacing_refused() const { return spacing_refused_; }
  uint32_t rescales() const { return rescales_; }
  uint32_t carried_rescales() const { return carried_rescales_; }
  uint32_t dead_boundaries() const { return dead_boundaries_; }
  std::vector<MeasRecord>& meas_records() { return meas_records_; }
  std::vector<MeasRecord> unwritten_latches() const {
    std::vector<MeasRecord> records;
    if (held_) records.push_back(held_->record);
    return records;
  }
  RateEntry* table() { return &table_; }
  bool open_loop() const { return open_loop_; }

  // Lands the open-loop updates due at the acknowledgement of this record
  void land_open_loop(int64_t record_epoch) {
    if (!open_loop_) return;
    while (ol_next_ < run_.ol_updates.size() && ol_update_lands(run_.ol_updates[ol_next_].epoch, record_epoch)) {
      table_.code_inc = run_.ol_updates[ol_next_].code_inc;
      table_.carr_inc = run_.ol_updates[ol_next_].carr_inc;
      ++ol_next_;
    }
  }

  // Turns the latch marked on this epoch into a measurement record
  void complete_latches(int64_t epoch, uint64_t post_sample, const LoopStatus& loop) {
    if (!held_ || held_->target != epoch) return;
    held_->record.loop = loop;
    held_->record.marked_epoch = static_cast<uint16_t>(epoch);
    held_->record.post_sample = post_sample;
    meas_records_.push_back(held_->record);
    held_.reset();
    marked_post_ = post_sample;
  }

 private:
  // A write of either kind replaces a pending setting; a plain write also replaces the one in force
  void take_track_writes(uint64_t block) {
    while (next_write_ < run_.track_writes.size() && run_.track_writes[next_write_].block <= block) {
      const uint32_t value = run_.track_writes[next_write_++].value;
      if (value & kTrackAtEpoch) {
        pending_ = true;
        pending_track_ = ChTrack::decode(value);
        pending_epoch_ = static_cast<uint16_t>(value >> kTrackApplyEpochShift);
      } else {
        pending_ = false;
        written_track_ = ChTrack::decode(value);
      }
    }
  }

  const SleepInterval* sleep_at(uint64_t block) const {
    for (const SleepInterval& interval : scenario_.sleeps)
      if (block >= interval.off_block && block < interval.wake_block) return &interval;
    return nullptr;
  }

  // Propagation to the wake block, after which the channel restarts like a new start with the moved phases
  void wake(uint64_t next, uint64_t wake_block) {
    RateEntry in_force;
    in_force.code_inc = code_inc_;
    in_force.carr_inc = carr_inc_;
    if (rates_at_ == next * kSamplesPerBlock) in_force = pending_rates_;
    const PropagatedPhase phase =
        propagate(chip_, frac_, static_cast<uint64_t>(epoch_), carr_, in_force.code_inc, in_force.carr_inc, length_,
                  wake_block - next);
    chip_ = phase.code_chip;
    frac_ = phase.code_frac;
    epoch_ = static_cast<int64_t>(phase.epoch);
    carr_ = phase.carr;
    code_inc_ = in_force.code_inc;
    carr_inc_ = in_force.carr_inc;
    rates_at_ = UINT64_MAX;
    boundary_next_ = false;

    // Sums, tap flags and latch flags start afresh, the configuration stays
    first_epoch_ = epoch_;
    for (EpochInfo& info : info_) info = EpochInfo();
    info_[epoch_ & (kEpochSlots - 1)].epoch = epoch_;
    info_[epoch_ & (kEpochSlots - 1)].track = track_;
    for (auto& slots : finished_)
      for (EpochSums<Sum>& sums : slots) sums = EpochSums<Sum>();
    held_.reset();
    marked_post_ = UINT64_MAX;
    find_latch(wake_block * kSamplesPerBlock);
    init_taps();
  }

  // First latch at or after sample in the span that holds it, or none before the span ends
  void find_latch(uint64_t sample) {
    span_ = meas_span_at(scenario_, sample);
    span_end_ = meas_span_start(scenario_, span_ + 1);
    next_latch_ = UINT64_MAX;
    const MeasConfig& meas = meas_span(scenario_, span_);
    if (!meas.enable) return;
    latch_count_ = 0;
    while ((next_latch_ = latch_sample(meas, latch_count_)) < sample) ++latch_count_;
  }

  uint64_t spacing_frac() const { return (static_cast<uint64_t>(track_.spacing) + 1) << 28; }

  void taps(uint32_t chip[kTaps], int64_t epoch[kTaps]) const {
    const uint64_t spacing = spacing_frac();
    chip[kPrompt] = chip_;
    epoch[kPrompt] = epoch_;

    chip[kEarly] = chip_;
    epoch[kEarly] = epoch_;
    if (frac_ + spacing >= kFracOne) {
      if (++chip[kEarly] == length_) {
        chip[kEarly] = 0;
        ++epoch[kEarly];
      }
    }

    chip[kLate] = chip_;
    epoch[kLate] = epoch_;
    if (frac_ < spacing) {
      if (chip[kLate] == 0) {
        chip[kLate] = length_ - 1;
        --epoch[kLate];
      } else {
        --chip[kLate];
      }
    }
  }

  void init_taps() {
    uint32_t chip[kTaps];
    int64_t epoch[kTaps];
    taps(chip, epoch);
    for (int tap = 0; tap < kTaps; ++tap) {
      tap_epoch_[tap] = epoch[tap];
      tap_sums_[tap] = EpochSums<Sum>();
      tap_sums_[tap].epoch = epoch[tap];
    }
  }

  void boundary(uint64_t sample) {
    EpochInfo info;
    info.epoch = epoch_;
    info.sample = sample;
    const bool due = block_pending_ && epoch_reached(epoch_, block_pending_epoch_);
    const ChTrack& block_track = due ? block_pending_track_ : block_written_;
    if (block_track != track_) {
      if (spacing_legal(block_code_inc_, block_track.spacing)) {
        track_ = block_track;
        info.cfg_changed = true;
      } else {
        spacing_refused_ = true;
      }
    }
    info.track = track_;
    info.marker = held_ && held_->target == epoch_;
    info_[epoch_ & (kEpochSlots - 1)] = info;

    pending_rates_ = block_entry_;
    rates_at_ = (sample / kSamplesPerWord + 1) * kSamplesPerWord;
  }

  template <typename OnEpoch>
  void step(uint64_t sample, OnEpoch& on_epoch, const std::function<void(const SampleTrace&)>& trace) {
    // Events at this sample
    if (boundary_next_) {
      boundary(sample);
      boundary_next_ = false;
    }
    if (sample == rates_at_) {
      code_inc_ = pending_rates_.code_inc;
      carr_inc_ = pending_rates_.carr_inc;
      rates_at_ = UINT64_MAX;
    }
    if (sample == span_end_) find_latch(sample);
    if (sample == next_latch_) latch(sample);

    // Taps and epoch changes
    uint32_t chip[kTaps];
    int64_t epoch[kTaps];
    taps(chip, epoch);
    for (int tap = 0; tap < kTaps; ++tap) {
      if (epoch[tap] == tap_epoch_[tap]) continue;
      finished_[tap][tap_epoch_[tap] & (kEpochSlots - 1)] = tap_sums_[tap];
      if (tap == kLate && tap_epoch_[tap] >= first_epoch_) post(tap_epoch_[tap], sample, on_epoch);
      tap_epoch_[tap] = epoch[tap];
      tap_sums_[tap] = EpochSums<Sum>();
      tap_sums_[tap].epoch = epoch[tap];
    }

    // Wipe-off and accumulation
    int i_value = 0;
    int q_value = 0;
    sample_values(store_.slot(sample), format_, &i_value, &q_value);
    Sum wiped_i = 0;
    Sum wiped_q = 0;
    uint32_t octant = 0;
    Replica::wipe(i_value, q_value, carr_, &wiped_i, &wiped_q, &octant);
    if (!store_.blanked(sample)) {
      for (int tap = 0; tap < kTaps; ++tap) {
        if (epoch[tap] < first_epoch_) continue;
        const int chip_value = chips_[chip[tap]];
        tap_sums_[tap].i += wiped_i * chip_value;
        tap_sums_[tap].q += wiped_q * chip_value;
      }
    }

    if (trace) {
      SampleTrace row;
      row.sample = sample;
      row.code_chip = chip_;
      row.code_frac = frac_;
      row.prompt_epoch = epoch_;
      row.carr = carr_;
      row.octant = octant;
      row.wiped_i = static_cast<int>(wiped_i);
      row.wiped_q = static_cast<int>(wiped_q);
      row.chip_early = chip[kEarly];
      row.chip_prompt = chip[kPrompt];
      row.chip_late = chip[kLate];
      row.epoch_early = epoch[kEarly];
      row.epoch_prompt = epoch[kPrompt];
      row.epoch_late = epoch[kLate];
      trace(row);
    }

    // Advance
    carr_ += static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(carr_inc_)));
    const uint64_t next_frac = static_cast<uint64_t>(frac_) + code_inc_;
    frac_ = static_cast<uint32_t>(next_frac);
    if (next_frac >= kFracOne) {
      if (++chip_ >= length_) {
        chip_ = 0;
        ++epoch_;
        boundary_next_ = true;
      }
    }
  }

  // Increments in use, the carried copy and the rate-table entry move to the new rate. With the advance the
  // phases also cross the dead interval, which may end the prompt epoch at the first sample of the block.
  void rescale(const RateSwitch& change, bool advance) {
    code_inc_ = rs_scale_code(code_inc_, change.inc_scale);
    carr_inc_ = rs_scale_carr(carr_inc_, change.inc_scale);
    if (rates_at_ != UINT64_MAX) {
      pending_rates_.code_inc = rs_scale_code(pending_rates_.code_inc, change.inc_scale);
      pending_rates_.carr_inc = rs_scale_carr(pending_rates_.carr_inc, change.inc_scale);
    }
    table_.code_inc = rs_scale_code(table_.code_inc, change.inc_scale);
    table_.carr_inc = rs_scale_carr(table_.carr_inc, change.inc_scale);
    ++rescales_;
    if (!advance) return;

    const uint64_t code_advance = (static_cast<uint64_t>(code_inc_) * change.dead) >> 8;
    const int64_t carr_advance = (static_cast<int64_t>(static_cast<int32_t>(carr_inc_)) * change.dead) >> 8;
    uint64_t phase = (static_cast<uint64_t>(chip_) << 32 | frac_) + code_advance;
    if (phase >= static_cast<uint64_t>(length_) << 32) {
      phase -= static_cast<uint64_t>(length_) << 32;
      ++epoch_;
      boundary_next_ = true;
      ++dead_boundaries_;
    }
    chip_ = static_cast<uint32_t>(phase >> 32);
    frac_ = static_cast<uint32_t>(phase);
    carr_ += static_cast<uint64_t>(carr_advance);
    if (rates_at_ != UINT64_MAX) ++carried_rescales_;
  }

  // A channel holds one latch and passes over any new one up to the block in which the marked record of the held
  // latch posts. The interface leaves a later block to timing, and there we take the new latch.
  void latch(uint64_t sample) {
    const bool posted_here = marked_post_ != UINT64_MAX && marked_post_ / kSamplesPerBlock == sample / kSamplesPerBlock;
    if (!held_ && !posted_here) take_latch(sample);
    ++latch_count_;
    next_latch_ = latch_sample(meas_span(scenario_, span_), latch_count_);
  }

  void take_latch(uint64_t sample) {
    PendingLatch latch;
    latch.record.channel = static_cast<uint32_t>(run_.channel);
    latch.record.generation = generation_;
    latch.record.latch_seq = static_cast<uint16_t>(latch_count_);
    latch.record.sample = sample;
    latch.record.code_chip = chip_;
    latch.record.code_frac = frac_;
    latch.record.prompt_epoch = static_cast<uint16_t>(epoch_);
    latch.record.carr_phase = static_cast<uint32_t>(carr_);
    latch.record.carr_cycles = static_cast<uint32_t>(carr_ >> 32);
    latch.record.rates.code_inc = code_inc_;
    latch.record.rates.carr_inc = carr_inc_;
    latch.record.meas_span = span_;
    latch.target = epoch_ + 1;
    held_ = latch;
  }

  template <typename OnEpoch>
  void post(int64_t epoch, uint64_t sample, OnEpoch& on_epoch) {
    PostedEpoch<Sum> posted;
    posted.epoch = epoch;
    posted.sample = sample;
    for (int tap = 0; tap < kTaps; ++tap) {
      const EpochSums<Sum>& sums = finished_[tap][epoch & (kEpochSlots - 1)];
      if (sums.epoch == epoch) posted.sums[tap] = sums;
    }
    const EpochInfo& info = info_[epoch & (kEpochSlots - 1)];
    if (info.epoch == epoch) posted.info = info;
    posted.in_force.code_inc = code_inc_;
    posted.in_force.carr_inc = carr_inc_;

    // The acknowledgement of a record at or after the pending epoch puts the pending setting in force
    if (pending_ && epoch_reached(epoch, pending_epoch_)) {
      written_track_ = pending_track_;
      pending_ = false;
    }
    on_epoch(posted);
  }

  const Scenario& scenario_;
  const ChannelRun& run_;
  const SampleStore& store_;
  uint32_t generation_;
  uint32_t format_ = 0;
  bool open_loop_ = false;
  uint32_t length_ = 0;
  std::vector<int> chips_;

  // NCOs
  uint32_t chip_ = 0;
  uint32_t frac_ = 0;
  int64_t epoch_ = 0;
  uint64_t carr_ = 0;
  uint32_t code_inc_ = 0;
  uint32_t carr_inc_ = 0;
  bool boundary_next_ = false;
  int64_t first_epoch_ = 0;  // taps before this epoch are discarded, 0 or the epoch after a wake
  std::vector<uint64_t> sleep_blocks_;

  // Tracking configuration and rate table
  ChTrack track_;
  ChTrack written_track_;
  bool pending_ = false;
  ChTrack pending_track_;
  uint16_t pending_epoch_ = 0;
  size_t next_write_ = 0;
  ChTrack block_written_;
  bool block_pending_ = false;
  ChTrack block_pending_track_;
  uint16_t block_pending_epoch_ = 0;
  RateEntry table_;
  RateEntry block_entry_;
  uint32_t block_code_inc_ = 0;
  RateEntry pending_rates_;
  uint64_t rates_at_ = UINT64_MAX;
  size_t ol_next_ = 0;
  bool spacing_refused_ = false;

  // Accumulators
  int64_t tap_epoch_[kTaps] = {};
  EpochSums<Sum> tap_sums_[kTaps];
  EpochSums<Sum> finished_[kTaps][kEpochSlots];
  EpochInfo info_[kEpochSlots];

  // Measurement latch
  size_t span_ = 0;
  uint64_t span_end_ = UINT64_MAX;
  uint64_t next_latch_ = UINT64_MAX;
  uint64_t latch_count_ = 0;
  std::optional<PendingLatch> held_;
  uint64_t marked_post_ = UINT64_MAX;  // post sample of the last marked record
  std::vector<MeasRecord> meas_records_;

  uint64_t end_sample_ = 0;
  uint32_t rescales_ = 0;
  uint32_t carried_rescales_ = 0;
  uint32_t dead_boundaries_ = 0;
};

}  // namespace

namespace {

// Running sum of latch k in 2^-16 samples. A conversion replaces the copy taken at its own latch, so a copy at
// the latch of a restart is taken at the next advance.
unsigned __int128 latch_sum(const MeasConfig& meas, uint64_t k) {
  unsigned __int128 base = static_cast<unsigned __int128>(meas.first) << 16;
  uint64_t base_k = 0;
  unsigned __int128 period = static_cast<unsigned __int128>(meas.period_int) << 16 | (meas.period_frac & 0xFFFF);
  auto copy_k = [&meas](const MeasConfig::PeriodCopy& entry) {
    for (const MeasConfig::Restart& restart : meas.restarts)
      if (restart.k == entry.k) return entry.k + 1;
    return entry.k;
  };
  size_t restart = 0;
  size_t copy = 0;
  for (;;) {
    const uint64_t at = copy < meas.copies.size() ? copy_k(meas.copies[copy]) : UINT64_MAX;
    const bool copy_next = at <= k && (restart == meas.restarts.size() || at <= meas.restarts[restart].k);
    const bool restart_next = !copy_next && restart < meas.restarts.size() && meas.restarts[restart].k <= k;
    if (copy_next) {
      const MeasConfig::PeriodCopy& entry = meas.copies[copy++];
      base += period * (at - base_k);
      base_k = at;
      period = static_cast<unsigned __int128>(entry.period_int) << 16 | (entry.period_frac & 0xFFFF);
    } else if (restart_next) {
      const MeasConfig::Restart& entry = meas.restarts[restart++];
      base = static_cast<unsigned __int128>(entry.sum_int) << 16 | (entry.sum_frac & 0xFFFF);
      base_k = entry.k;
      period = static_cast<unsigned __int128>(entry.period_int) << 16 | (entry.period_frac & 0xFFFF);
    } else {
      break;
    }
  }
  return base + period * (k - base_k);
}

}  // namespace

uint64_t latch_sample(const MeasConfig& meas, uint64_t k) { return static_cast<uint64_t>(latch_sum(meas, k) >> 16); }

MeasConfig convert_latches(const MeasConfig& meas, const std::vector<RateSwitch>& switches) {
  MeasConfig result = meas;
  if (!meas.enable) return result;
  for (const RateSwitch& change : switches) {
    const unsigned __int128 start = static_cast<unsigned __int128>(change.block * kSamplesPerBlock) << 16;
    uint64_t k = 0;
    while (latch_sum(result, k) < start) ++k;
    const unsigned __int128 offset = latch_sum(result, k) - start;
    const __int128 moved = static_cast<__int128>(start + ((offset * change.ratio) >> 24)) -
                           (static_cast<__int128>(change.dead) << 8);
    const unsigned __int128 sum = moved < static_cast<__int128>(start) ? start : static_cast<unsigned __int128>(moved);

    MeasConfig::Restart restart;
    restart.k = k;
    restart.sum_int = static_cast<uint64_t>(sum >> 16);
    restart.sum_frac = static_cast<uint32_t>(sum & 0xFFFF);
    restart.period_int = change.period_int;
    restart.period_frac = change.period_frac;
    while (!result.restarts.empty() && result.restarts.back().k >= k) result.restarts.pop_back();
    result.restarts.push_back(restart);
  }
  return result;
}

ChannelResult run_channel(const Scenario& scenario, int run, const SampleStore& store, uint32_t generation,
                          const std::function<void(const SampleTrace&)>& trace) {
  const ChannelRun& channel_run = scenario.runs.at(run);
  ChannelResult result;
  result.run = run;
  result.channel = channel_run.channel;
  result.generation = generation;

  Engine<FixedReplica> engine(scenario, run, store, generation);
  if (!engine.legal_start() || channel_run.stream_break_at_start) {
    result.refused = true;
    return result;
  }

  auto on_epoch = [&](const PostedEpoch<int64_t>& posted) {
    EpochRecord record;
    record.channel = static_cast<uint32_t>(channel_run.channel);
    record.generation = generation;
    record.cfg_changed = posted.info.cfg_changed;
    record.latch_marker = posted.info.marker;
    record.epoch = static_cast<uint16_t>(posted.epoch);
    record.early_i = wrap_sum(posted.sums[0].i);
    record.early_q = wrap_sum(posted.sums[0].q);
    record.prompt_i = wrap_sum(posted.sums[1].i);
    record.prompt_q = wrap_sum(posted.sums[1].q);
    record.late_i = wrap_sum(posted.sums[2].i);
    record.late_q = wrap_sum(posted.sums[2].q);
    record.track = posted.info.track.encode();
    record.post_sample = posted.sample;
    record.boundary_sample = posted.info.sample;

    // Acknowledgement by the loop engine
    if (engine.open_loop()) {
      engine.land_open_loop(posted.epoch);
    } else if (scenario.loop) {
      scenario.loop(channel_run, &record, engine.table());
    }
    record.rates = *engine.table();
    engine.complete_latches(posted.epoch, posted.sample, record.loop);
    result.records.push_back(record);
  };

  engine.run(on_epoch, trace);
  result.end_sample = engine.end_sample();
  result.sleep_blocks = engine.sleep_blocks();
  result.spacing_refused = engine.spacing_refused();
  result.meas_records = engine.meas_records();
  result.unwritten_latches = engine.unwritten_latches();
  result.rescales = engine.rescales();
  result.carried_rescales = engine.carried_rescales();
  result.dead_boundaries = engine.dead_boundaries();
  return result;
}

DoubleResult run_channel_double(const Scenario& scenario, int run, const SampleStore& store,
                                const std::function<void(const SampleTrace&)>& trace) {
  DoubleResult result;
  const ChannelRun& channel_run = scenario.runs.at(run);
  Engine<ExactReplica> engine(scenario, run, store, 0);
  if (!engine.legal_start() || channel_run.stream_break_at_start) return result;

  auto on_epoch = [&](const PostedEpoch<double>& posted) {
    DoubleEpoch epoch;
    epoch.channel = static_cast<uint32_t>(channel_run.channel);
    epoch.epoch = static_cast<uint32_t>(posted.epoch);
    epoch.early_i = posted.sums[0].i;
    epoch.early_q = posted.sums[0].q;
    epoch.prompt_i = posted.sums[1].i;
    epoch.prompt_q = posted.sums[1].q;
    epoch.late_i = posted.sums[2].i;
    epoch.late_q = posted.sums[2].q;
    epoch.track = posted.info.track.encode();
    epoch.cfg_changed = posted.info.cfg_changed;
    epoch.post_sample = posted.sample;
    if (engine.open_loop()) {
      engine.land_open_loop(posted.epoch);
    } else if (scenario.loop_double) {
      scenario.loop_double(channel_run, &epoch, engine.table());
    }
    epoch.rates = *engine.table();
    result.epochs.push_back(epoch);
  };
  engine.run(on_epoch, trace);
  return result;
}

namespace {

// A latch advances only while its span lasts, and a clear stops it. One that has advanced completes once its
// records are written, unless a later load abandons it first. Records taken in another span never count.
std::vector<LatchCompletion> latch_completions(const Scenario& scenario, const std::vector<ChannelResult>& channels,
                                               uint64_t end_index) {
  std::vector<LatchCompletion> completions;
  const size_t spans = scenario.meas_writes.size() + 1;
  for (size_t span = 0; span < spans; ++span) {
    const MeasConfig& meas = meas_span(scenario, span);
    if (!meas.enable) continue;
    const uint64_t stop = span + 1 < spans ? scenario.meas_writes[span].index : end_index;
    uint64_t abandon = end_index;
    for (size_t later = span + 1; later < spans; ++later) {
      if (scenario.meas_writes[later - 1].meas.enable) {
        abandon = scenario.meas_writes[later - 1].index;
        break;
      }
    }

    for (uint64_t k = 0;; ++k) {
      LatchCompletion completion;
      completion.meas_span = span;
      completion.seq = static_cast<uint16_t>(k);
      completion.sample = latch_sample(meas, k);
      completion.index = completion.sample + kLatchAdvanceSamples;
      if (span > 0) completion.index = std::max(completion.index, scenario.meas_writes[span - 1].index);
      if (completion.index > stop) break;
      bool written = true;
      for (const ChannelResult& channel : channels) {
        for (const MeasRecord& record : channel.unwritten_latches)
          if (record.meas_span == span && record.latch_seq == completion.seq) written = false;
        for (const MeasRecord& record : channel.meas_records) {
          if (record.meas_span != span || record.latch_seq != completion.seq) continue;
          ++completion.records;
          const uint64_t readable = (record.post_sample / kSamplesPerBlock + 1) * kSamplesPerBlock;
          completion.index = std::max(completion.index, readable);
        }
      }
      if (written && completion.index <= abandon) completions.push_back(completion);
    }
  }
  std::stable_sort(completions.begin(), completions.end(),
                   [](const LatchCompletion& a, const LatchCompletion& b) { return a.index < b.index; });
  return completions;
}

}  // namespace

Result run(const Scenario& input, const FrontEnd& front_end) {
  // A FIFO clear raises a stream break, which stops every channel started before it. We take the lane to
  // finish every readable block before the writer completes the next one, so only a start can be overrun.
  // Overruns from lane load depend on scheduling and are not modeled.
  Scenario scenario = input;
  scenario.meas = convert_latches(input.meas, input.switches);
  for (MeasWrite& write : scenario.meas_writes) write.meas = convert_latches(write.meas, input.switches);
  const std::vector<uint64_t> clears = front_end.clear_words();
  std::vector<uint32_t> causes(scenario.runs.size(), kCauseNone);
  for (size_t index = 0; index < scenario.runs.size(); ++index) {
    ChannelRun& channel_run = scenario.runs[index];
    uint32_t& cause = causes[index];
    if (channel_run.stop_block != UINT64_MAX || channel_run.stopped_anywhere) cause = kCauseHost;
    if (channel_run.start_index == kNoIndex) {
      for (uint64_t word : clears) {
        const uint64_t block = word / kWordsPerBlock;
        if (block > channel_run.start_block && block < channel_run.stop_block) {
          channel_run.stop_block = block;
          cause = kCauseStreamBreak;
        }
      }
      continue;
    }

    // Overrun at the start, judged on the first block read, which is W for a start block inside an off interval
    const size_t before = std::min(channel_run.clears_before_start, clears.size());
    const uint64_t stream_block = before ? clears[before - 1] / kWordsPerBlock : 0;
    const uint64_t writer_block = channel_run.start_index / kSamplesPerBlock;
    const uint64_t first_read = first_read_block(scenario.sleeps, channel_run.start_block);
    if (channel_run.start_block < stream_block || first_read + kOverrunAge <= writer_block) {
      channel_run.stop_block = channel_run.start_block;
      cause = kCauseOverrun;
      continue;
    }

    // Later clears stop the channel even before its first block
    for (size_t clear = before; clear < clears.size(); ++clear) {
      const uint64_t block = std::max(clears[clear] / kWordsPerBlock, channel_run.start_block);
      if (block < channel_run.stop_block) {
        channel_run.stop_block = block;
        cause = kCauseStreamBreak;
      }
    }
  }

  Result result;
  result.words = front_end.words();
  result.agc = front_end.agc_windows();
  const SampleStore store(result.words);

  for (size_t span = 0; span <= scenario.meas_writes.size(); ++span) {
    const MeasConfig& meas = meas_span(scenario, span);
    const uint64_t begin = meas_span_start(scenario, span);
    const uint64_t end = std::min(meas_span_start(scenario, span + 1), store.end_sample());
    for (uint64_t k = 0; meas.enable; ++k) {
      const uint64_t sample = latch_sample(meas, k);
      if (sample >= end) break;
      if (sample >= begin) result.latches.push_back(sample);
    }
  }

  // Generations and refusals in host order
  std::vector<uint32_t> generation(kChannels, 0);
  std::vector<bool> busy(kChannels, false);
  for (size_t index = 0; index < scenario.runs.size(); ++index) {
    const ChannelRun& channel_run = scenario.runs[index];
    const int channel = channel_run.channel & (kChannels - 1);
    ChannelResult channel_result;
    if (busy[channel]) {
      channel_result.run = static_cast<int>(index);
      channel_result.channel = channel;
      channel_result.refused = true;
      channel_result.generation = generation[channel];
    } else {
      channel_result = run_channel(scenario, static_cast<int>(index), store, (generation[channel] + 1) & 3);
      if (channel_result.refused) {
        channel_result.generation = generation[channel];
      } else {
        generation[channel] = channel_result.generation;
        channel_result.cause = causes[index];
        busy[channel] = channel_result.cause == kCauseNone;
      }
    }
    result.channels.push_back(channel_result);
  }
  result.completions = latch_completions(scenario, result.channels, store.end_sample());
  return result;
}

Result run(const Scenario& scenario, const std::vector<PinSample>& samples) {
  FrontEnd front_end(scenario.global);
  front_end.push(samples.data(), samples.size());
  return run(scenario, front_end);
}

std::vector<RecordImage> Result::epoch_images(int run) const {
  std::vector<RecordImage> images;
  for (const EpochRecord& record : channels.at(run).records) images.push_back(encode_epoch_record(record));
  return images;
}

std::vector<RecordImage> Result::meas_images(int run) const {
  std::vector<RecordImage> images;
  for (const MeasRecord& record : channels.at(run).meas_records) images.push_back(encode_meas_record(record));
  return images;
}

}  // namespace model
}  // namespace msl
