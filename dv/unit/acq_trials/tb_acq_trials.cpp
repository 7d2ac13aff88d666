// Seeded acquisition trials on the engine alone, every result checked against the model
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include <sys/wait.h>
#include <unistd.h>

#include "Vtb_acq_trials_top.h"
#include "msl_acq.h"
#include "msl_acq_truth.h"
#include "msl_model.h"
#include "msl_synth.h"
#include "verilated.h"

namespace {

using msl::model::AcqOutcome;
using msl::model::AcqSettings;

constexpr int kRingWords = 4096;
constexpr int kReadLatency = 2;
constexpr int kWordsAhead = 1000;  // words already in the ring when the search starts

struct Options {
  int trials = 2;
  int bins = 8;
  uint64_t first_seed = 1;
  double rate_hz = 8e6;
  double cn0_dbhz = 40;
  uint32_t requant = 8;
  uint32_t coherent = 1;
  uint32_t dwells = 20;
  int writer_period = 4;  // core cycles per ring word
  bool full_scale = false;
};

struct Trial {
  uint64_t seed = 0;
  msl::synth::Satellite satellite;
  msl::synth::AcqTruth truth;
  uint32_t truth_bin = 0;
  AcqSettings settings;
  msl::model::GlobalConfig global;
  std::vector<msl::model::RingWord> words;
  AcqOutcome expected;
  bool handoff_refuse = false;
};

class Bench {
 public:
  explicit Bench(const Options& options) : options_(options), top_(new Vtb_acq_trials_top) {}
  ~Bench() { top_->final(); }

  bool run(Trial& trial, AcqOutcome* seen, uint64_t* cycles);
  int errors() const { return errors_; }

 private:
  void error(const std::string& message) {
    errors_++;
    if (errors_ <= 30) std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
  }
  void reset(const Trial& trial);
  void step();
  uint32_t access(bool write, uint32_t address, uint32_t data, bool* error_response = nullptr);
  void drive_writer();

  Options options_;
  std::unique_ptr<Vtb_acq_trials_top> top_;
  int errors_ = 0;
  uint64_t cycle_ = 0;

  // Ring and writer
  const std::vector<msl::model::RingWord>* stream_ = nullptr;
  std::array<uint64_t, kRingWords> ring_slots_{};
  std::array<uint8_t, kRingWords> ring_blank_{};
  std::array<int64_t, kRingWords> ring_index_{};
  uint64_t written_ = 0;
  uint64_t next_read_ = 0;
  std::deque<std::pair<uint64_t, uint32_t>> returns_;
  bool writer_on_ = false;

