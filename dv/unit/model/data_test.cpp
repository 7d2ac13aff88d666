// Self-tests of the data-extraction model against the synthesizer's navigation data
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "msl_data.h"
#include "msl_synth.h"

using namespace msl;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

constexpr uint32_t kFirstTow = 4000;
constexpr int kEpochsPerSubframe = 6000;

// Prompt I sums of one channel made straight from the navigation bits
struct Stream {
  uint64_t data_seed = 5;
  uint64_t first_epoch = 0;  // epoch since the start of subframe 0 that record 0 holds
  uint16_t first_number = 0; // epoch number of record 0
  size_t count = 0;
  double amplitude = 3000;
  double noise = 500;
  uint64_t seed = 1;
  bool inverted = false;
  uint64_t flip_at = UINT64_MAX;            // records from this index on have the other polarity
  std::vector<std::pair<size_t, size_t>> gaps;  // record indices [first, last) that never arrive
  uint32_t generation = 1;
  uint32_t mode = 0;
  bool lock = false;
  std::map<uint64_t, int> forced;  // data bits that replace the synthesizer's
};

// What record m of a stream holds
struct Truth {
  uint64_t epoch = 0;
  uint32_t j = 0;
  uint32_t k = 0;
  uint32_t tow = 0;
  int bit = 0;
  bool inverted = false;
};

Truth truth_of(const Stream& stream, synth::NavData& nav, size_t index) {
  Truth truth;
  truth.epoch = stream.first_epoch + index;
  const uint64_t bit = truth.epoch / model::kBitEpochs;
  truth.j = static_cast<uint32_t>(truth.epoch % model::kBitEpochs);
  truth.k = static_cast<uint32_t>(bit % model::kSubframeBits);
  truth.tow = kFirstTow + static_cast<uint32_t>(bit / model::kSubframeBits);
  const auto found = stream.forced.find(bit);
  truth.bit = found == stream.forced.end() ? nav.bit(bit) : found->second;
  truth.inverted = stream.inverted != (index >= stream.flip_at);
  return truth;
}

struct Fed {
  std::vector<model::EpochRecord> records;
  std::vector<size_t> index;  // stream index of each record
};

Fed feed(const Stream& stream) {
  synth::NavData nav(kFirstTow, stream.data_seed);
  synth::Random random(stream.seed);
  Fed fed;
  for (size_t index = 0; index < stream.count; ++index) {
    bool skipped = false;
    for (const auto& gap : stream.gaps) skipped |= index >= gap.first && index < gap.second;
    const double noise = random.gaussian() * stream.noise;
    if (skipped) continue;
    const Truth truth = truth_of(stream, nav, index);
    const double sign = (truth.bit ? -1.0 : 1.0) * (truth.inverted ? -1.0 : 1.0);
    model::EpochRecord record;
    record.channel = 9;
    record.generation = stream.generation;
    record.epoch = static_cast<uint16_t>(stream.first_number + index);
    record.prompt_i = model::wrap_sum(static_cast<int64_t>(sign * stream.amplitude + noise));
    record.loop.mode = stream.mode;
    record.loop.lock = stream.lock;
    record.post_sample = index;
    fed.records.push_back(record);
    fed.index.push_back(index);
  }
  return fed;
}

model::ChannelResult as_channel(const Fed& fed) {
  model::ChannelResult channel;
  channel.channel = 9;
  channel.records = fed.records;
  return channel;
}

model::DataConfig enabled() {
  model::DataConfig config;
  config.enable = true;
  return config;
}

// Every status field against the truth, from the first record with bit sync and with frame sync on
struct Agreement {
  size_t bit_sync_at = SIZE_MAX;  // stream index
  size_t frame_sync_at = SIZE_MAX;
  size_t wrong_epoch = 0;
  size_t wrong_frame = 0;
  size_t wrong_edge = 0;
  size_t frame_records = 0;
};

