// Shared flow of the acquisition tests: stimulus, model, host programming and result checks
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "host.h"
#include "msl_acq.h"
#include "msl_acq_truth.h"
#include "msl_model.h"
#include "msl_synth.h"

namespace tests {

struct AcqStimulus {
  msl::synth::Config synth;
  std::vector<msl::model::PinSample> pins;
  msl::model::GlobalConfig global;
  std::vector<msl::model::RingWord> words;
};

inline uint32_t fe_format_bits(msl::synth::Format format) {
  switch (format) {
    case msl::synth::Format::kReal1:
      return MSL_FE_FORMAT_REAL1;
    case msl::synth::Format::kReal2:
      return MSL_FE_FORMAT_REAL2;
    default:
      return MSL_FE_FORMAT_COMPLEX2;
  }
}

// Pins and the ring words the model front end makes of them, for a stream without clears
inline AcqStimulus acq_stimulus(const msl::synth::Config& synth, size_t samples, uint32_t fe_cfg_extra = 0) {
  AcqStimulus stimulus;
  stimulus.synth = synth;
  stimulus.pins = tb::pins_from(msl::synth::synthesize(synth, samples));
  stimulus.global.fe_cfg = fe_format_bits(synth.format) | fe_cfg_extra | MSL_FE_CFG_FE_ENABLE_MASK;
  stimulus.global.fe_rate_k = msl::model::fe_rate_k_from_rate(synth.sample_rate_hz);
  msl::model::FrontEnd front_end(stimulus.global);
  front_end.push(stimulus.pins.data(), stimulus.pins.size());
  stimulus.words = front_end.words();
  return stimulus;
}

inline msl::model::AcqOutcome acq_expected(const AcqStimulus& stimulus, const msl::model::AcqSettings& settings,
                                            uint64_t start_sample) {
  msl::model::SampleStore store(stimulus.words);
  return msl::model::run_acquisition(stimulus.global, settings, store, start_sample);
}

class AcqHost {
 public:
  explicit AcqHost(tb::Env& env) : env_(env), tb_(env.tb) {}

  void configure_front_end(const AcqStimulus& stimulus) {
    env_.axil.write_ok(MSL_FE_RATE_K, stimulus.global.fe_rate_k);
    env_.axil.write_ok(MSL_FE_CFG, stimulus.global.fe_cfg);
    env_.axil.write_ok(MSL_CODE_LFSR, stimulus.global.code_lfsr);
    env_.axil.write_ok(MSL_CODE_LENGTH, stimulus.global.code_length);
  }

  void program(const msl::model::AcqSettings& settings) {
    env_.axil.write_ok(msl::model::kAcqCode, settings.code);
    env_.axil.write_ok(msl::model::kAcqCenterFreq, static_cast<uint32_t>(settings.center_freq));
    env_.axil.write_ok(msl::model::kAcqBinStep, settings.bin_step);
    env_.axil.write_ok(msl::model::kAcqSearch, settings.search_word());
    env_.axil.write_ok(msl::model::kAcqSnapshotLo, static_cast<uint32_t>(settings.snapshot));
    env_.axil.write_ok(msl::model::kAcqSnapshotHi, static_cast<uint32_t>(settings.snapshot >> 32));
    env_.axil.write_ok(msl::model::kAcqThreshold, settings.threshold);
    env_.axil.write_ok(msl::model::kAcqHandoffChan, settings.handoff_chan);
    env_.axil.write_ok(msl::model::kAcqCodeFreq, settings.code_freq);
    env_.axil.write_ok(msl::model::kAcqRequant, settings.requant);
  }

  // START write; the cycle of its write response is taken as the start
  uint32_t start(const msl::model::AcqSettings& settings) {
    uint32_t response = env_.axil.write32(msl::model::kAcqCtrl, settings.ctrl_word(true));
    start_cycle_ = tb_.core_cycles();
    return response;
  }

  uint32_t status() { return env_.axil.read_ok(msl::model::kAcqStatus); }
  bool busy() { return (env_.axil.read_ok(msl::model::kAcqCtrl) & msl::model::kAcqCtrlBusy) != 0; }

  // Runs until ACQ_STATUS.DONE, polling the given rings on the way
  uint32_t wait_done(uint64_t max_cycles, const std::vector<tb::RingReader*>& readers = {}, uint64_t interval = 4000) {
    uint64_t end = tb_.core_cycles() + max_cycles;
    for (;;) {
      uint32_t value = status();
      if (value & msl::model::kAcqStatusDone) return value;
      if (tb_.core_cycles() >= end) tb_.fail("acquisition not done after " + std::to_string(max_cycles) + " cycles");
      tb_.run_core_cycles(interval);
      tb_.progress();
      for (tb::RingReader* reader : readers) reader->poll();
    }
  }

