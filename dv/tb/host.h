// Host emulation: bring-up, channel commands, ring readers and record checkers
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "axil.h"
#include "fe_driver.h"
#include "marker_check.h"
#include "msl_model.h"
#include "msl_regs.h"
#include "reset_monitor.h"
#include "tb.h"

namespace tb {

using msl::model::RecordImage;

// Record field layout from the interface document, as (beat, lsb, width)
struct RecordField {
  const char* name;
  int beat;
  int lsb;
  int width;
};

extern const std::vector<RecordField> kEpochFields;
extern const std::vector<RecordField> kMeasFields;

uint64_t record_bits(const RecordImage& image, int beat, int lsb, int width);
RecordImage image_from_beats(const std::array<uint64_t, 8>& beats);

// Compares one record field by field and reports every differing field, reserved bits included
bool compare_record(Tb& tb, const std::vector<RecordField>& fields, const RecordImage& expected,
                    const RecordImage& seen, const std::string& where);

// Expected records of one ring, per channel in order; the ring may interleave channels freely
class RecordChecker {
 public:
  RecordChecker(Tb& tb, const char* name, const std::vector<RecordField>& fields, int channel_lsb)
      : tb_(tb), name_(name), fields_(fields), channel_lsb_(channel_lsb) {}

  void expect(int channel, const RecordImage& image, bool required) {
    expected_[channel].push_back({image, required});
  }
  void seen(const RecordImage& image);
  // Every required record must have arrived
  void finish();
  uint64_t matched() const { return matched_; }
  uint64_t seen_count() const { return seen_; }
  bool all_required_seen() const;
  // Optional records ahead of the one seen are taken as dropped
  bool allow_missing = false;

 private:
  struct Expected {
    RecordImage image;
    bool required;
  };
  Tb& tb_;
  std::string name_;
  const std::vector<RecordField>& fields_;
  int channel_lsb_;
  std::map<int, std::deque<Expected>> expected_;
  uint64_t matched_ = 0;
  uint64_t seen_ = 0;
};

class RingReader {
 public:
  RingReader(Tb& tb, AxilDriver& axil, AxiMemory& memory, unsigned ring)
      : tb_(tb), axil_(axil), memory_(memory), ring_(ring) {}

  void configure(uint64_t base, unsigned size_log2);
  void enable(bool on);
  // Reads everything the writer has completed and hands the read index back
  unsigned poll();
  uint32_t read_index() const { return read_index_; }
  std::function<void(const RecordImage&)> on_record;
  bool auto_acknowledge = true;

 private:
  Tb& tb_;
  AxilDriver& axil_;
  AxiMemory& memory_;
  unsigned ring_;
  uint64_t base_ = 0;
  unsigned size_log2_ = 0;
  uint32_t read_index_ = 0;
  uint32_t write_index_ = 0;
};

struct ChannelSetup {
  int channel = 0;
  bool open_loop = true;
  uint32_t code_source = 0;
  uint32_t code_slot = 0;
  uint32_t track = 0;
  uint32_t seeds = 0;
  uint64_t start_block = 0;
  uint32_t code_chip = 0;
  uint32_t code_frac = 0;
  uint32_t carr_phase = 0;
  int32_t carr_freq = 0;
  uint32_t code_freq = 0;
};

class Env {
 public:
  explicit Env(VerilatedContext* context, const Options& options);

  Tb tb;
  ResetMonitor reset_monitor;
  AxilDriver axil;
  AxiMemory memory;
  FeDriver fe;
  LatchMarkerCheck latch_markers;
  RingReader* epoch_ring = nullptr;  // the epoch ring the running test reads, if any

  // Resets released (front end first), FIFO out of clear, status clean
  void bring_up();
  void wait_fifo_ready();
  void clear_status();

  // Writes the channel window and a start; returns CH_STATUS after the command
  uint32_t start_channel(const ChannelSetup& setup);
  // Writes the channel window only, for a start placed later
  void load_channel(const ChannelSetup& setup);
  void stop_channel(int channel);
  uint32_t channel_status(int channel) { return axil.read_ok(MSL_CH_STATUS(channel)); }
  msl::model::ChannelRun channel_run(const ChannelSetup& setup) const;

  // Runs the core while polling the rings every `interval` core cycles
  void run_polling(uint64_t core_cycles, const std::vector<RingReader*>& readers, uint64_t interval = 2000);
  // Feeds every loaded sample, then waits for the ring writer to catch up
  void stream_all(const std::vector<RingReader*>& readers, uint64_t interval = 2000);
  uint64_t sample_index();
};

// Test registry
using TestFunction = std::function<void(Env&)>;
struct TestEntry {
  const char* name;
  TestFunction function;
  uint64_t default_fe_period_ps;
  uint64_t default_core_period_ps;
};
std::vector<TestEntry>& test_registry();
struct TestRegistration {
  TestRegistration(const char* name, uint64_t fe_period_ps, uint64_t core_period_ps, TestFunction function) {
    test_registry().push_back({name, std::move(function), fe_period_ps, core_period_ps});
  }
};

#define MSL_TEST(name, fe_period_ps, core_period_ps)                                                   \
  static void test_##name(tb::Env& env);                                                               \
  static tb::TestRegistration registration_##name(#name, fe_period_ps, core_period_ps, test_##name); \
  static void test_##name(tb::Env& env)

}  // namespace tb