// Records in [blind_first, blind_last) may hold a polarity that the channel has not noticed yet
Agreement agree(const Stream& stream, const Fed& fed, const model::DataRun& run, size_t blind_first = SIZE_MAX,
                size_t blind_last = 0) {
  synth::NavData nav(kFirstTow, stream.data_seed);
  Agreement result;
  for (size_t n = 0; n < fed.records.size(); ++n) {
    const model::DataStatus& status = run.steps[n].status;
    const Truth truth = truth_of(stream, nav, fed.index[n]);
    if (status.bit_sync) {
      if (result.bit_sync_at == SIZE_MAX) result.bit_sync_at = fed.index[n];
      result.wrong_epoch += status.bit_epoch != truth.j;
      const uint32_t edge = (run.steps[n].ch_data >> 1) & 0x1F;
      result.wrong_edge += edge != (fed.records[n].epoch + model::kBitEpochs * 4000 - truth.j) % model::kBitEpochs;
    }
    if (status.frame_sync) {
      if (result.frame_sync_at == SIZE_MAX) result.frame_sync_at = fed.index[n];
      result.frame_records++;
      const bool blind = fed.index[n] >= blind_first && fed.index[n] < blind_last;
      result.wrong_frame += status.bit_count != truth.k || status.tow != truth.tow ||
                            (status.inverted != truth.inverted && !blind);
    }
  }
  return result;
}

// Navigation bits against the truth: each record's bits are the message bits when frame sync holds and the
// raw bits otherwise
size_t wrong_nav_bits(const Stream& stream, const Fed& fed, const model::DataRun& run, size_t* bits_checked) {
  synth::NavData nav(kFirstTow, stream.data_seed);
  size_t wrong = 0;
  for (const model::NavRecord& record : run.nav) {
    const size_t written = fed.index[record.record_index];
    const uint16_t last_number = fed.records[record.record_index].epoch;
    for (uint32_t bit = 0; bit < record.count; ++bit) {
      const uint16_t first = static_cast<uint16_t>(record.first_epoch + model::kBitEpochs * bit);
      const size_t index = written - static_cast<uint16_t>(last_number - first);
      const Truth truth = truth_of(stream, nav, index);
      const int want = truth.bit ^ (truth.inverted ? 1 : 0) ^ (record.inverted ? 1 : 0);
      wrong += static_cast<int>((record.bits >> bit) & 1) != want;
      ++*bits_checked;
    }
  }
  return wrong;
}

// Bit sync and frame sync on a clean stream, in both polarities, with the epoch number wrapping
void test_sync_both_polarities() {
  for (bool inverted : {false, true}) {
    Stream stream;
    stream.inverted = inverted;
    stream.first_epoch = 6000 * 2 + 20 * 250 + 7;  // preamble 50 bits in, bit edge 13 epochs in
    stream.first_number = 60000;
    stream.count = 15000;
    const Fed fed = feed(stream);
    const model::DataRun run = model::run_data(enabled(), as_channel(fed));
    const Agreement result = agree(stream, fed, run);
    const std::string name = inverted ? "inverted stream: " : "normal stream: ";

    check(run.reports.size() == 1, name + "one bit-sync report");
    if (!run.reports.empty()) {
      const model::BitSyncReport& report = run.reports[0];
      const size_t index = static_cast<uint16_t>(report.epoch - stream.first_number);
      check((stream.first_epoch + index) % model::kBitEpochs == 0, name + "report names a bit's first epoch");
      check(report.edge_pos == report.epoch % model::kBitEpochs, name + "report edge is the epoch mod 20");
      check(index < 1500, name + "bit sync within 1.5 s");
    }
    check(result.wrong_epoch == 0 && result.wrong_edge == 0, name + "BIT_EPOCH and CH_DATA edge follow the bit edge");

    // The first true preamble is the candidate, confirmed one subframe later at its HOW
    const size_t expected = 6000 - 20 * 250 - 7 + 6000 + 20 * 46 + 19;
    check(result.frame_sync_at == expected, name + "frame sync at the second HOW, record " +
                                                std::to_string(result.frame_sync_at) + " expected " +
                                                std::to_string(expected));
    check(result.wrong_frame == 0 && result.frame_records > 1000, name + "BIT_COUNT, TOW and INVERTED follow the truth");
    check(run.frame_sync_events == 1 && run.frame_loss_events == 0, name + "one FRAME_SYNC event, no loss");

    size_t bits = 0;
    check(wrong_nav_bits(stream, fed, run, &bits) == 0 && bits > 600, name + "navigation bits match the data");
    bool full = true;
    for (size_t n = 0; n + 1 < run.nav.size(); ++n) full &= run.nav[n].count == 64 || run.nav[n + 1].frame_sync;
    check(full, name + "records hold 64 bits except before a frame-sync change");
  }
}

