// Reference model of the acquisition engine
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "msl_model.h"

namespace msl {
namespace model {

// Search geometry
constexpr int kAcqHalfChips = 2046;
constexpr int kAcqMaxBins = 64;
constexpr int kAcqMaxMs = 20;
constexpr uint32_t kAcqDecFreq = 523776000u;      // 2.046 MHz in 1/256 Hz
constexpr uint32_t kAcqRotatorRateK = 2201172838u;  // round(2^52 / 2,046,000)

// Register addresses and fields
constexpr uint32_t kAcqCtrl = 0x0400u;
constexpr uint32_t kAcqCode = 0x0404u;
constexpr uint32_t kAcqCenterFreq = 0x0408u;
constexpr uint32_t kAcqBinStep = 0x040Cu;
constexpr uint32_t kAcqSearch = 0x0410u;
constexpr uint32_t kAcqSnapshotLo = 0x0414u;
constexpr uint32_t kAcqSnapshotHi = 0x0418u;
constexpr uint32_t kAcqThreshold = 0x041Cu;
constexpr uint32_t kAcqHandoffChan = 0x0420u;
constexpr uint32_t kAcqCodeFreq = 0x0424u;
constexpr uint32_t kAcqRequant = 0x0428u;
constexpr uint32_t kAcqHandoffBlock = 0x042Cu;
constexpr uint32_t kAcqPeakLo = 0x0430u;
constexpr uint32_t kAcqPeakHi = 0x0434u;
constexpr uint32_t kAcqPeakPhase = 0x0438u;
constexpr uint32_t kAcqPeakBin = 0x043Cu;
constexpr uint32_t kAcqSecondLo = 0x0440u;
constexpr uint32_t kAcqSecondHi = 0x0444u;
constexpr uint32_t kAcqStatus = 0x0448u;
constexpr uint32_t kAcqCycles = 0x044Cu;
constexpr uint32_t kAcqStartLo = 0x0450u;
constexpr uint32_t kAcqStartHi = 0x0454u;

constexpr uint32_t kAcqCtrlStart = 1u << 0;
constexpr uint32_t kAcqCtrlBusy = 1u << 1;
constexpr uint32_t kAcqCtrlHandoff = 1u << 3;
constexpr uint32_t kAcqCtrlAbort = 1u << 4;
constexpr uint32_t kAcqStatusDone = 1u << 0;
constexpr uint32_t kAcqStatusFound = 1u << 1;
constexpr uint32_t kAcqStatusHandedOff = 1u << 2;
constexpr uint32_t kAcqStatusHandoffRefused = 1u << 3;
constexpr uint32_t kAcqStatusStartRefused = 1u << 4;
constexpr uint32_t kAcqStatusErrorShift = 5;

// Register reset values
constexpr uint32_t kAcqBinStepReset = 128000u;
constexpr uint32_t kAcqSearchReset = 0x00010140u;
constexpr uint32_t kAcqThresholdReset = 0x0180u;
constexpr uint32_t kAcqCodeFreqReset = 261888000u;
constexpr uint32_t kAcqRequantReset = 12u;

enum AcqError : uint32_t {
  kAcqErrorNone = 0,
  kAcqErrorAborted = 1,
  kAcqErrorStreamBreak = 2,
  kAcqErrorOverrun = 3,
  kAcqErrorBadConfig = 4,
};

// Settings of one search as the host writes them before START
struct AcqSettings {
  bool handoff = false;
  uint32_t code = 0;           // ACQ_CODE
  int32_t center_freq = 0;     // 1/256 Hz
  uint32_t bin_step = kAcqBinStepReset;
  uint32_t bins = 64;
  uint32_t coherent_ms = 1;
  uint32_t dwells = 1;
  uint64_t snapshot = 0;       // 0 starts at the next block
  uint32_t threshold = kAcqThresholdReset;
  uint32_t handoff_chan = 0;
  uint32_t code_freq = kAcqCodeFreqReset;
  uint32_t requant = kAcqRequantReset;

  uint32_t search_word() const;
  uint32_t ctrl_word(bool start) const;
  static uint32_t code_word(uint32_t seeds, uint32_t source, uint32_t slot);
};

// Channel fields the host writes on a hand-off
struct AcqHandoff {
  int channel = 0;
  uint32_t code_source = 0;
  uint32_t code_slot = 0;
  uint32_t seeds = 0;  // CH_SEEDS layout
  uint64_t start_block = 0;
  uint32_t code_chip = 0;
  uint32_t code_frac = 0;
  int32_t carr_freq = 0;
  uint32_t code_freq = 0;
};

struct AcqOutcome {
  uint32_t error = kAcqErrorNone;
  uint64_t start_sample = 0;   // S0
  uint32_t carr_inc = 0;
  uint32_t dec_inc = 0;
  uint32_t step_inc = 0;
  uint64_t peak = 0;
  uint32_t peak_phase = 0;     // half chips
  uint32_t peak_bin = 0;
  uint64_t second = 0;
  uint32_t second_phase = 0;
  uint32_t second_bin = 0;
  bool found = false;

  // Snapshot and sums, kept for checks and debugging
  std::vector<int16_t> decimated_i;
  std::vector<int16_t> decimated_q;
  std::vector<int8_t> snapshot_i;  // -3, -1, 1, 3
  std::vector<int8_t> snapshot_q;
  std::vector<uint64_t> noncoherent;  // [bin * kAcqHalfChips + phase]
  std::vector<uint64_t> table_value;
  std::vector<uint32_t> table_bin;
  int32_t largest_coherent = 0;     // largest |CI| or |CQ| seen
  int32_t largest_ms = 0;           // largest |AI| or |AQ| seen
};

// One register and the value it must read, in the order to read them
struct AcqRegister {
  uint32_t address = 0;
  const char* name = "";
  uint32_t value = 0;
};

// Snapshot start in use for a setting, given SAMPLE_INDEX when the start is taken
uint64_t acq_start_sample(const AcqSettings& settings, uint64_t sample_index);

// Checks the settings, captures the snapshot from the ring words and searches it
AcqOutcome run_acquisition(const GlobalConfig& global, const AcqSettings& settings, const SampleStore& store,
                           uint64_t start_sample);

// Hand-off of a found result to a channel whose first block is start_block
AcqHandoff acq_handoff(const AcqSettings& settings, const AcqOutcome& outcome, uint64_t start_block);

// Result registers after a search that ended without error; status bits beyond DONE and FOUND are given
std::vector<AcqRegister> acq_result_registers(const AcqOutcome& outcome, uint32_t extra_status = 0);

std::string describe(const AcqOutcome& outcome);

// Bin offset k_b and centre frequency of a bin, 1/256 Hz
int32_t acq_bin_offset(uint32_t bins, uint32_t bin);
int64_t acq_bin_freq(const AcqSettings& settings, uint32_t bin);

// Channel run of a hand-off for the tracking model, with the channel's own CH_CFG and CH_TRACK
ChannelRun acq_handoff_run(const AcqHandoff& handoff, bool open_loop, uint32_t track);

// Circular correlation of x with ±1 chips over one code period, exact: out[h] = sum_j x[j] * c[(j + h) mod N]
void acq_correlate(const std::vector<int32_t>& x_i, const std::vector<int32_t>& x_q, const std::vector<int8_t>& chips,
                   std::vector<int64_t>* out_i, std::vector<int64_t>* out_q);

}  // namespace model
}  // namespace msl
