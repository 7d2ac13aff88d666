// Tracking loops of the loop engine, in bit-exact fixed point and in double precision
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "msl_model.h"

namespace msl {
namespace model {

constexpr int kProfiles = 4;
constexpr uint32_t kLoopModeFll = 1;
constexpr uint32_t kLoopModePll = 2;

// One profile as its seven register words
struct LoopProfile {
  uint32_t dll_gain = 2048;
  uint32_t pll_k1 = 6523;
  uint32_t pll_k2 = 131;
  uint32_t fll_gain = 6523;  // bit 16 ASSIST
  uint32_t handoff_ms = 0x00320190;
  uint32_t lock = 0x00146060;
  uint32_t cn0 = 3;

  uint32_t kd() const { return dll_gain & 0x7FFF; }
  uint32_t k1() const { return pll_k1 & 0x7FFF; }
  uint32_t k2() const { return pll_k2 & 0x7FFF; }
  uint32_t kf() const { return fll_gain & 0x7FFF; }
  bool assist() const { return (fll_gain >> 16) & 1; }
  uint32_t handoff_start() const { return handoff_ms & 0xFFFF; }
  uint32_t handoff_wake() const { return handoff_ms >> 16; }
  uint32_t pll_threshold() const { return lock & 0xFF; }
  uint32_t fll_threshold() const { return (lock >> 8) & 0xFF; }
  uint32_t count() const { return (lock >> 16) & 0x1F; }
  uint32_t cn0_shift() const { return cn0 & 7; }
};

struct LoopRegisters {
  std::array<LoopProfile, kProfiles> profiles;
  int32_t if_freq = 0;              // LOOP_IF, 1/256 Hz
  uint32_t code_freq = 261888000;   // LOOP_CODE_FREQ, 1/256 chip/s
};

// Bit sync as data extraction reports it to the loop engine
struct LoopBitSync {
  uint32_t generation = 0;
  uint16_t epoch = 0;  // record that completed bit sync
  uint32_t edge = 0;   // epoch number of a bit's first epoch, modulo 20
};

// Called once a record has passed the loop engine; returns true with a report when data
// extraction completes bit sync at that record
using BitSyncSource = std::function<bool(const ChannelRun& run, const EpochRecord& record, LoopBitSync* report)>;

// Division rule of the discriminators, in units of 2^-15
int32_t loop_divide(int64_t numerator, int64_t denominator);
uint32_t robertson(int32_t i, int32_t q);

template <typename Policy>
class LoopEngineModel;

struct FixedLoopPolicy;
struct DoubleLoopPolicy;

// Fixed-point loops for Scenario::loop. State is kept per channel and cleared when a record
// of another run arrives, so use a fresh object for every model run, and keep it alive
// while the run lasts.
class FixedLoops {
 public:
  FixedLoops(const LoopRegisters& registers, uint32_t fe_rate_k);
  ~FixedLoops();
  LoopEngine hook();
  BitSyncSource bit_sync;  // unset means no report ever comes
  // Records posted at or after each switch block convert frequencies with its RS_RATE_K
  void set_rate_switches(const std::vector<RateSwitch>& switches);

 private:
  std::unique_ptr<LoopEngineModel<FixedLoopPolicy>> engine_;
};

// The same loops in double precision for Scenario::loop_double, with exact magnitudes,
// unreduced FLL products and no rounding, clamping or wrapping
class DoubleLoops {
 public:
  DoubleLoops(const LoopRegisters& registers, uint32_t fe_rate_k);
  ~DoubleLoops();
  DoubleLoopEngine hook();
  void set_rate_switches(const std::vector<RateSwitch>& switches);
  // Bit sync for the double channel; reports leave the generation at 0
  std::function<bool(const ChannelRun& run, const DoubleEpoch& epoch, LoopBitSync* report)> bit_sync;

 private:
  std::unique_ptr<LoopEngineModel<DoubleLoopPolicy>> engine_;
};

}  // namespace model
}  // namespace msl
