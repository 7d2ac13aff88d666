// Data extraction, one record at a time in the order of the navigation chapter
#include "msl_data.h"

#include <algorithm>
#include <cstdio>

namespace msl {
namespace model {

namespace {

constexpr uint32_t kPreambleNormal = 0x8B;
constexpr uint32_t kPreambleInverted = 0x74;
constexpr uint32_t kTowMask = (1u << 17) - 1;
constexpr uint32_t kBinLimit = 255;
constexpr uint32_t kRunLimit = 63;
constexpr uint32_t kGapLimit = 6000;
constexpr uint32_t kModeFll = 1;

uint64_t place(uint64_t value, int high, int low) {
  const int width = high - low + 1;
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (value & mask) << low;
}

uint64_t bits(uint64_t value, int high, int low) {
  const int width = high - low + 1;
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (value >> low) & mask;
}

void put_beat(RecordImage* image, int beat, uint64_t value) {
  for (int byte = 0; byte < 8; ++byte) (*image)[beat * 8 + byte] = static_cast<uint8_t>(value >> (8 * byte));
}

uint64_t beat6(const DataStatus& status) {
  return place(status.bit_count, 15, 0) | place(status.bit_epoch, 20, 16) | place(status.bit_sync, 24, 24) |
         place(status.frame_sync, 25, 25) | place(status.inverted, 26, 26);
}

uint32_t preamble(bool polarity) { return polarity ? kPreambleInverted : kPreambleNormal; }

// Data bits d1 to d24 in each parity equation, and whether it starts from D29* (else D30*)
constexpr int kParityTerms[6][15] = {
    {1, 2, 3, 5, 6, 10, 11, 12, 13, 14, 17, 18, 20, 23, 0},
    {2, 3, 4, 6, 7, 11, 12, 13, 14, 15, 18, 19, 21, 24, 0},
    {1, 3, 4, 5, 7, 8, 12, 13, 14, 15, 16, 19, 20, 22, 0},
    {2, 4, 5, 6, 8, 9, 13, 14, 15, 16, 17, 20, 21, 23, 0},
    {1, 3, 5, 6, 7, 9, 10, 14, 15, 16, 17, 18, 21, 22, 24},
    {3, 5, 6, 8, 9, 10, 11, 13, 15, 19, 22, 23, 24, 0, 0},
};
constexpr bool kFromD29[6] = {true, false, true, false, false, true};

uint64_t low_mask(uint32_t count) { return count >= 64 ? ~0ull : ((1ull << count) - 1); }

}  // namespace

// Parity of a word: D_i = r[30 - i], D29* = r[31], D30* = r[30], and d_i = D_i ^ D30*
bool word_parity(uint32_t shift) {
  auto raw = [shift](int i) { return (shift >> (30 - i)) & 1; };
  const uint32_t d29_star = (shift >> 31) & 1;
  const uint32_t d30_star = (shift >> 30) & 1;
  for (int bit = 0; bit < 6; ++bit) {
    uint32_t value = kFromD29[bit] ? d29_star : d30_star;
    for (int term : kParityTerms[bit]) {
      if (term) value ^= raw(term) ^ d30_star;
    }
    if (value != raw(25 + bit)) return false;
  }
  return true;
}

// Registers

DataConfig DataConfig::decode(uint32_t ctrl, uint32_t bit_sync) {
  DataConfig config;
  config.enable = bits(ctrl, 0, 0);
  config.mon_channel = static_cast<uint32_t>(bits(ctrl, 13, 8));
  config.count = static_cast<uint32_t>(bits(bit_sync, 7, 0));
  config.margin = static_cast<uint32_t>(bits(bit_sync, 15, 8));
  return config;
}

uint32_t DataConfig::ctrl() const { return static_cast<uint32_t>(place(enable, 0, 0) | place(mon_channel, 13, 8)); }

uint32_t DataConfig::bit_sync() const { return static_cast<uint32_t>(place(count, 7, 0) | place(margin, 15, 8)); }

bool DataStatus::operator==(const DataStatus& other) const {
  return bit_sync == other.bit_sync && frame_sync == other.frame_sync && inverted == other.inverted &&
         bit_count == other.bit_count && bit_epoch == other.bit_epoch && tow == other.tow;
}

uint32_t BitMonitor::encode() const {
  return static_cast<uint32_t>(place(magnitude, 23, 0) | place(raw_bit, 24, 24) | place(valid, 31, 31));
}

// TOW arithmetic

uint32_t tow_of(uint32_t shift) {
  const uint32_t count = shift & kTowMask;
  return (shift >> 17) & 1 ? count ^ kTowMask : count;
}

uint32_t next_tow(uint32_t tow) { return tow == kTowLimit ? 0 : tow + 1; }

// The edge is only meaningful with bit sync, so it reads 0 before
uint32_t ch_data_value(const DataStatus& status, uint16_t epoch) {
  uint32_t edge = 0;
  if (status.bit_sync) edge = (epoch % kBitEpochs + kBitEpochs - status.bit_epoch) % kBitEpochs;
  return static_cast<uint32_t>(place(status.bit_sync, 0, 0) | place(edge, 5, 1) | place(status.frame_sync, 6, 6) |
                               place(status.inverted, 7, 7));
}

// One record

void DataChannel::fresh(const EpochRecord& record) {
  live_ = true;
  generation_ = record.generation;
  epoch_ = record.epoch;
  position_ = record.epoch % kBitEpochs;
  sign_ = record.prompt_i < 0;
  lock_ = record.loop.lock;
  bit_sync_ = false;
  std::fill(std::begin(bins_), std::end(bins_), 0);
  sum_ = 0;
  run_ = 0;
  shift_ = 0;
  frame_ = kSearch;
  polarity_ = false;
  k_ = 0;
  tow_ = 0;
  stored_tow_ = 0;
  buffer_ = 0;
  buffer_count_ = 0;
  buffer_epoch_ = 0;
  status_ = DataStatus();
  ch_data_ = 0;
}

DataStatus DataChannel::current_status() const {
  DataStatus status;
  status.bit_sync = bit_sync_;
  status.frame_sync = frame_ == kSynced;
  status.inverted = status.frame_sync && polarity_;
  status.bit_count = status.frame_sync ? k_ : 0;
  status.bit_epoch = bit_sync_ ? position_ : 0;
  status.tow = status.frame_sync ? tow_ : 0;
  return status;
}

DataStep DataChannel::push(const EpochRecord& record) {
  DataStep step;
  if (!config_.enable) {
    step.ch_data = ch_data();
    return step;
  }

  // Fresh state: first record, idle or restarted channel, loss of lock
  const bool lock_lost = live_ && lock_ && !record.loop.lock;
  if (!live_ || record.generation != generation_ || lock_lost) {
    step.frame_loss_event = live_ && record.generation == generation_ && frame_ == kSynced;
    fresh(record);
    step.fresh = true;
    step.status = status_;
    step.ch_data = ch_data_;
    return step;
  }

  const DataStatus before = status_;
  const uint32_t distance = static_cast<uint16_t>(record.epoch - epoch_);
  const uint32_t reach = position_ + distance;
  uint32_t position = reach % kBitEpochs;
  const uint32_t edges = reach / kBitEpochs;
  const bool negative = record.prompt_i < 0;

  if (!bit_sync_) {
    // Histogram of sign changes
    if (distance == 1 && record.loop.mode != kModeFll && negative != sign_) {
      uint32_t& bin = bins_[position];
      bin = std::min(bin + 1, kBinLimit);
      bool declared = bin >= config_.count;
      for (int other = 0; other < kBitEpochs; ++other) {
        if (other != static_cast<int>(position) && bin < bins_[other] + config_.margin) declared = false;
      }
      if (declared) {
        bit_sync_ = true;
        position = 0;
        sum_ = record.prompt_i;
        run_ = 0;
        shift_ = 0;
        frame_ = kSearch;
        k_ = 0;
        tow_ = 0;
        buffer_ = 0;
        buffer_count_ = 0;
        step.report_valid = true;
        step.report.channel = record.channel;
        step.report.generation = record.generation;
        step.report.epoch = record.epoch;
        step.report.edge_pos = record.epoch % kBitEpochs;
      }
    }
    position_ = position;
  } else {
    // Bit sum and run of contiguous bits
    const bool run_reset = reach >= kBitEpochs && !(position_ == kBitEpochs - 1 && distance <= kBitEpochs);
    sum_ = reach >= kBitEpochs ? record.prompt_i : sum_ + record.prompt_i;
    if (run_reset) run_ = 0;

    // Frame state moved by the bit edges crossed
    if (frame_ == kSynced) {
      if (distance >= kGapLimit) {
        frame_ = kSearch;
        step.frame_loss_event = true;
      } else {
        k_ += edges;
        if (k_ >= kSubframeBits) {
          k_ -= kSubframeBits;
          tow_ = next_tow(tow_);
        }
      }
    } else if (frame_ == kCandidate) {
      if (run_reset) {
        frame_ = kSearch;
      } else {
        k_ += edges;
      }
    }
    position_ = position;
    if (position_ == kBitEpochs - 1) complete_bit(record, &step);
  }

  epoch_ = record.epoch;
  sign_ = negative;
  lock_ = record.loop.lock;
  status_ = current_status();
  ch_data_ = ch_data_value(status_, record.epoch);
  step.status = status_;
  step.ch_data = ch_data_;
  step.frame = frame_;
  step.run = run_;

  // A buffer write at a complete bit follows a change of frame sync or polarity
  if (step.bit_complete && !step.nav_valid && buffer_count_ > 0 &&
      (status_.frame_sync != before.frame_sync || status_.inverted != before.inverted)) {
    write_buffer(record, &step);
  }
  return step;
}

void DataChannel::complete_bit(const EpochRecord& record, DataStep* step) {
  const bool raw = sum_ < 0;
  run_ = std::min(run_ + 1, kRunLimit);
  shift_ = (shift_ << 1) | (raw ? 1u : 0u);
  step->bit_complete = true;
  step->bit.valid = true;
  step->bit.raw_bit = raw;
  step->bit.magnitude = static_cast<uint32_t>(raw ? -sum_ : sum_);

  // Checks of an open candidate or of frame sync, then the search
  if (frame_ == kCandidate) {
    if (!check_candidate()) frame_ = kSearch;
    if (frame_ == kSynced) step->frame_sync_event = true;
  } else if (frame_ == kSynced) {
    if (!check_synced()) {
      frame_ = kSearch;
      step->frame_loss_event = true;
    }
  }
  if (frame_ == kSearch) search();

  // Buffer rule 1: a bit after a gap sends what came before
  const uint16_t first_epoch = static_cast<uint16_t>(record.epoch - (kBitEpochs - 1));
  if (buffer_count_ > 0 && run_ == 1) {
    // Flags are those after this record, which are only final once the frame state has settled
    status_ = current_status();
    write_buffer(record, step);
    buffer_ = raw ? 1 : 0;
    buffer_count_ = 1;
    buffer_epoch_ = first_epoch;
    return;
  }

  // Rule 2: append, and send a full buffer
  if (buffer_count_ == 0) buffer_epoch_ = first_epoch;
  buffer_ |= static_cast<uint64_t>(raw ? 1 : 0) << buffer_count_;
  ++buffer_count_;
  if (buffer_count_ == kNavBufferBits) {
    status_ = current_status();
    write_buffer(record, step);
  }
}

bool DataChannel::check_candidate() {
  if ((k_ == 29 || k_ == 59) && run_ >= 32) return word_parity(shift_);
  if (k_ == 46) {
    stored_tow_ = tow_of(shift_);
    if (stored_tow_ > kTowLimit) return false;
  } else if (k_ == 307) {
    if ((shift_ & 0xFF) != preamble(polarity_)) return false;
  } else if (k_ == 346) {
    const uint32_t tow = tow_of(shift_);
    if (tow != next_tow(stored_tow_)) return false;
    frame_ = kSynced;
    k_ = 46;
    tow_ = tow;
  }
  return true;
}

bool DataChannel::check_synced() {
  if (k_ == 7 && run_ >= 8 && (shift_ & 0xFF) != preamble(polarity_)) return false;
  if (k_ == 46 && run_ >= 18 && tow_of(shift_) != tow_) return false;
  return true;
}

void DataChannel::search() {
  if (run_ < 8) return;
  const uint32_t last = shift_ & 0xFF;
  if (last != kPreambleNormal && last != kPreambleInverted) return;
  frame_ = kCandidate;
  polarity_ = last == kPreambleInverted;
  k_ = 7;
}

void DataChannel::write_buffer(const EpochRecord& record, DataStep* step) {
  NavRecord& nav = step->nav;
  nav.channel = record.channel;
  nav.generation = record.generation;
  nav.bit_sync = status_.bit_sync;
  nav.frame_sync = status_.frame_sync;
  nav.inverted = status_.inverted;
  nav.count = buffer_count_;
  nav.first_epoch = buffer_epoch_;
  nav.bits = (buffer_ ^ (status_.inverted ? ~0ull : 0ull)) & low_mask(buffer_count_);
  nav.tow = status_.frame_sync ? status_.tow : 0;
  nav.post_sample = record.post_sample;
  step->nav_valid = true;
  buffer_ = 0;
  buffer_count_ = 0;
}

// A channel run

DataRun run_data(const DataConfig& config, const ChannelResult& channel) {
  DataRun run;
  DataChannel state(config);
  for (size_t index = 0; index < channel.records.size(); ++index) {
    DataStep step = state.push(channel.records[index]);
    if (step.nav_valid) {
      step.nav.record_index = index;
      run.nav.push_back(step.nav);
    }
    if (step.report_valid) run.reports.push_back(step.report);
    run.frame_sync_events += step.frame_sync_event;
    run.frame_loss_events += step.frame_loss_event;
    run.steps.push_back(step);
  }
  return run;
}

// Records

RecordImage encode_meas_record(const MeasRecord& record, const DataStatus& status) {
  RecordImage image = encode_meas_record(record);
  put_beat(&image, 6, beat6(status));
  put_beat(&image, 7, place(status.tow, 16, 0));
  return image;
}

RecordImage encode_nav_record(const NavRecord& record) {
  RecordImage image{};
  put_beat(&image, 0,
           place(kNavRecordType, 7, 0) | place(record.channel, 13, 8) | place(record.generation, 17, 16) |
               place(record.bit_sync, 18, 18) | place(record.frame_sync, 19, 19) | place(record.inverted, 20, 20) |
               place(record.count, 30, 24) | place(record.first_epoch, 47, 32));
  put_beat(&image, 1, record.bits);
  put_beat(&image, 2, place(record.tow, 16, 0));
  return image;
}

bool decode_nav_record(const RecordImage& image, NavRecord* record) {
  const uint64_t beat0 = record_beat(image, 0);
  if (bits(beat0, 7, 0) != kNavRecordType) return false;
  const uint64_t used0 = place(~0ull, 13, 0) | place(~0ull, 20, 16) | place(~0ull, 30, 24) | place(~0ull, 47, 32);
  if ((beat0 & ~used0) != 0 || (record_beat(image, 2) >> 17) != 0) return false;
  for (int beat = 3; beat < kRecordBeats; ++beat) {
    if (record_beat(image, beat) != 0) return false;
  }
  NavRecord out;
  out.channel = static_cast<uint32_t>(bits(beat0, 13, 8));
  out.generation = static_cast<uint32_t>(bits(beat0, 17, 16));
  out.bit_sync = bits(beat0, 18, 18);
  out.frame_sync = bits(beat0, 19, 19);
  out.inverted = bits(beat0, 20, 20);
  out.count = static_cast<uint32_t>(bits(beat0, 30, 24));
  out.first_epoch = static_cast<uint16_t>(bits(beat0, 47, 32));
  out.bits = record_beat(image, 1);
  out.tow = static_cast<uint32_t>(bits(record_beat(image, 2), 16, 0));
  if (out.count < 1 || out.count > kNavBufferBits || (out.bits & ~low_mask(out.count)) != 0) return false;
  *record = out;
  return true;
}

DataStatus decode_data_status(const RecordImage& image) {
  const uint64_t word = record_beat(image, 6);
  DataStatus status;
  status.bit_count = static_cast<uint32_t>(bits(word, 15, 0));
  status.bit_epoch = static_cast<uint32_t>(bits(word, 20, 16));
  status.bit_sync = bits(word, 24, 24);
  status.frame_sync = bits(word, 25, 25);
  status.inverted = bits(word, 26, 26);
  status.tow = static_cast<uint32_t>(bits(record_beat(image, 7), 16, 0));
  return status;
}

std::string describe(const NavRecord& record) {
  char text[256];
  std::snprintf(text, sizeof(text), "nav ch %u gen %u bs %d fs %d inv %d count %u first %u bits 0x%016llx tow %u",
                record.channel, record.generation, record.bit_sync, record.frame_sync, record.inverted, record.count,
                record.first_epoch, static_cast<unsigned long long>(record.bits), record.tow);
  return text;
}

std::string describe(const DataStatus& status) {
  char text[128];
  std::snprintf(text, sizeof(text), "bs %d fs %d inv %d k %u j %u tow %u", status.bit_sync, status.frame_sync,
                status.inverted, status.bit_count, status.bit_epoch, status.tow);
  return text;
}

}  // namespace model
}  // namespace msl