  // Runs until irq_o rises, so the done cycle is exact; IRQ_ENABLE must hold only ACQ_DONE
  uint64_t wait_irq(uint64_t max_cycles) {
    uint64_t end = tb_.core_cycles() + max_cycles;
    while (!tb_.top()->irq_o) {
      if (tb_.core_cycles() >= end) tb_.fail("irq_o not raised within " + std::to_string(max_cycles) + " cycles");
      tb_.step();
      if ((tb_.core_cycles() & 0xFFF) == 0) tb_.progress();
    }
    return tb_.core_cycles();
  }

  uint64_t start_cycle() const { return start_cycle_; }

  // Peak and second-peak registers still hold the results of an earlier search
  void check_kept(const msl::model::AcqOutcome& earlier, const std::string& where) {
    for (const msl::model::AcqRegister& entry : msl::model::acq_result_registers(earlier)) {
      if (entry.address == msl::model::kAcqStatus || entry.address == msl::model::kAcqStartLo ||
          entry.address == msl::model::kAcqStartHi)
        continue;
      uint32_t seen = env_.axil.read_ok(entry.address);
      if (seen != entry.value)
        tb_.error(where + ": " + entry.name + " reads " + tb::hex(seen) + ", kept value " + tb::hex(entry.value));
    }
  }

  // Every result register against the model
  bool check_results(const msl::model::AcqOutcome& expected, const std::string& where, uint32_t extra_status = 0) {
    bool same = true;
    for (const msl::model::AcqRegister& entry : msl::model::acq_result_registers(expected, extra_status)) {
      uint32_t seen = env_.axil.read_ok(entry.address);
      if (seen != entry.value) {
        tb_.error(where + ": " + entry.name + " reads " + tb::hex(seen) + ", model " + tb::hex(entry.value));
        same = false;
      }
    }
    return same;
  }

 private:
  tb::Env& env_;
  tb::Tb& tb_;
  uint64_t start_cycle_ = 0;
};

// Streams pins until the pin driver has taken `count` samples and the ring has caught up
inline void stream_to(tb::Env& env, uint64_t count, const std::vector<tb::RingReader*>& readers = {}) {
  env.fe.run_to(count);
  while (env.fe.taken() < count) {
    env.tb.run_core_cycles(2000);
    env.tb.progress();
    for (tb::RingReader* reader : readers) reader->poll();
  }
  env.tb.run_core_cycles(64 * env.tb.fe_clock().period_ps / env.tb.core_clock().period_ps + 64);
}

// Report of one search against the synthesizer's truth
inline std::string acq_hit_text(const msl::model::AcqOutcome& outcome, const msl::synth::AcqTruth& truth,
                                uint32_t truth_bin) {
  char text[200];
  std::snprintf(text, sizeof(text), "truth PRN %d bin %u (%.1f Hz) phase %.3f chips, result bin %u phase %.1f chips",
                truth.prn, truth_bin, truth.doppler_hz, truth.code_chips, outcome.peak_bin, outcome.peak_phase / 2.0);
  return text;
}

// The search must have found the synthesized satellite
inline void check_acq_truth(tb::Env& env, const msl::model::AcqSettings& settings,
                            const msl::model::AcqOutcome& outcome, const msl::synth::Satellite& source, double rate_hz,
                            double if_hz, const std::string& where) {
  const msl::synth::AcqTruth truth = msl::synth::acq_truth(source, rate_hz, outcome.start_sample);
  uint32_t best = 0;
  for (uint32_t bin = 1; bin < settings.bins; bin++) {
    const double offset = std::fabs(msl::model::acq_bin_freq(settings, bin) / 256.0 - if_hz - truth.doppler_hz);
    if (offset < std::fabs(msl::model::acq_bin_freq(settings, best) / 256.0 - if_hz - truth.doppler_hz)) best = bin;
  }
  const bool phase_ok = msl::synth::code_distance(outcome.peak_phase / 2.0, truth.code_chips) <= 0.5;
  env.tb.check(phase_ok && outcome.peak_bin == best && outcome.found,
               where + ": " + acq_hit_text(outcome, truth, best) + (outcome.found ? "" : ", not found"));
}

}  // namespace tests