// Bit sums and positions across the 16-bit wrap of the epoch number (65,536 is not a multiple of 20)
void test_wrap() {
  Stream stream;
  stream.first_epoch = 20 * 400 + 3;
  stream.first_number = 65536 - 2000;
  stream.count = 18000;
  const Fed fed = feed(stream);
  const model::DataRun run = model::run_data(enabled(), as_channel(fed));
  const Agreement result = agree(stream, fed, run);
  check(result.bit_sync_at < 2000 && result.wrong_epoch == 0 && result.wrong_edge == 0,
        "bit positions survive the epoch-number wrap");
  check(result.frame_sync_at != SIZE_MAX && result.wrong_frame == 0, "frame sync across the wrap");
  size_t bits = 0;
  check(wrong_nav_bits(stream, fed, run, &bits) == 0 && bits > 300, "navigation bits across the wrap");
}

// Gaps of lengths that are not multiples of 20 ms keep bit and frame positions
void test_gaps() {
  Stream stream;
  stream.first_epoch = 20 * 250;
  stream.count = 22000;
  stream.gaps = {{8100, 8100 + 1234}, {12007, 12007 + 25}, {15000, 15000 + 5998}};
  const Fed fed = feed(stream);
  const model::DataRun run = model::run_data(enabled(), as_channel(fed));
  const Agreement result = agree(stream, fed, run);
  check(result.frame_sync_at < 8100, "frame sync before the first gap");
  check(result.wrong_epoch == 0 && result.wrong_frame == 0, "BIT_EPOCH, BIT_COUNT and TOW right after gaps");
  check(run.frame_loss_events == 0, "gaps under a subframe keep frame sync");
  size_t bits = 0;
  check(wrong_nav_bits(stream, fed, run, &bits) == 0, "navigation bits right after gaps");

  // A record after a gap begins a fresh buffer
  std::set<size_t> after_gap;
  for (size_t n = 1; n < fed.index.size(); ++n)
    if (fed.index[n] != fed.index[n - 1] + 1) after_gap.insert(n);
  size_t flushed = 0;
  for (const model::NavRecord& record : run.nav) {
    for (size_t n : after_gap) {
      const size_t first_complete = n + (model::kBitEpochs - 1 - run.steps[n].status.bit_epoch);
      flushed += record.record_index == first_complete;
    }
  }
  check(flushed == after_gap.size(), "the first bit after each gap flushes the buffer");

  // A subframe or more is not bridged
  Stream long_gap = stream;
  long_gap.gaps = {{9000, 9000 + 6000}};
  long_gap.count = 46000;  // false preambles in this data hold the search until the true one of bit 2100
  const Fed fed_long = feed(long_gap);
  const model::DataRun run_long = model::run_data(enabled(), as_channel(fed_long));
  check(run_long.frame_loss_events == 1, "a gap of 6,000 epochs loses frame sync");
  const Agreement again = agree(long_gap, fed_long, run_long);
  check(again.wrong_frame == 0 && run_long.frame_sync_events == 2, "frame sync found again after the long gap");
}

