// Host emulation and record checking
#include "host.h"

#include <algorithm>
#include <cstdio>

namespace tb {


const std::vector<RecordField> kEpochFields = {
    {"type", 0, 0, 8},          {"channel", 0, 8, 6},      {"reserved 0[15:14]", 0, 14, 2},
    {"generation", 0, 16, 2},   {"CFG_CHANGED", 0, 18, 1}, {"LATCH_MARKER", 0, 19, 1},
    {"loop mode", 0, 20, 2},    {"lock", 0, 22, 1},        {"reserved 0[31:23]", 0, 23, 9},
    {"epoch", 0, 32, 16},       {"C/N0", 0, 48, 16},       {"early I", 1, 0, 32},
    {"early Q", 1, 32, 32},     {"prompt I", 2, 0, 32},    {"prompt Q", 2, 32, 32},
    {"late I", 3, 0, 32},       {"late Q", 3, 32, 32},     {"spacing", 4, 0, 3},
    {"integration length", 4, 3, 5}, {"profile", 4, 8, 2}, {"UPDATE", 4, 10, 1},
    {"NU_VALID", 4, 11, 1},     {"FLL lock", 4, 12, 1},    {"PLL lock", 4, 13, 1},
    {"LOSS_OF_LOCK", 4, 14, 1}, {"BIT_SYNC", 4, 15, 1},    {"grid position", 4, 16, 5},
    {"PLL counter", 4, 21, 5},  {"FLL counter", 4, 26, 5}, {"wake", 4, 31, 1},
    {"carrier frequency", 4, 32, 32}, {"code increment", 5, 0, 32}, {"carrier increment", 5, 32, 32},
    {"tau", 6, 0, 16},          {"phi", 6, 16, 16},        {"nu", 6, 32, 16},
    {"C/N0 ratio", 6, 48, 16},  {"Doppler", 7, 0, 32},     {"code frequency", 7, 32, 32},
};

const std::vector<RecordField> kMeasFields = {
    {"type", 0, 0, 8},           {"channel", 0, 8, 6},     {"reserved 0[15:14]", 0, 14, 2},
    {"generation", 0, 16, 2},    {"reserved 0[19:18]", 0, 18, 2}, {"loop mode", 0, 20, 2},
    {"lock", 0, 22, 1},          {"reserved 0[31:23]", 0, 23, 9}, {"latch sequence", 0, 32, 16},
    {"C/N0", 0, 48, 16},         {"latch sample", 1, 0, 64}, {"code chip", 2, 0, 10},
    {"reserved 2[31:10]", 2, 10, 22}, {"code fraction", 2, 32, 32}, {"prompt epoch at S", 3, 0, 16},
    {"reserved 3[31:16]", 3, 16, 16}, {"marked epoch", 3, 32, 16}, {"reserved 3[63:48]", 3, 48, 16},
    {"carrier phase", 4, 0, 32}, {"carrier cycles", 4, 32, 32}, {"code increment", 5, 0, 32},
    {"carrier increment", 5, 32, 32}, {"beat 6", 6, 0, 64}, {"beat 7", 7, 0, 64},
};

uint64_t record_bits(const RecordImage& image, int beat, int lsb, int width) {
  uint64_t value = msl::model::record_beat(image, beat) >> lsb;
  return width == 64 ? value : value & ((uint64_t{1} << width) - 1);
}

RecordImage image_from_beats(const std::array<uint64_t, 8>& beats) {
  RecordImage image{};
  for (int beat = 0; beat < 8; beat++)
    for (int byte = 0; byte < 8; byte++) image[8 * beat + byte] = static_cast<uint8_t>(beats[beat] >> (8 * byte));
  return image;
}

bool compare_record(Tb& tb, const std::vector<RecordField>& fields, const RecordImage& expected,
                    const RecordImage& seen, const std::string& where) {
  bool same = true;
  for (const RecordField& field : fields) {
    uint64_t want = record_bits(expected, field.beat, field.lsb, field.width);
    uint64_t got = record_bits(seen, field.beat, field.lsb, field.width);
    if (want != got) {
      tb.error(where + " field " + field.name + ": expected " + hex(want) + " seen " + hex(got));
      same = false;
    }
  }
  if (same && expected != seen) {
    tb.error(where + ": images differ outside the field table");
    same = false;
  }
  return same;
}

void RecordChecker::seen(const RecordImage& image) {
  seen_++;
  tb_.progress();
  int channel = static_cast<int>(record_bits(image, 0, 8, 6));
  uint64_t epoch = record_bits(image, 0, 32, 16);
  std::string where = name_ + " record channel " + std::to_string(channel) + " epoch/seq " + std::to_string(epoch);
  auto found = expected_.find(channel);
  if (found == expected_.end() || found->second.empty()) {
    tb_.error(where + ": not expected (gen " + std::to_string(record_bits(image, 0, 16, 2)) + ")");
    return;
  }
  std::deque<Expected>& queue = found->second;
  if (allow_missing) {
    auto match = std::find_if(queue.begin(), queue.end(), [&](const Expected& entry) { return entry.image == image; });
    if (match != queue.end()) {
      bool skipped_required = std::any_of(queue.begin(), match, [](const Expected& entry) { return entry.required; });
      if (skipped_required) tb_.error(where + ": arrived after a required record was skipped");
      queue.erase(queue.begin(), match + 1);
      matched_++;
      return;
    }
  }
  Expected want = queue.front();
  queue.pop_front();
  if (compare_record(tb_, fields_, want.image, image, where)) matched_++;
}

bool RecordChecker::all_required_seen() const {
  for (const auto& [channel, queue] : expected_)
    for (const Expected& entry : queue)
      if (entry.required) return false;
  return true;
}

void RecordChecker::finish() {
  for (const auto& [channel, queue] : expected_) {
    for (const Expected& entry : queue) {
      if (!entry.required) continue;
      tb_.error(name_ + " record channel " + std::to_string(channel) + " epoch/seq " +
                std::to_string(record_bits(entry.image, 0, 32, 16)) + " never arrived");
      break;
    }
  }
}

void RingReader::configure(uint64_t base, unsigned size_log2) {
  base_ = base;
  size_log2_ = size_log2;
  axil_.write_ok(MSL_RING_CFG(ring_), 0);
  axil_.write_ok(MSL_RING_BASE_LO(ring_), static_cast<uint32_t>(base));
  axil_.write_ok(MSL_RING_BASE_HI(ring_), static_cast<uint32_t>(base >> 32) & 0xFF);
  read_index_ = axil_.read_ok(MSL_RING_READ_INDEX(ring_));
  write_index_ = axil_.read_ok(MSL_RING_WRITE_INDEX(ring_));
  axil_.write_ok(MSL_RING_CFG(ring_), MSL_RING_CFG_ENABLE_MASK | size_log2 << MSL_RING_CFG_SIZE_LOG2_SHIFT);
}

void RingReader::enable(bool on) {
  axil_.write_ok(MSL_RING_CFG(ring_), (on ? MSL_RING_CFG_ENABLE_MASK : 0) | size_log2_ << MSL_RING_CFG_SIZE_LOG2_SHIFT);
}

unsigned RingReader::poll() {
  uint32_t write_index = axil_.read_ok(MSL_RING_WRITE_INDEX(ring_));
  uint32_t size = 1u << size_log2_;
  uint32_t fresh = write_index - read_index_;
  if (fresh > size) tb_.error("ring " + std::to_string(ring_) + " write index " + std::to_string(write_index) +
                              " is more than a ring ahead of read index " + std::to_string(read_index_));
  if (write_index - write_index_ > size + 4 || static_cast<int32_t>(write_index - write_index_) < 0)
    tb_.error("ring " + std::to_string(ring_) + " write index jumped from " + std::to_string(write_index_) + " to " +
              std::to_string(write_index));
  write_index_ = write_index;
  if (!auto_acknowledge) return fresh;
  unsigned count = 0;
  while (read_index_ != write_index && count < size) {
    uint64_t address = base_ + 64ull * (read_index_ & (size - 1));
    std::array<uint64_t, 8> beats{};
    for (int beat = 0; beat < 8; beat++) beats[beat] = memory_.read64(address + 8 * beat);
    if (on_record) on_record(image_from_beats(beats));
    read_index_++;
    count++;
  }
  if (count) axil_.write_ok(MSL_RING_READ_INDEX(ring_), read_index_);
  return count;
}

Env::Env(VerilatedContext* context, const Options& options)
    : tb(context, options), reset_monitor(tb), axil(tb), memory(tb), fe(tb), latch_markers(tb) {}

void Env::wait_fifo_ready() {
  uint64_t end = tb.core_cycles() + 20000;
  while (axil.read_ok(MSL_FE_STATUS) & MSL_FE_STATUS_FIFO_CLEARING_MASK) {
    if (tb.core_cycles() > end) tb.fail("FE_STATUS.FIFO_CLEARING never cleared");
    tb.run_core_cycles(8);
  }
  // Give the sample side time to see the end of the clear
  tb.run_fe_cycles(16);
}

void Env::bring_up() {
  tb.set_core_reset(true);
  tb.set_fe_reset(true);
  tb.run_fe_cycles(3);
  tb.run_core_cycles(5);
  tb.set_fe_reset(false);
  tb.run_fe_cycles(4 + tb.rng().below(4));
  tb.run_core_cycles(tb.rng().below(3));
  tb.set_core_reset(false);
  tb.run_core_cycles(2);
  wait_fifo_ready();
  if (tb.options().force_clocks) axil.write_ok(MSL_PWR_CTRL, MSL_PWR_CTRL_FORCE_CLOCKS_MASK);
}

void Env::clear_status() {
  axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
  axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
}

msl::model::ChannelRun Env::channel_run(const ChannelSetup& setup) const {
  msl::model::ChannelRun run;
  run.channel = setup.channel;
  run.cfg = (setup.code_source ? MSL_CH_CFG_CODE_SOURCE_MASK : 0) | setup.code_slot << MSL_CH_CFG_CODE_SLOT_SHIFT |
            (setup.open_loop ? MSL_CH_CFG_OPEN_LOOP_MASK : 0);
  run.track = setup.track;
  run.seeds = setup.seeds;
  run.start_block = setup.start_block;
  run.code_chip = setup.code_chip;
  run.code_frac = setup.code_frac;
  run.carr_phase = setup.carr_phase;
  run.carr_freq = setup.carr_freq;
  run.code_freq = setup.code_freq;
  return run;
}

uint32_t Env::start_channel(const ChannelSetup& setup) {
  load_channel(setup);
  axil.write_ok(MSL_CH_CMD(setup.channel), MSL_CH_CMD_START);
  return channel_status(setup.channel);
}

void Env::load_channel(const ChannelSetup& setup) {
  msl::model::ChannelRun run = channel_run(setup);
  int channel = setup.channel;
  axil.write_ok(MSL_CH_CFG(channel), run.cfg);
  axil.write_ok(MSL_CH_TRACK(channel), run.track);
  axil.write_ok(MSL_CH_SEEDS(channel), run.seeds);
  axil.write_ok(MSL_CH_START_BLOCK(channel), static_cast<uint32_t>(run.start_block));
  axil.write_ok(MSL_CH_CODE_CHIP(channel), run.code_chip);
  axil.write_ok(MSL_CH_CODE_FRAC(channel), run.code_frac);
  axil.write_ok(MSL_CH_CARR_PHASE(channel), run.carr_phase);
  axil.write_ok(MSL_CH_CARR_FREQ(channel), static_cast<uint32_t>(run.carr_freq));
  axil.write_ok(MSL_CH_CODE_FREQ(channel), run.code_freq);
}

void Env::stop_channel(int channel) { axil.write_ok(MSL_CH_CMD(channel), MSL_CH_CMD_STOP); }

uint64_t Env::sample_index() { return axil.read64_ok(MSL_SAMPLE_INDEX_LO); }

void Env::run_polling(uint64_t core_cycles, const std::vector<RingReader*>& readers, uint64_t interval) {
  uint64_t end = tb.core_cycles() + core_cycles;
  while (tb.core_cycles() < end) {
    tb.run_core_cycles(std::min(interval, end - tb.core_cycles()));
    for (RingReader* reader : readers) reader->poll();
  }
}

void Env::stream_all(const std::vector<RingReader*>& readers, uint64_t interval) {
  fe.run();
  while (!fe.exhausted()) {
    tb.run_core_cycles(interval);
    for (RingReader* reader : readers) reader->poll();
  }
  // Ring latency is at most 40 sample clocks and 10 core cycles
  uint64_t drain = 64 * tb.fe_clock().period_ps / tb.core_clock().period_ps + 64;
  run_polling(drain, readers, interval);
  // The blanking delay line may hold the last two words until more samples arrive
  uint64_t taken = fe.taken();
  uint64_t index = sample_index();
  uint64_t whole = taken / 16 * 16;
  if (index != whole && index + 2 * 16 != whole)
    tb.error("SAMPLE_INDEX " + std::to_string(index) + " after " + std::to_string(taken) + " samples (expected " +
             std::to_string(whole) + ")");
}

std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

}  // namespace tb