  // Code memory and hand-off
  std::array<uint64_t, msl::model::kCodeMemoryWords> memory_{};
  int cm_wait_ = -1;
  bool handoff_seen_ = false;
  int handoff_stage_ = 0;
  uint64_t handoff_cycle_ = 0;
  bool handoff_refuse_ = false;
  uint32_t handoff_block_ = 0;
  uint64_t done_count_ = 0;
  std::mt19937_64 random_{1};
};

void Bench::drive_writer() {
  const uint64_t index = written_ * msl::model::kSamplesPerWord;
  top_->sample_index_i = index;
  top_->write_block_i = static_cast<uint32_t>(index / msl::model::kSamplesPerBlock);
}

void Bench::reset(const Trial& trial) {
  stream_ = &trial.words;
  ring_index_.fill(-1);
  written_ = 0;
  returns_.clear();
  writer_on_ = false;
  handoff_seen_ = false;
  handoff_stage_ = 0;
  done_count_ = 0;
  cm_wait_ = -1;
  random_.seed(trial.seed);
  memory_ = trial.global.code_memory;

  const msl::model::CodeLfsr lfsr = msl::model::CodeLfsr::decode(trial.global.code_lfsr);
  top_->format_i = trial.global.fe_cfg & 3;
  top_->rate_k_i = trial.global.fe_rate_k;
  top_->taps1_i = lfsr.taps1;
  top_->taps2_i = lfsr.taps2;
  top_->stages1_i = lfsr.stages1;
  top_->stages2_i = lfsr.stages2;
  top_->length_i = trial.global.code_length;
  top_->stream_start_block_i = 0;
  top_->stream_break_i = 0;
  top_->clearing_i = 0;
  top_->cap_gnt_i = 0;
  top_->cap_valid_i = 0;
  top_->cm_ack_i = 0;
  top_->reg_req_valid_i = 0;
  top_->handoff_ready_i = 0;
  top_->handoff_done_i = 0;
  top_->handoff_refused_i = 0;
  drive_writer();
  top_->rst_ni = 0;
  for (int k = 0; k < 4; k++) step();
  top_->rst_ni = 1;
  step();
}

// One core cycle: inputs for the cycle, combinational grant, rising edge, outputs after it
void Bench::step() {
  top_->contextp()->timeInc(1);
  top_->clk_i = 0;

  // Writer: one word every writer_period cycles once enabled; it owns the port in that cycle
  const bool write = writer_on_ && written_ < stream_->size() && cycle_ % options_.writer_period == 0;
  drive_writer();

  // Read data of earlier grants
  top_->cap_valid_i = 0;
  if (!returns_.empty() && returns_.front().first == cycle_) {
    const uint32_t address = returns_.front().second;
    top_->cap_valid_i = 1;
    top_->cap_slots_i = ring_slots_[address];
    top_->cap_blank_i = ring_blank_[address];
    returns_.pop_front();
  }

  // Code memory answers one to four cycles after the request
  top_->cm_ack_i = 0;
  if (top_->cm_req_o && top_->rst_ni) {
    if (cm_wait_ < 0) cm_wait_ = static_cast<int>(random_() % 4);
    if (cm_wait_ == 0) {
      top_->cm_ack_i = 1;
      top_->cm_rdata_i = memory_[top_->cm_addr_o];
    }
    cm_wait_--;
  } else {
    cm_wait_ = -1;
  }
  top_->eval();

  // Capture grant, combinational in the request cycle; the writer wins the port
  top_->cap_gnt_i = top_->cap_req_o && !write && top_->rst_ni;
  top_->eval();
  if (top_->cap_gnt_i) {
    const uint32_t address = top_->cap_addr_o;
    const uint64_t word = next_read_;
    if (address != word % kRingWords)
      error("capture read address " + std::to_string(address) + ", expected word " + std::to_string(word));
    else if (word >= written_)
      error("capture read word " + std::to_string(word) + " before the writer wrote it");
    else if (ring_index_[address] != static_cast<int64_t>(word))
      error("capture read word " + std::to_string(word) + " after the writer overwrote it");
    next_read_++;
    returns_.push_back({cycle_ + kReadLatency, address});
  }
  if (write) {
    const msl::model::RingWord& word = (*stream_)[written_];
    if (word.index != written_) error("stimulus word index gap");
    const uint32_t address = word.ring_address();
    ring_slots_[address] = word.slots;
    ring_blank_[address] = word.blank;
    ring_index_[address] = static_cast<int64_t>(word.index);
    written_++;
  }

  top_->contextp()->timeInc(1);
  top_->clk_i = 1;
  top_->eval();
  cycle_++;

  if (top_->done_o) done_count_++;
}

uint32_t Bench::access(bool write, uint32_t address, uint32_t data, bool* error_response) {
  top_->reg_req_valid_i = 1;
  top_->reg_write_i = write;
  top_->reg_addr_i = address;
  top_->reg_wdata_i = data;
  step();
  top_->reg_req_valid_i = 0;
  for (int wait = 1; wait <= 15; wait++) {
    if (top_->reg_rsp_valid_o) {
      if (wait != 1) error("register response " + std::to_string(wait) + " cycles after the request");
      const uint32_t value = top_->reg_rdata_o;
      if (error_response) *error_response = top_->reg_error_o;
      else if (top_->reg_error_o) error("register access to " + std::to_string(address) + " answered with error");
      step();
      if (top_->reg_rsp_valid_o) error("second register response");
      return value;
    }
    step();
  }
  error("no register response within 15 cycles");
  return 0;
}

bool Bench::run(Trial& trial, AcqOutcome* seen, uint64_t* cycles) {
  using namespace msl::model;
  reset(trial);

  // Writer fills the ring up to a point past the snapshot start
  const uint64_t first_word = trial.expected.start_sample / kSamplesPerWord;
  next_read_ = first_word;
  writer_on_ = true;
  while (written_ < first_word + kWordsAhead) step();

  // Settings, then START
  const AcqSettings& settings = trial.settings;
  access(true, kAcqCode, settings.code, nullptr);
  access(true, kAcqCenterFreq, static_cast<uint32_t>(settings.center_freq), nullptr);
  access(true, kAcqBinStep, settings.bin_step, nullptr);
  access(true, kAcqSearch, settings.search_word(), nullptr);
  access(true, kAcqSnapshotLo, static_cast<uint32_t>(settings.snapshot), nullptr);
  access(true, kAcqSnapshotHi, static_cast<uint32_t>(settings.snapshot >> 32), nullptr);
  access(true, kAcqThreshold, settings.threshold, nullptr);
  access(true, kAcqHandoffChan, settings.handoff_chan, nullptr);
  access(true, kAcqCodeFreq, settings.code_freq, nullptr);
  access(true, kAcqRequant, settings.requant, nullptr);
  handoff_refuse_ = trial.handoff_refuse;
  const uint64_t start = cycle_;
  done_count_ = 0;
  access(true, kAcqCtrl, settings.ctrl_word(true), nullptr);
  if (!(access(false, kAcqCtrl, 0, nullptr) & kAcqCtrlBusy)) error("BUSY not set after START");

  // Run to DONE, taking or refusing the hand-off on the way
  const uint64_t limit = 8ull * settings.bins * settings.coherent_ms * settings.dwells * kAcqHalfChips * 4 + 200000;
  AcqHandoff offered;
  while (done_count_ == 0 && cycle_ - start < limit) {
    if (top_->handoff_valid_o && handoff_stage_ == 0) {
      handoff_seen_ = true;
      offered.channel = top_->handoff_chan_o;
      offered.code_source = top_->handoff_source_o;
      offered.code_slot = top_->handoff_slot_o;
      offered.seeds = top_->handoff_seed1_o | static_cast<uint32_t>(top_->handoff_seed2_o) << 10;
      offered.start_block = top_->handoff_block_o;
      offered.code_chip = top_->handoff_chip_o;
      offered.code_frac = top_->handoff_frac_o;
      offered.carr_freq = static_cast<int32_t>(top_->handoff_carr_freq_o);
      offered.code_freq = top_->handoff_code_freq_o;
      const uint64_t writer_block = written_ * kSamplesPerWord / kSamplesPerBlock;
      if (offered.start_block < writer_block || offered.start_block > writer_block + 1)
        error("hand-off start block " + std::to_string(offered.start_block) + " with the writer in block " +
              std::to_string(writer_block));
      top_->handoff_ready_i = 1;
      handoff_stage_ = 1;
      handoff_cycle_ = cycle_;
      step();
      top_->handoff_ready_i = 0;
      continue;
    }
    if (handoff_stage_ == 1 && cycle_ - handoff_cycle_ >= 6) {
      top_->handoff_done_i = 1;
      top_->handoff_refused_i = handoff_refuse_;
      step();
      top_->handoff_done_i = 0;
      top_->handoff_refused_i = 0;
      handoff_stage_ = 2;
      continue;
    }
    step();
  }
  *cycles = cycle_ - start;
  if (done_count_ == 0) {
    error("no done within " + std::to_string(limit) + " cycles");
    return false;
  }
  for (int k = 0; k < 4; k++) step();
  if (done_count_ != 1) error("done_o pulsed " + std::to_string(done_count_) + " times");

  // Result registers against the model
  uint32_t extra = 0;
  if (trial.expected.found && settings.handoff)
    extra = handoff_refuse_ ? kAcqStatusHandoffRefused : kAcqStatusHandedOff;
  bool same = true;
  for (const AcqRegister& entry : acq_result_registers(trial.expected, extra)) {
    const uint32_t value = access(false, entry.address, 0, nullptr);
    if (value != entry.value) {
      error(std::string(entry.name) + " reads " + std::to_string(value) + ", model " + std::to_string(entry.value));
      same = false;
    }
  }
  if (access(false, kAcqCtrl, 0, nullptr) & kAcqCtrlBusy) error("BUSY still set after DONE");

  // Hand-off fields against the model, for the start block the engine chose
  const bool wanted = trial.expected.found && settings.handoff;
  if (handoff_seen_ != wanted) {
    error(std::string("hand-off ") + (handoff_seen_ ? "offered" : "missing"));
    same = false;
  }
  if (handoff_seen_ && wanted) {
    const AcqHandoff model_handoff = acq_handoff(settings, trial.expected, offered.start_block);
    const uint32_t block = access(false, kAcqHandoffBlock, 0, nullptr);
    if (block != static_cast<uint32_t>(offered.start_block)) error("ACQ_HANDOFF_BLOCK differs from the offered block");
    if (offered.channel != model_handoff.channel || offered.code_source != model_handoff.code_source ||
        offered.code_slot != model_handoff.code_slot || offered.seeds != model_handoff.seeds ||
        offered.code_chip != model_handoff.code_chip || offered.code_frac != model_handoff.code_frac ||
        offered.carr_freq != model_handoff.carr_freq || offered.code_freq != model_handoff.code_freq) {
      char text[300];
      std::snprintf(text, sizeof(text),
                    "hand-off chan %d chip %u frac 0x%08x carr %d code %u seeds 0x%05x, model chan %d chip %u frac "
                    "0x%08x carr %d code %u seeds 0x%05x",
                    offered.channel, offered.code_chip, offered.code_frac, offered.carr_freq, offered.code_freq,
                    offered.seeds, model_handoff.channel, model_handoff.code_chip, model_handoff.code_frac,
                    model_handoff.carr_freq, model_handoff.code_freq, model_handoff.seeds);
      error(text);
      same = false;
    }
  }

  // What the engine reported, for the truth check
  *seen = trial.expected;
  const uint32_t phases = access(false, kAcqPeakPhase, 0, nullptr);
  const uint32_t bins = access(false, kAcqPeakBin, 0, nullptr);
  seen->peak_phase = phases & 0x7FF;
  seen->peak_bin = bins & 0x3F;
  return same;
}

bool plus_arg(int argc, char** argv, const char* name, std::string* value) {
  const size_t length = std::strlen(name);
  for (int index = 1; index < argc; index++) {
    if (argv[index][0] == '+' && std::strncmp(argv[index] + 1, name, length) == 0 && argv[index][1 + length] == '=') {
      *value = argv[index] + 2 + length;
      return true;
    }
  }
  return false;
}

Trial make_trial(const Options& options, uint64_t seed) {
  using namespace msl;
  Trial trial;
  trial.seed = seed;

  // Search grid around 0 Hz with the reset bin step; the Doppler lies between the outer bin centres
  AcqSettings& settings = trial.settings;
  settings.bins = static_cast<uint32_t>(options.bins);
  settings.coherent_ms = options.coherent;
  settings.dwells = options.dwells;
  settings.requant = options.requant;
  const double step_hz = settings.bin_step / 256.0;
  const double lowest = model::acq_bin_offset(settings.bins, 0) * step_hz;
  const double highest = model::acq_bin_offset(settings.bins, settings.bins - 1) * step_hz;
  trial.satellite = synth::trial_satellite(seed, options.cn0_dbhz, lowest, highest);

  // Full scale: a noiseless constant signal at 45 degrees against an all-zero code-memory slot
  if (options.full_scale) {
    trial.satellite.code = std::vector<uint8_t>(1023, 0);
    trial.satellite.cn0_dbhz = 120;
    trial.satellite.doppler_hz = 0;
    trial.satellite.carrier_phase_cycles = 0.125;
    trial.satellite.data = false;
  }

  // Even seeds take the code from a code-memory slot, odd seeds from the LFSRs
  if (seed % 2 == 0) {
    const uint32_t slot = static_cast<uint32_t>(seed / 2 % 16);
    model::store_code(&trial.global.code_memory, slot, synth::ca_code(trial.satellite.prn));
    settings.code = model::AcqSettings::code_word(0, 1, slot);
  } else {
    settings.code = model::AcqSettings::code_word(model::ca_seeds(trial.satellite.prn), 0, 0);
  }
  if (options.full_scale) {
    settings.code = model::AcqSettings::code_word(0, 1, 2);
    settings.requant = 1;
  }
  settings.center_freq = 0;
  settings.handoff = !options.full_scale;
  settings.handoff_chan = static_cast<uint32_t>(seed % 64);
  trial.handoff_refuse = seed % 4 == 3;

  // Snapshot start on a random word a few blocks into the stream
  std::mt19937_64 random(seed * 7 + 3);
  settings.snapshot = (3 * 1024 + 16 * (random() % 64)) & ~uint64_t{15};
  const size_t milliseconds = settings.coherent_ms * settings.dwells;
  const size_t samples = settings.snapshot + static_cast<size_t>(options.rate_hz * 1e-3 * (milliseconds + 1)) +
                         kWordsAhead * 16 + 4096;

  synth::Config config;
  config.format = synth::Format::kComplex2;
  config.sample_rate_hz = options.rate_hz;
  config.seed = seed;
  config.noise = !options.full_scale;
  config.satellites = {trial.satellite};
  const synth::Output output = synth::synthesize(config, samples);
  std::vector<model::PinSample> pins(samples);
  for (size_t n = 0; n < samples; n++) pins[n] = {output.data[n], output.blank[n] != 0};
  trial.global.fe_cfg = model::kFormatComplex2;
  trial.global.fe_rate_k = model::fe_rate_k_from_rate(options.rate_hz);
  model::FrontEnd front_end(trial.global);
  front_end.push(pins.data(), pins.size());
  trial.words = front_end.words();

  trial.expected = model::run_acquisition(trial.global, settings, model::SampleStore(trial.words), settings.snapshot);
  trial.truth = synth::acq_truth(trial.satellite, options.rate_hz, settings.snapshot);
  int best = 0;
  for (uint32_t bin = 1; bin < settings.bins; bin++) {
    const double distance = std::fabs(model::acq_bin_freq(settings, bin) / 256.0 - trial.truth.doppler_hz);
    if (distance < std::fabs(model::acq_bin_freq(settings, best) / 256.0 - trial.truth.doppler_hz)) best = bin;
  }
  trial.truth_bin = static_cast<uint32_t>(best);
  return trial;
}

struct Tally {
  int passed = 0;
  int failed = 0;
  int hits = 0;
  int near = 0;
};

// Trials index, index + jobs, ... of the run
Tally run_share(const Options& options, int job, int jobs) {
  Tally tally;
  Bench bench(options);
  for (int index = job; index < options.trials; index += jobs) {
    const uint64_t seed = options.first_seed + static_cast<uint64_t>(index);
    Options split = options;
    if (options.full_scale) {
      split.coherent = index % 2 ? 20 : 1;
      split.dwells = index % 2 ? 1 : 20;
    }
    Trial trial = make_trial(split, seed);
    if (options.full_scale) {
      const uint64_t bound = 40920ull * 40920ull * 90ull;
      const uint64_t wanted = split.coherent == 20 ? bound : 20ull * (18414ull * 18414ull + 6138ull * 6138ull);
      const bool at_bound = trial.expected.error == 0 && trial.expected.peak == wanted;
      at_bound ? tally.passed++ : tally.failed++;
      std::printf("full scale %u ms x %u: model peak %llu, expected %llu (2^38 is %llu)\n", split.coherent, split.dwells,
                  static_cast<unsigned long long>(trial.expected.peak), static_cast<unsigned long long>(wanted),
                  1ull << 38);
    }
    if (trial.expected.error) {
      std::printf("trial %llu: model capture error %u\n", static_cast<unsigned long long>(seed), trial.expected.error);
      tally.failed++;
      continue;
    }
    AcqOutcome seen;
    uint64_t cycles = 0;
    const int errors_before = bench.errors();
    const bool same = bench.run(trial, &seen, &cycles) && bench.errors() == errors_before;
    same ? tally.passed++ : tally.failed++;

    const bool phase_ok = msl::synth::code_distance(seen.peak_phase / 2.0, trial.truth.code_chips) <= 0.5;
    const bool hit = phase_ok && seen.peak_bin == trial.truth_bin;
    tally.hits += hit;
    tally.near += phase_ok && std::abs(static_cast<int>(seen.peak_bin) - static_cast<int>(trial.truth_bin)) <= 1;
    std::printf("trial seed %llu: %s, truth PRN %d bin %u (%.1f Hz) phase %.3f chips, result bin %u phase %.1f chips, "
                "peak %llu second %llu, %llu cycles, %s\n",
                static_cast<unsigned long long>(seed), options.full_scale ? "full scale" : hit ? "found" : "MISS", trial.truth.prn, trial.truth_bin,
                trial.truth.doppler_hz, trial.truth.code_chips, seen.peak_bin, seen.peak_phase / 2.0,
                static_cast<unsigned long long>(trial.expected.peak), static_cast<unsigned long long>(trial.expected.second),
                static_cast<unsigned long long>(cycles), same ? "bit-exact with the model" : "DIFFERS from the model");
    std::fflush(stdout);
  }
  return tally;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options options;
  std::string value;
  if (plus_arg(argc, argv, "trials", &value)) options.trials = std::atoi(value.c_str());
  if (plus_arg(argc, argv, "bins", &value)) options.bins = std::atoi(value.c_str());
  if (plus_arg(argc, argv, "seed", &value)) options.first_seed = std::strtoull(value.c_str(), nullptr, 0);
  if (plus_arg(argc, argv, "requant", &value)) options.requant = static_cast<uint32_t>(std::atoi(value.c_str()));
  if (plus_arg(argc, argv, "coherent", &value)) options.coherent = static_cast<uint32_t>(std::atoi(value.c_str()));
  if (plus_arg(argc, argv, "dwells", &value)) options.dwells = static_cast<uint32_t>(std::atoi(value.c_str()));
  if (plus_arg(argc, argv, "cn0", &value)) options.cn0_dbhz = std::atof(value.c_str());
  for (int index = 1; index < argc; index++)
    if (std::strcmp(argv[index], "+full_scale") == 0) options.full_scale = true;
  int jobs = 1;
  if (plus_arg(argc, argv, "jobs", &value)) jobs = std::max(1, std::atoi(value.c_str()));

  // Each job is a child process with its own model of the engine; the parent adds up their tallies
  Tally total;
  std::vector<std::pair<pid_t, int>> children;
  for (int job = 0; job < jobs && jobs > 1; job++) {
    int pipe_ends[2];
    if (pipe(pipe_ends) != 0) return 2;
    const pid_t child = fork();
    if (child == 0) {
      close(pipe_ends[0]);
      const Tally tally = run_share(options, job, jobs);
      if (write(pipe_ends[1], &tally, sizeof(tally)) != static_cast<ssize_t>(sizeof(tally))) _exit(2);
      _exit(0);
    }
    close(pipe_ends[1]);
    children.push_back({child, pipe_ends[0]});
  }
  if (jobs == 1) total = run_share(options, 0, 1);
  for (const auto& [child, pipe_end] : children) {
    Tally tally;
    int status = 0;
    const bool got = read(pipe_end, &tally, sizeof(tally)) == static_cast<ssize_t>(sizeof(tally));
    waitpid(child, &status, 0);
    close(pipe_end);
    if (!got || !WIFEXITED(status) || WEXITSTATUS(status) != 0) {
      std::printf("trial job %d ended without its tally\n", static_cast<int>(child));
      total.failed++;
      continue;
    }
    total.passed += tally.passed;
    total.failed += tally.failed;
    total.hits += tally.hits;
    total.near += tally.near;
  }

  // At least 95% must find the right bin and a phase within half a chip
  if (!options.full_scale) {
    const bool rate_ok = total.hits * 100 >= 95 * options.trials;
    rate_ok ? total.passed++ : total.failed++;
  }
  std::printf("%d of %d trials found the right bin and phase, %d within one bin (%d bins, %u ms x %u dwells, %.0f dB-Hz)\n",
              total.hits, options.trials, total.near, options.bins, options.coherent, options.dwells, options.cn0_dbhz);
  std::printf("%d passed, %d failed\n", total.passed, total.failed);
  return total.failed == 0 ? 0 : 1;
}