// A 180-degree slip after frame sync: the next preamble arrives inverted and is confirmed one subframe later
void test_slip() {
  Stream stream;
  stream.first_epoch = 20 * 250;
  stream.count = 26000;
  stream.flip_at = 9000;
  const Fed fed = feed(stream);
  const model::DataRun run = model::run_data(enabled(), as_channel(fed));
  const Agreement result = agree(stream, fed, run, 9000, 6000 * 3 - 5000 + 7 * 20 + 19);
  size_t lost_at = SIZE_MAX;
  size_t again_at = SIZE_MAX;
  for (size_t n = 0; n < run.steps.size(); ++n) {
    if (run.steps[n].frame_loss_event && lost_at == SIZE_MAX) lost_at = fed.index[n];
    if (run.steps[n].frame_sync_event && fed.index[n] > 9000 && again_at == SIZE_MAX) again_at = fed.index[n];
  }
  // Subframe s begins at stream index 6000 * s - 5000
  check(lost_at == 6000 * 3 - 5000 + 7 * 20 + 19, "frame sync lost at the inverted preamble, record " + std::to_string(lost_at));
  check(again_at == 6000 * 4 - 5000 + 46 * 20 + 19, "inverted frame sync one subframe later, record " + std::to_string(again_at));
  check(result.wrong_frame == 0, "INVERTED, BIT_COUNT and TOW follow the slip");
  check(run.frame_sync_events == 2 && run.frame_loss_events == 1, "events: sync, loss, sync");
  size_t bits = 0;
  check(wrong_nav_bits(stream, fed, run, &bits) == 0, "navigation bits corrected after the slip");
}

// False preambles in the data, each opening a candidate that must fail. The frame state is followed record by
// record: the false candidate opens at its last preamble bit and fails at the bit named, and the true preamble
// after it is confirmed.
struct FalseCase {
  const char* what;
  uint64_t seed;
  uint64_t first_bit;  // stream start
  uint64_t open_bit;   // last bit of the false preamble
  uint64_t fail_bit;
  uint64_t sync_bit;
  std::map<uint64_t, int> forced;
};

uint32_t pattern_at(const Stream& stream, synth::NavData& nav, uint64_t last_bit) {
  uint32_t value = 0;
  for (uint64_t bit = last_bit - 7; bit <= last_bit; ++bit) {
    const auto found = stream.forced.find(bit);
    value = (value << 1) | static_cast<uint32_t>(found == stream.forced.end() ? nav.bit(bit) : found->second);
  }
  return value;
}

// A copy of subframe 0's TLM and HOW, with the two bits before it cleared as a word 10 would end
std::map<uint64_t, int> copy_tlm_how(uint64_t seed, std::initializer_list<uint64_t> places) {
  synth::NavData nav(kFirstTow, seed);
  std::map<uint64_t, int> forced;
  for (uint64_t place : places) {
    forced[place - 2] = 0;
    forced[place - 1] = 0;
    for (uint64_t bit = 0; bit < 60; ++bit) forced[place + bit] = nav.bit(bit);
  }
  return forced;
}

void test_false_preamble() {
  const FalseCase cases[] = {
      {"word-aligned, rejected 300 bits later", 333, 225, 277, 577, 946, {}},
      {"rejected by the TLM parity", 1, 60, 120, 142, 646, {}},
      {"TLM and HOW copied 300 bits apart, rejected by the TOW", 7, 60, 127, 466, 946, copy_tlm_how(7, {120, 420})},
  };
  for (const FalseCase& false_case : cases) {
    const std::string name = std::string("false preamble ") + false_case.what + ": ";
    Stream stream;
    stream.data_seed = false_case.seed;
    stream.first_epoch = 20 * false_case.first_bit;
    stream.first_number = 777;
    stream.count = 20 * (false_case.sync_bit + 5 - false_case.first_bit);
    stream.forced = false_case.forced;
    synth::NavData nav(kFirstTow, false_case.seed);
    const uint32_t found = pattern_at(stream, nav, false_case.open_bit);
    check((found == 0x8B || found == 0x74) && false_case.open_bit % 300 != 7, name + "stream holds a false preamble");

    const Fed fed = feed(stream);
    model::DataConfig config = enabled();
    config.count = 6;
    config.margin = 3;
    const model::DataRun run = model::run_data(config, as_channel(fed));
    auto index_of = [&](uint64_t bit) { return static_cast<size_t>(20 * (bit - false_case.first_bit) + 19); };

    const size_t opened = index_of(false_case.open_bit);
    const size_t failed_at = index_of(false_case.fail_bit);
    const size_t true_open = index_of(false_case.sync_bit - 339);
    const size_t synced = index_of(false_case.sync_bit);
    bool right = run.steps[opened - 20].frame == 0;
    for (size_t n = opened; n < failed_at; ++n) right &= run.steps[n].frame == 1;
    right &= run.steps[failed_at].frame == 0 && run.steps[true_open - 20].frame == 0;
    for (size_t n = true_open; n < synced; ++n) right &= run.steps[n].frame == 1;
    right &= run.steps[synced].frame == 2 && run.steps[synced].frame_sync_event;
    check(right, name + "candidate from bit " + std::to_string(false_case.open_bit) + " to " +
                     std::to_string(false_case.fail_bit) + ", frame sync at bit " + std::to_string(false_case.sync_bit));
    const Agreement result = agree(stream, fed, run);
    check(result.wrong_frame == 0 && run.frame_sync_events == 1 && run.frame_loss_events == 0,
          name + "frame sync only on the true preamble");
  }
}

