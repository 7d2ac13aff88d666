// Front-end port and ring: formatting, pulse blanking, packing and AGC counts
#include <algorithm>

#include "msl_model.h"

namespace msl {
namespace model {

namespace {

constexpr uint8_t kISign = 0x8;
constexpr uint8_t kIMag = 0x4;
constexpr uint8_t kQSign = 0x2;
constexpr uint8_t kQMag = 0x1;

uint64_t round_up_to_block(uint64_t sample) {
  return (sample + kSamplesPerBlock - 1) / kSamplesPerBlock * kSamplesPerBlock;
}

int magnitude_bits(uint8_t slot) { return ((slot & kIMag) ? 1 : 0) + ((slot & kQMag) ? 1 : 0); }

}  // namespace

FrontEnd::FrontEnd(const GlobalConfig& config)
    : config_(config), fe_cfg_(FeCfg::decode(config.fe_cfg)), fe_blank_(FeBlank::decode(config.fe_blank)) {}

uint8_t FrontEnd::format_slot(uint8_t pins, uint64_t sample_index) const {
  const uint32_t format = fe_cfg_.format == 3 ? kFormatComplex2 : fe_cfg_.format;
  uint8_t slot = pins & 0xF;

  if (format == kFormatReal1) slot &= static_cast<uint8_t>(~kIMag);
  if (format != kFormatComplex2) slot &= static_cast<uint8_t>(kISign | kIMag);

  if (format == kFormatComplex2 && fe_cfg_.iq_swap) slot = static_cast<uint8_t>(((slot << 2) | (slot >> 2)) & 0xF);

  if (fe_cfg_.spectral_inv) {
    if (format == kFormatComplex2) {
      slot ^= kQSign;
    } else if ((sample_index - segment_start_) & 1) {
      slot ^= kISign;
    }
  }
  return slot;
}

void FrontEnd::push(const PinSample* samples, size_t count) {
  const bool detector_on = fe_cfg_.blank_det && fe_blank_.threshold != 0;
  const uint32_t window = fe_blank_.window + 1;

  for (size_t n = 0; n < count; ++n) {
    const uint64_t position = slots_.size();
    const uint8_t slot = format_slot(samples[n].data, segment_start_ + position);
    slots_.push_back(slot);

    // Pair bookkeeping on its first sample
    if ((position & 1) == 0) {
      pin_blank_.push_back(0);
      det_blank_.push_back(0);
      mag_count_.push_back(0);
    }
    const uint64_t pair = position / 2;
    if (fe_cfg_.blank_pin && samples[n].blank) pin_blank_[pair] = 1;
    mag_count_[pair] = static_cast<uint8_t>(mag_count_[pair] + magnitude_bits(slot));

    // Detector on the completed pair
    if ((position & 1) == 1 && detector_on) {
      const uint64_t first = pair + 1 >= window ? pair + 1 - window : 0;
      uint32_t total = 0;
      for (uint64_t p = first; p <= pair; ++p) total += mag_count_[p];
      if (total >= fe_blank_.threshold) {
        for (uint64_t p = first; p <= pair; ++p) det_blank_[p] = 1;
      }
    }
  }
  emit_ready(false);
}

void FrontEnd::emit_ready(bool final) {
  const uint64_t pairs_complete = slots_.size() / 2;
  while (true) {
    const uint64_t word = emitted_;
    const uint64_t needed_pairs = (word + 1) * kPairsPerWord + (final ? 0 : kBlankDelayPairs);
    const bool word_complete = slots_.size() >= (word + 1) * kSamplesPerWord;
    if (!word_complete || pairs_complete < needed_pairs) break;
    emit_word(word);
    ++emitted_;
  }
}

void FrontEnd::emit_word(uint64_t word) {
  RingWord out;
  out.index = segment_start_ / kSamplesPerWord + word;
  for (int sample = 0; sample < kSamplesPerWord; ++sample) {
    out.slots |= static_cast<uint64_t>(slots_[word * kSamplesPerWord + sample]) << (4 * sample);
  }
  for (int pair = 0; pair < kPairsPerWord; ++pair) {
    const uint64_t p = word * kPairsPerWord + pair;
    if (pin_blank_[p] || det_blank_[p]) out.blank |= static_cast<uint8_t>(1u << pair);
  }
  words_.push_back(out);

  // AGC window counts
  if (config_.agc_window == 0 || out.index < config_.agc_start_word) return;
  for (int sample = 0; sample < kSamplesPerWord; ++sample) {
    if (out.blanked(sample)) {
      ++agc_running_.blanked;
      continue;
    }
    const uint8_t slot = out.slot(sample);
    agc_running_.i_mag += (slot & kIMag) ? 1 : 0;
    agc_running_.q_mag += (slot & kQMag) ? 1 : 0;
    agc_running_.i_neg += (slot & kISign) ? 1 : 0;
    agc_running_.q_neg += (slot & kQSign) ? 1 : 0;
  }
  if (++agc_count_ == (config_.agc_window & 0xFFFF)) {
    agc_running_.seq = static_cast<uint32_t>(agc_.size() + 1);
    agc_running_.last_word = out.index;
    agc_.push_back(agc_running_);
    agc_running_ = AgcWindow();
    agc_count_ = 0;
  }
}

void FrontEnd::clear() {
  segment_start_ = round_up_to_block(segment_start_ + emitted_ * kSamplesPerWord);
  slots_.clear();
  pin_blank_.clear();
  det_blank_.clear();
  mag_count_.clear();
  emitted_ = 0;
  clear_words_.push_back(segment_start_ / kSamplesPerWord);
}

void FrontEnd::flush() { emit_ready(true); }

uint64_t FrontEnd::next_sample_index() const { return segment_start_ + emitted_ * kSamplesPerWord; }

// Sample store

SampleStore::SampleStore(const std::vector<RingWord>& words) {
  if (words.empty()) return;
  const uint64_t first_word = words.front().index;
  const uint64_t last_word = words.back().index;
  begin_ = first_word * kSamplesPerWord;
  end_ = (last_word + 1) * kSamplesPerWord;
  const size_t count = static_cast<size_t>(last_word - first_word + 1);
  slots_.assign(count, 0);
  blanks_.assign(count, 0);
  present_.assign(count, 0);
  for (const RingWord& word : words) {
    const size_t at = static_cast<size_t>(word.index - first_word);
    slots_[at] = word.slots;
    blanks_[at] = word.blank;
    present_[at] = 1;
  }
}

bool SampleStore::has(uint64_t sample) const {
  if (sample < begin_ || sample >= end_) return false;
  return present_[(sample - begin_) / kSamplesPerWord];
}

uint8_t SampleStore::slot(uint64_t sample) const {
  const uint64_t offset = sample - begin_;
  return (slots_[offset / kSamplesPerWord] >> (4 * (offset % kSamplesPerWord))) & 0xF;
}

bool SampleStore::blanked(uint64_t sample) const {
  const uint64_t offset = sample - begin_;
  return (blanks_[offset / kSamplesPerWord] >> ((offset % kSamplesPerWord) / 2)) & 1;
}

bool SampleStore::gap_between(uint64_t first_sample, uint64_t last_sample) const {
  if (first_sample < begin_ || last_sample >= end_) return true;
  const uint64_t first_word = (first_sample - begin_) / kSamplesPerWord;
  const uint64_t last_word = (last_sample - begin_) / kSamplesPerWord;
  for (uint64_t word = first_word; word <= last_word; ++word) {
    if (!present_[word]) return true;
  }
  return false;
}

}  // namespace model
}  // namespace msl