// Word parity against the synthesizer's encoder, in both polarities
void test_parity() {
  synth::Random random(11);
  bool right = true;
  for (int trial = 0; trial < 200; ++trial) {
    const uint32_t data = static_cast<uint32_t>(random.next()) & 0xFFFFFF;
    const int d29 = random.next() & 1;
    const int d30 = random.next() & 1;
    const uint32_t shift = static_cast<uint32_t>(d29) << 31 | static_cast<uint32_t>(d30) << 30 |
                           synth::gps_encode_word(data, d29, d30);
    right &= model::word_parity(shift) && model::word_parity(~shift);
    for (int bit = 0; bit < 32; ++bit) right &= !model::word_parity(shift ^ (1u << bit));
  }
  check(right, "word parity holds for encoded words, inverted or not, and fails for any single error");
}

// Histogram rules: COUNT, MARGIN, only d = 1 and non-FLL records count
void test_histogram() {
  auto records = [](const std::vector<int>& signs, uint32_t mode) {
    model::ChannelResult channel;
    for (size_t n = 0; n < signs.size(); ++n) {
      model::EpochRecord record;
      record.generation = 1;
      record.epoch = static_cast<uint16_t>(n);
      record.prompt_i = signs[n] * 100;
      record.loop.mode = mode;
      channel.records.push_back(record);
    }
    return channel;
  };

  // Changes at positions 3 and 11 equally often never sync with a margin; then only 3 changes
  std::vector<int> signs;
  int sign = 1;
  for (int n = 0; n < 20 * 30; ++n) {
    if (n % 20 == 3 || n % 20 == 11) sign = -sign;
    signs.push_back(sign);
  }
  for (int n = 20 * 30; n < 20 * 60; ++n) {
    if (n % 20 == 3) sign = -sign;
    signs.push_back(sign);
  }
  model::DataConfig config = enabled();
  config.count = 10;
  config.margin = 4;
  const model::DataRun run = model::run_data(config, records(signs, 0));
  check(run.reports.size() == 1 && run.reports[0].epoch == 20 * 33 + 3 && run.reports[0].edge_pos == 3,
        "bit sync once bin 3 leads bin 11 by the margin");

  const model::DataRun fll = model::run_data(config, records(signs, 1));
  check(fll.reports.empty(), "FLL records count no sign change");

  config.margin = 0;
  config.count = 5;
  const model::DataRun tie = model::run_data(config, records(signs, 0));
  check(tie.reports.size() == 1 && tie.reports[0].epoch == 20 * 4 + 3, "margin 0 syncs on the first bin to reach COUNT");

  // A sum of 0 counts as positive, and a record after a skipped epoch counts no change
  std::vector<int> zeros(200, 0);
  for (size_t n = 0; n < zeros.size(); ++n) zeros[n] = (n % 20 < 10) ? 0 : -1;
  config.count = 3;
  config.margin = 1;
  model::ChannelResult zero_channel = records(zeros, 0);
  const model::DataRun zero_run = model::run_data(config, zero_channel);
  check(zero_run.reports.size() == 1 && zero_run.reports[0].edge_pos == 10, "a zero sum is positive");
  model::ChannelResult skipped = zero_channel;
  std::vector<model::EpochRecord> kept;
  for (const model::EpochRecord& record : skipped.records)
    if (record.epoch % 20 != 9) kept.push_back(record);
  skipped.records = kept;
  const model::DataRun skipped_run = model::run_data(config, skipped);
  check(skipped_run.reports.size() == 1 && skipped_run.reports[0].edge_pos == 0,
        "changes after a skipped epoch are not counted");
}

// Fresh state on loss of lock and on a new generation, and nothing while disabled
void test_resets() {
  Stream stream;
  stream.first_epoch = 20 * 250;
  stream.count = 9000;
  stream.lock = true;
  Fed fed = feed(stream);
  fed.records[8500].loop.lock = false;
  const model::DataRun run = model::run_data(enabled(), as_channel(fed));
  check(run.steps[8499].status.frame_sync && run.steps[8500].fresh && run.steps[8500].ch_data == 0 &&
            run.steps[8500].status == model::DataStatus() && run.frame_loss_events == 1,
        "loss of lock resets the state and counts as a frame loss");
  check(!run.steps[8501].fresh && !run.steps[8501].status.bit_sync, "records after the loss start over");

  Fed restart = fed;
  for (size_t n = 8500; n < restart.records.size(); ++n) {
    restart.records[n].generation = 2;
    restart.records[n].loop.lock = true;
  }
  const model::DataRun run_restart = model::run_data(enabled(), as_channel(restart));
  check(run_restart.steps[8500].fresh && run_restart.frame_loss_events == 0, "a new generation resets without a frame loss");

  model::DataConfig off;
  const model::DataRun disabled = model::run_data(off, as_channel(fed));
  bool quiet = disabled.nav.empty() && disabled.reports.empty();
  for (const model::DataStep& step : disabled.steps) quiet &= step.status == model::DataStatus() && step.ch_data == 0;
  check(quiet, "disabled: no field, record or report");
}

// TOW of a subframe against a decode with parity from the synthesizer's words
void test_tow() {
  synth::NavData nav(100790, 3);
  bool right = true;
  for (uint64_t subframe = 0; subframe < 20; ++subframe) {
    uint32_t shift = 0;
    for (int bit = 29; bit <= 46; ++bit) shift = (shift << 1) | static_cast<uint32_t>(nav.bit(subframe * 300 + bit));
    uint32_t inverted = shift ^ ((1u << 18) - 1);
    const uint32_t want = (100790 + static_cast<uint32_t>(subframe)) & 0x1FFFF;
    right &= model::tow_of(shift) == want && model::tow_of(inverted) == want;
  }
  check(right, "TOW decode in both polarities, with and without D30 inversion");
  check(model::next_tow(100799) == 0 && model::next_tow(5) == 6, "TOW count wraps at the end of the week");
}

// Record layouts
void test_layouts() {
  model::NavRecord nav;
  nav.channel = 45;
  nav.generation = 2;
  nav.bit_sync = true;
  nav.frame_sync = true;
  nav.inverted = true;
  nav.count = 37;
  nav.first_epoch = 0xBEEF;
  nav.bits = 0x1234567890ull & ((1ull << 37) - 1);
  nav.tow = 0x1ABCD;
  const model::RecordImage image = model::encode_nav_record(nav);
  check(model::record_beat(image, 0) == 0x0000BEEF251E2D03ull, "navigation record beat 0");
  check(model::record_beat(image, 1) == nav.bits && model::record_beat(image, 2) == 0x1ABCD, "navigation record beats 1 and 2");
  model::NavRecord back;
  check(model::decode_nav_record(image, &back) && model::encode_nav_record(back) == image, "navigation record round trip");

  model::DataStatus status;
  status.bit_sync = true;
  status.frame_sync = true;
  status.bit_count = 299;
  status.bit_epoch = 19;
  status.tow = 100799;
  const model::RecordImage meas = model::encode_meas_record(model::MeasRecord(), status);
  check(model::record_beat(meas, 6) == 0x0313012Bull && model::record_beat(meas, 7) == 100799, "measurement beats 6 and 7");
  check(model::decode_data_status(meas) == status, "measurement beats decode");
  check(model::ch_data_value(status, 1234) == (1u | ((1234 % 20 + 20 - 19) % 20) << 1 | 1u << 6), "CH_DATA layout");
}

}  // namespace

int main() {
  test_sync_both_polarities();
  test_wrap();
  test_gaps();
  test_slip();
  test_false_preamble();
  test_parity();
  test_histogram();
  test_resets();
  test_tow();
  test_layouts();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
