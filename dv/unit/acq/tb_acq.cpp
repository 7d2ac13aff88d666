// Acquisition unit testbench: ring, code memory and host models around msl_acq, with expected
// values from acq_ref.h
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_acq_top.h"
#include "acq_ref.h"
#include "verilated.h"

namespace {

constexpr int kRingWords = 4096;
constexpr int kReadLatency = 2;
constexpr int kAbortBound = 8;

// Register map
constexpr uint32_t kCtrl = 0x0400, kCode = 0x0404, kCenter = 0x0408, kStep = 0x040C,
                   kSearch = 0x0410, kSnapLo = 0x0414, kSnapHi = 0x0418, kThreshold = 0x041C,
                   kHandoffChan = 0x0420, kCodeFreq = 0x0424, kRequant = 0x0428,
                   kHandoffBlock = 0x042C, kPeakLo = 0x0430, kPeakHi = 0x0434,
                   kPeakPhase = 0x0438, kPeakBin = 0x043C, kSecondLo = 0x0440,
                   kSecondHi = 0x0444, kStatus = 0x0448, kCycles = 0x044C, kStartLo = 0x0450,
                   kStartHi = 0x0454;
constexpr uint32_t kStart = 1u << 0, kBusy = 1u << 1, kHandoff = 1u << 3, kAbort = 1u << 4;
constexpr uint32_t kDone = 1u << 0, kFound = 1u << 1, kHandedOff = 1u << 2,
                   kHandoffRefused = 1u << 3, kStartRefused = 1u << 4;

uint32_t status_error(uint32_t status) { return (status >> 5) & 7u; }

// Synthesized front-end stream: one PRN at a code phase and Doppler, plus noise
struct Signal {
  double fs = 16.0e6;
  double freq = 4.0e6;     // carrier at the front end, IF plus Doppler
  double chip0 = 100.25;   // code phase in chips at sample 0
  double amplitude = 0.5;  // against unit noise
  uint32_t format = 1;
  std::vector<int> code;
  uint32_t seed = 1;
  bool blank_some = false;
};

class Stream {
 public:
  Stream(const Signal& signal, size_t words) : slots_(words), blank_(words) {
    std::mt19937 rng(signal.seed);
    std::normal_distribution<double> noise(0.0, 1.0);
    const double pi = std::acos(-1.0);
    for (size_t w = 0; w < words; w++) {
      uint64_t slots = 0;
      for (int k = 0; k < 16; k++) {
        double t = static_cast<double>(w * 16 + k);
        double chips = signal.chip0 + t * 1.023e6 / signal.fs;
        int chip = static_cast<int>(std::fmod(chips, 1023.0));
        double value = signal.code[chip] ? -signal.amplitude : signal.amplitude;
        double phase = 2.0 * pi * signal.freq * t / signal.fs;
        double x = value * std::cos(phase) + noise(rng);
        double y = value * std::sin(phase) + noise(rng);
        uint32_t nibble = 0;
        if (signal.format == 0) {
          nibble = (x < 0 ? 8u : 0u);
        } else {
          nibble = (x < 0 ? 8u : 0u) | (std::fabs(x) > 1.0 ? 4u : 0u);
          if (signal.format >= 2) {
            nibble |= (y < 0 ? 2u : 0u) | (std::fabs(y) > 1.0 ? 1u : 0u);
          }
        }
        slots |= static_cast<uint64_t>(nibble) << (4 * k);
      }
      slots_[w] = slots;
      blank_[w] = (signal.blank_some && (w % 97 == 5)) ? 0x0Fu : 0u;
    }
  }

  uint64_t slots(uint64_t w) const { return slots_[w % slots_.size()]; }
  uint8_t blank(uint64_t w) const { return blank_[w % blank_.size()]; }

  void sample(uint64_t index, uint32_t& slot, bool& blanked) const {
    uint64_t w = index / 16;
    int k = static_cast<int>(index % 16);
    slot = static_cast<uint32_t>((slots(w) >> (4 * k)) & 0xFu);
    blanked = ((blank(w) >> (k / 2)) & 1u) != 0;
  }

 private:
  std::vector<uint64_t> slots_;
  std::vector<uint8_t> blank_;
};

class Bench {
 public:
  Bench() : top_(std::make_unique<Vtb_acq_top>()), memory_(256) {
    std::mt19937_64 rng(7);
    for (auto& word : memory_) word = rng();
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->format_i = 1;
    top_->rate_k_i = 0x08637BD0u;
    top_->taps1_i = 0x204;
    top_->taps2_i = 0x3A6;
    top_->stages1_i = 10;
    top_->stages2_i = 10;
    top_->length_i = 1023;
    top_->stream_break_i = 0;
    top_->clearing_i = 0;
    top_->reg_req_valid_i = 0;
    top_->handoff_ready_i = 0;
    top_->handoff_done_i = 0;
    top_->handoff_refused_i = 0;
    drive_time_base();
    for (int i = 0; i < 5; i++) tick();
    top_->rst_ni = 1;
    for (int i = 0; i < 3; i++) tick();
  }

  Vtb_acq_top& top() { return *top_; }
  std::vector<uint64_t>& memory() { return memory_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t written() const { return written_; }

  void set_stream(const Stream* stream, uint64_t written, int word_period) {
    stream_ = stream;
    written_ = written;
    word_period_ = word_period;
    drive_time_base();
  }

  void set_writer_running(bool running) { writer_running_ = running; }
  void set_refuse_handoff(bool refuse) { refuse_handoff_ = refuse; }
  void set_handoff_delays(int take, int answer) {
    handoff_take_ = take;
    handoff_answer_delay_ = answer;
  }

  void tick() {
    // Writer takes the ring port in its cycle
    bool write_now = false;
    if (writer_running_ && word_period_ > 0 && ++writer_count_ >= word_period_) {
      writer_count_ = 0;
      write_now = true;
    }

    // Ring port
    top_->cap_gnt_i = top_->cap_req_o && !write_now;
    top_->cap_valid_i = 0;
    if (!ring_pipe_.empty() && ring_pipe_.front().due == cycle_) {
      uint64_t w = ring_pipe_.front().word;
      ring_pipe_.pop_front();
      top_->cap_valid_i = 1;
      top_->cap_slots_i = stream_ ? stream_->slots(w) : 0;
      top_->cap_blank_i = stream_ ? stream_->blank(w) : 0;
    }
    if (top_->cap_gnt_i) {
      uint32_t addr = top_->cap_addr_o;
      uint64_t last = written_ - 1;
      uint64_t word = last - ((last - addr) % kRingWords);
      ring_pipe_.push_back({cycle_ + kReadLatency, word});
      if (word >= written_) reads_unwritten_++;
    }

    // Code memory, acknowledged two cycles after the request
    top_->cm_ack_i = 0;
    if (top_->cm_req_o) {
      if (cm_wait_ < 0) {
        cm_wait_ = 2;
      } else if (cm_wait_ == 0) {
        top_->cm_ack_i = 1;
        top_->cm_rdata_i = memory_[top_->cm_addr_o];
        cm_wait_ = -1;
      } else {
        cm_wait_--;
      }
    }

    // Hand-off: taken after three cycles, answered four cycles later unless set otherwise
    top_->handoff_ready_i = 0;
    top_->handoff_done_i = 0;
    top_->handoff_refused_i = 0;
    if (top_->handoff_valid_o) {
      if (++handoff_wait_ >= handoff_take_) {
        top_->handoff_ready_i = 1;
        handoff_wait_ = 0;
        handoff_answer_ = handoff_answer_delay_;
        handoffs_++;
        handoff_seen_ = {top_->handoff_chan_o,  top_->handoff_source_o, top_->handoff_slot_o,
                         top_->handoff_seed1_o, top_->handoff_seed2_o,  top_->handoff_block_o,
                         top_->handoff_chip_o,  top_->handoff_frac_o,   top_->handoff_carr_freq_o,
                         top_->handoff_code_freq_o};
      }
    } else if (handoff_answer_ > 0 && --handoff_answer_ == 0) {
      top_->handoff_done_i = 1;
      top_->handoff_refused_i = refuse_handoff_;
    }

    // Inputs settle with the clock low, so the clock gate's latch sees them
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    cycle_++;
    if (top_->done_o) done_events_++;
    if (write_now) {
      written_++;
      drive_time_base();
    }
  }

  void drive_time_base() {
    top_->sample_index_i = written_ * 16;
    top_->write_block_i = static_cast<uint32_t>(written_ / 64);
    top_->stream_start_block_i = 0;
  }

  // One register access; returns the response cycle count after the request
  uint32_t access(bool write, uint32_t addr, uint32_t data, bool* error = nullptr) {
    top_->reg_req_valid_i = 1;
    top_->reg_write_i = write;
    top_->reg_addr_i = addr;
    top_->reg_wdata_i = data;
    tick();
    top_->reg_req_valid_i = 0;
    int waited = 0;
    while (!top_->reg_rsp_valid_o) {
      tick();
      if (++waited > 15) {
        std::printf("register access to 0x%04x got no response\n", addr);
        break;
      }
    }
    if (error) *error = top_->reg_error_o;
    uint32_t value = top_->reg_rdata_o;
    tick();
    return value;
  }

  uint32_t read(uint32_t addr, bool* error = nullptr) { return access(false, addr, 0, error); }
  bool write(uint32_t addr, uint32_t data) {
    bool error = false;
    access(true, addr, data, &error);
    return !error;
  }

  // Runs until ACQ_STATUS.DONE or a cycle limit
  // Waits for the next ACQ_DONE event not yet consumed, which may have come already
  bool wait_done(uint64_t limit) {
    uint64_t end = cycle_ + limit;
    while (done_events_ == consumed_ && cycle_ < end) {
      tick();
    }
    if (done_events_ == consumed_) return false;
    consumed_ = done_events_;
    tick();
    return true;
  }

  uint64_t done_events() const { return done_events_; }
  int handoffs() const { return handoffs_; }
  int reads_unwritten() const { return reads_unwritten_; }

  struct HandoffSeen {
    uint32_t chan, source, slot, seed1, seed2, block, chip, frac, carr_freq, code_freq;
  };
  const HandoffSeen& handoff_seen() const { return handoff_seen_; }

 private:
  struct RingRead {
    uint64_t due;
    uint64_t word;
  };

  std::unique_ptr<Vtb_acq_top> top_;
  std::vector<uint64_t> memory_;
  const Stream* stream_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t written_ = 0;
  int word_period_ = 0;
  int writer_count_ = 0;
  bool writer_running_ = true;
  std::deque<RingRead> ring_pipe_;
  int cm_wait_ = -1;
  int handoff_wait_ = 0;
  int handoff_answer_ = 0;
  int handoff_take_ = 3;
  int handoff_answer_delay_ = 4;
  bool refuse_handoff_ = false;
  int handoffs_ = 0;
  uint64_t done_events_ = 0;
  uint64_t consumed_ = 0;
  int reads_unwritten_ = 0;
  HandoffSeen handoff_seen_{};
};

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

void program(Bench& bench, const acq_ref::Settings& s, uint64_t snapshot, bool handoff) {
  bench.top().format_i = s.format;
  bench.top().rate_k_i = s.rate_k;
  check(bench.write(kCode, s.seed1 | (s.seed2 << 10) | (s.source << 20) | (s.slot << 21)),
        "write ACQ_CODE");
  check(bench.write(kCenter, static_cast<uint32_t>(s.center)), "write ACQ_CENTER_FREQ");
  check(bench.write(kStep, s.step), "write ACQ_BIN_STEP");
  check(bench.write(kSearch, static_cast<uint32_t>(s.bins) | (s.coherent << 8) | (s.dwells << 16)),
        "write ACQ_SEARCH");
  check(bench.write(kSnapLo, static_cast<uint32_t>(snapshot)), "write ACQ_SNAPSHOT_LO");
  check(bench.write(kSnapHi, static_cast<uint32_t>(snapshot >> 32)), "write ACQ_SNAPSHOT_HI");
  check(bench.write(kThreshold, s.threshold), "write ACQ_THRESHOLD");
  check(bench.write(kHandoffChan, 5), "write ACQ_HANDOFF_CHAN");
  check(bench.write(kCodeFreq, s.code_freq), "write ACQ_CODE_FREQ");
  check(bench.write(kRequant, s.requant), "write ACQ_REQUANT");
  (void)handoff;
}

uint64_t read40(Bench& bench, uint32_t lo) {
  uint64_t low = bench.read(lo);
  uint64_t high = bench.read(lo + 4);
  return low | (high << 32);
}

uint32_t rate_k_of(double fs) { return static_cast<uint32_t>(std::llround(std::ldexp(1.0, 52) / fs)); }

enum class AbortAt { Never, Offer, Answer };

// A search against the reference, with result registers and the hand-off payload compared. An
// abort written while the hand-off is offered or waits for its answer must leave the search to
// end as if there were none.
void search_case(const std::string& name, acq_ref::Settings s, Signal signal, bool handoff,
                 uint64_t cycle_limit, bool refuse = false, AbortAt abort_at = AbortAt::Never) {
  Bench bench;
  s.rate_k = rate_k_of(signal.fs);
  signal.code = s.source ? acq_ref::memory_code(s, bench.memory()) : acq_ref::lfsr_code(s);
  signal.format = s.format;
  int ms = s.coherent * s.dwells;
  size_t words = static_cast<size_t>(signal.fs * (ms + 3) * 1e-3 / 16) + 4200;
  Stream stream(signal, words);
  uint64_t written = static_cast<uint64_t>(signal.fs * 1e-3 / 16) * (ms > 2 ? 1 : ms) + 200;
  // Long snapshots follow a fast writer so that the run stays short
  int period = ms > 2 ? 16 : static_cast<int>(450e6 * 16 / signal.fs);
  bench.set_stream(&stream, written, period);
  bench.set_refuse_handoff(refuse);
  uint64_t s0 = 64 * 16;
  program(bench, s, s0, handoff);
  uint64_t start_cycle = bench.cycle();
  check(bench.write(kCtrl, kStart | (handoff ? kHandoff : 0)), name + ": start");
  check((bench.read(kCtrl) & kBusy) != 0, name + ": BUSY after start");

  // Abort during the hand-off
  if (abort_at != AbortAt::Never) {
    bench.set_handoff_delays(abort_at == AbortAt::Offer ? 300 : 3,
                             abort_at == AbortAt::Answer ? 300 : 4);
    uint64_t end = bench.cycle() + cycle_limit;
    auto reached = [&] {
      return abort_at == AbortAt::Offer ? bench.top().handoff_valid_o != 0
                                        : bench.handoffs() == 1;
    };
    while (!reached() && bench.done_events() == 0 && bench.cycle() < end) bench.tick();
    check(reached(), name + ": hand-off reached before the abort");
    for (int i = 0; i < 20; i++) bench.tick();
    check(bench.write(kCtrl, kAbort), name + ": abort");
    for (int i = 0; i < 20; i++) bench.tick();
    check(bench.done_events() == 0 && (bench.read(kCtrl) & kBusy) != 0,
          name + ": still busy after the abort");
    if (abort_at == AbortAt::Offer) {
      check(bench.top().handoff_valid_o && bench.handoffs() == 0,
            name + ": offer still up after the abort");
    }
  }
  bool done = bench.wait_done(cycle_limit);
  check(done, name + ": search ends within " + std::to_string(cycle_limit) + " cycles");
  if (!done) return;

  std::vector<int> qi, qq;
  acq_ref::capture(
      s, s0, [&](uint64_t i, uint32_t& slot, bool& blanked) { stream.sample(i, slot, blanked); },
      qi, qq);
  acq_ref::Result r = acq_ref::search(s, signal.code, qi, qq);

  uint32_t status = bench.read(kStatus);
  check(status_error(status) == 0, name + ": no error");
  check((status & kDone) != 0, name + ": DONE");
  check(((status & kFound) != 0) == r.found, name + ": FOUND");
  uint64_t peak = read40(bench, kPeakLo), second = read40(bench, kSecondLo);
  uint32_t phases = bench.read(kPeakPhase), bins = bench.read(kPeakBin);
  check(peak == r.peak.value, name + ": peak value");
  check(second == r.second.value, name + ": second value");
  check((phases & 0x7FF) == static_cast<uint32_t>(r.peak.phase), name + ": peak phase");
  check(((phases >> 16) & 0x7FF) == static_cast<uint32_t>(r.second.phase),
        name + ": second phase");
  check((bins & 0x3F) == static_cast<uint32_t>(r.peak.bin), name + ": peak bin");
  check(((bins >> 16) & 0x3F) == static_cast<uint32_t>(r.second.bin), name + ": second bin");
  check(read40(bench, kStartLo) == s0, name + ": ACQ_START");
  uint32_t cycles = bench.read(kCycles);
  check(cycles > 0 && cycles <= bench.cycle() - start_cycle, name + ": ACQ_CYCLES in range");
  if (s.bins == 64 && ms == 1) {
    check(cycles <= 560000, name + ": cold search within 560,000 cycles");
  }
  std::printf("%s: peak %llu at %d bin %d, second %llu at %d bin %d, found %d, %u cycles\n",
              name.c_str(), static_cast<unsigned long long>(peak), phases & 0x7FF, bins & 0x3F,
              static_cast<unsigned long long>(second), (phases >> 16) & 0x7FF, (bins >> 16) & 0x3F,
              (status & kFound) ? 1 : 0, cycles);
  if (peak != r.peak.value || (phases & 0x7FF) != static_cast<uint32_t>(r.peak.phase)) {
    std::printf("  expected peak %llu at %d bin %d, second %llu at %d bin %d\n",
                static_cast<unsigned long long>(r.peak.value), r.peak.phase, r.peak.bin,
                static_cast<unsigned long long>(r.second.value), r.second.phase, r.second.bin);
  }

  if (handoff && r.found) {
    check(bench.handoffs() == 1, name + ": one hand-off offered");
    check(((status & kHandedOff) != 0) == !refuse, name + ": HANDED_OFF");
    check(((status & kHandoffRefused) != 0) == refuse, name + ": HANDOFF_REFUSED");
    const auto& seen = bench.handoff_seen();
    check(bench.read(kHandoffBlock) == seen.block, name + ": ACQ_HANDOFF_BLOCK");
    acq_ref::Handoff expect = acq_ref::handoff(s, r, s0, seen.block);
    check(seen.chan == 5, name + ": hand-off channel");
    check(seen.seed1 == s.seed1 && seen.seed2 == s.seed2 && seen.source == s.source &&
              seen.slot == s.slot,
          name + ": hand-off code");
    check(seen.chip == expect.chip && seen.frac == expect.frac, name + ": hand-off code phase");
    check(seen.carr_freq == expect.carr_freq, name + ": hand-off carrier frequency");
    check(seen.code_freq == s.code_freq, name + ": hand-off code frequency");
  } else {
    check(bench.handoffs() == 0, name + ": no hand-off");
  }
  check(bench.reads_unwritten() == 0, name + ": capture read only written words");
  for (int i = 0; i < 200; i++) bench.tick();
  check(bench.done_events() == 1, name + ": one ACQ_DONE event");
}

void control_cases() {
  Signal signal;
  acq_ref::Settings s;
  s.bins = 2;
  signal.code = acq_ref::lfsr_code(s);
  Stream stream(signal, 8000);

  // Start while busy is refused and the search carries on
  {
    Bench bench;
    bench.set_stream(&stream, 3000, 28);
    program(bench, s, 1024, false);
    check(bench.write(kCtrl, kStart), "busy: first start");
    for (int i = 0; i < 100; i++) bench.tick();
    check(bench.write(kCtrl, kStart), "busy: second start answered OKAY");
    uint32_t status = bench.read(kStatus);
    check((status & kStartRefused) != 0, "busy: START_REFUSED set");
    check((bench.read(kCtrl) & kBusy) != 0, "busy: still BUSY");
    check(!bench.write(kSearch, 0x00010101), "busy: settings refused with an error");
    check(bench.wait_done(200000), "busy: first search ends");
    status = bench.read(kStatus);
    check(status_error(status) == 0 && (status & kDone), "busy: first search completes");
    check((status & kStartRefused) != 0, "busy: START_REFUSED kept to the end");
    check(bench.done_events() == 1, "busy: one ACQ_DONE event");
    check(bench.write(kCtrl, kStart), "busy: start after done");
    status = bench.read(kStatus);
    check((status & (kStartRefused | kDone)) == 0, "busy: accepted start clears status");
  }

  // Abort in every phase leaves the engine idle within the bound
  for (int delay : {3, 40, 2500, 9000, 15000}) {
    Bench bench;
    bench.set_stream(&stream, 3000, 28);
    program(bench, s, 1024, false);
    check(bench.write(kCtrl, kStart), "abort: start");
    for (int i = 0; i < delay; i++) bench.tick();
    if (!(bench.read(kCtrl) & kBusy)) {
      check(false, "abort: still busy after " + std::to_string(delay));
      continue;
    }
    Vtb_acq_top& top = bench.top();
    top.reg_req_valid_i = 1;
    top.reg_write_i = 1;
    top.reg_addr_i = kCtrl;
    top.reg_wdata_i = kAbort;
    bench.tick();
    top.reg_req_valid_i = 0;
    uint64_t events = bench.done_events();
    int cycles = 1;
    while (bench.done_events() == events && cycles < 100) {
      bench.tick();
      cycles++;
    }

    // The status register shows the event from the next cycle on
    bench.tick();
    cycles++;
    check(cycles <= kAbortBound, "abort after " + std::to_string(delay) + ": DONE within " +
                                     std::to_string(kAbortBound) + " cycles (" +
                                     std::to_string(cycles) + ")");
    uint32_t status = bench.read(kStatus);
    check(status_error(status) == 1 && (status & kDone),
          "abort: error ABORTED (status 0x" + std::to_string(status) + ")");
    check((bench.read(kCtrl) & kBusy) == 0, "abort: idle");
    for (int i = 0; i < 200; i++) bench.tick();
    check(bench.done_events() == events + 1, "abort: one ACQ_DONE event");
    check(!bench.top().cap_req_o && !bench.top().cm_req_o, "abort: no port request left");
  }

  // Abort while capture follows the writer, once at each cycle of a word period. Exactly one
  // abort stops capture in the cycle of a ring grant, and that word returns after the search has
  // ended, which the bench's ArrivalsOnOpenGate check sees.
  {
    const int period = 28;
    const uint64_t first_word = 3004;
    int on_grant = 0;
    for (int offset = 0; offset < period; offset++) {
      const std::string where = "abort on a grant, offset " + std::to_string(offset);
      Bench bench;
      bench.set_stream(&stream, 3000, period);
      program(bench, s, first_word * 16, false);
      check(bench.write(kCtrl, kStart), where + ": start");
      while (bench.written() < first_word + 10) bench.tick();
      for (int i = 0; i < offset; i++) bench.tick();
      check((bench.read(kCtrl) & kBusy) != 0, where + ": busy in capture");
      Vtb_acq_top& top = bench.top();
      top.reg_req_valid_i = 1;
      top.reg_write_i = 1;
      top.reg_addr_i = kCtrl;
      top.reg_wdata_i = kAbort;
      bench.tick();
      top.reg_req_valid_i = 0;
      bench.tick();
      on_grant += top.cap_gnt_i;
      check(bench.wait_done(kAbortBound), where + ": DONE");
      for (int i = 0; i < 20; i++) bench.tick();
      const uint32_t status = bench.read(kStatus);
      check(status_error(status) == 1 && (status & kDone),
            where + ": error ABORTED (status 0x" + std::to_string(status) + ")");
      check(!top.cap_req_o && !top.cm_req_o, where + ": no port request left");
    }
    check(on_grant == 1, "abort on a grant: " + std::to_string(on_grant) + " of " +
                             std::to_string(period) + " aborts met a grant");
  }

  // Restart at once after an abort in the multiply phase; the results of the aborted search's
  // increments must not reach the new one
  {
    Bench bench;
    bench.set_stream(&stream, 3000, 28);
    program(bench, s, 1024, false);
    Vtb_acq_top& top = bench.top();
    top.reg_req_valid_i = 1;
    top.reg_write_i = 1;
    top.reg_addr_i = kCtrl;
    top.reg_wdata_i = kStart;
    bench.tick();
    top.reg_wdata_i = kAbort;
    bench.tick();
    top.reg_wdata_i = kStart;
    bench.tick();
    bench.tick();
    top.reg_wdata_i = kStart;
    bench.tick();
    top.reg_req_valid_i = 0;
    check(bench.wait_done(50), "restart: aborted search ends");
    check(bench.wait_done(200000), "restart: new search ends");
    uint32_t status = bench.read(kStatus);
    check(status_error(status) == 0 && (status & kDone), "restart: new search without error");
    std::vector<int> qi, qq;
    acq_ref::capture(
        s, 1024,
        [&](uint64_t i, uint32_t& slot, bool& blanked) { stream.sample(i, slot, blanked); }, qi,
        qq);
    acq_ref::Result r = acq_ref::search(s, signal.code, qi, qq);
    check(read40(bench, kPeakLo) == r.peak.value && read40(bench, kSecondLo) == r.second.value,
          "restart: results match the reference");
  }

  // Stream break while capture waits for the writer
  {
    Bench bench;
    bench.set_stream(&stream, 3000, 28);
    program(bench, s, 0, false);
    check(bench.write(kCtrl, kStart), "break: start at the next block");
    for (int i = 0; i < 3000; i++) bench.tick();
    check((bench.read(kCtrl) & kBusy) != 0, "break: capture follows the writer");
    bench.top().stream_break_i = 1;
    bool done = bench.wait_done(50);
    bench.top().stream_break_i = 0;
    check(done, "break: search ends");
    uint32_t status = bench.read(kStatus);
    check(status_error(status) == 2, "break: error STREAM_BREAK");
    uint64_t start = read40(bench, kStartLo);
    check(start % 1024 == 0 && start >= 3000 * 16, "break: S0 at the next block");
  }

  // Start while the stream break flag is set
  {
    Bench bench;
    bench.set_stream(&stream, 3000, 28);
    program(bench, s, 1024, false);
    bench.top().stream_break_i = 1;
    check(bench.write(kCtrl, kStart), "break set: start");
    check(bench.wait_done(100), "break set: ends at once");
    check(status_error(bench.read(kStatus)) == 2, "break set: error STREAM_BREAK");
  }

  // Snapshot start overwritten in the ring
  {
    Bench bench;
    bench.set_stream(&stream, 6000, 28);
    program(bench, s, 16 * 64, false);
    check(bench.write(kCtrl, kStart), "overrun: start");
    check(bench.wait_done(200), "overrun: ends at once");
    check(status_error(bench.read(kStatus)) == 3, "overrun: error OVERRUN");
  }

  // Illegal settings
  for (uint32_t search : {0x00010100u, 0x00010141u, 0x00000101u, 0x00050501u}) {
    Bench bench;
    bench.set_stream(&stream, 3000, 28);
    check(bench.write(kSearch, search), "bad config: write ACQ_SEARCH");
    check(bench.write(kCtrl, kStart), "bad config: start");
    check(bench.wait_done(100), "bad config: ends at once");
    check(status_error(bench.read(kStatus)) == 4, "bad config: error BAD_CONFIG");
  }

  // Register map
  {
    Bench bench;
    bool error = false;
    bench.read(0x0458, &error);
    check(error, "regs: hole answers error");
    check(!bench.write(kPeakLo, 1), "regs: result write answers error");
    check(bench.read(kSearch) == 0x00010140u, "regs: ACQ_SEARCH reset");
    check(bench.read(kThreshold) == 0x180u, "regs: ACQ_THRESHOLD reset");
    check(bench.read(kCodeFreq) == 261888000u, "regs: ACQ_CODE_FREQ reset");
    check(bench.read(kRequant) == 12u, "regs: ACQ_REQUANT reset");
    check(bench.read(kStep) == 128000u, "regs: ACQ_BIN_STEP reset");
    check(bench.write(kSnapLo, 0x1234567F), "regs: write ACQ_SNAPSHOT_LO");
    check(bench.read(kSnapLo) == 0x12345670u, "regs: ACQ_SNAPSHOT_LO word aligned");
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  bool quick = false;
  for (int i = 1; i < argc; i++) {
    if (std::string(argv[i]) == "+quick") quick = true;
  }

  control_cases();

  acq_ref::Settings s;
  s.seed2 = 0x2A5;
  Signal signal;
  signal.fs = 16.0e6;
  signal.freq = 4.0e6 + 1000.0;
  signal.chip0 = 300.3;
  signal.amplitude = 0.6;

  // 2-bit real, four bins around the IF, with a hand-off
  s.format = 1;
  s.bins = 4;
  s.center = static_cast<int32_t>(4.0e6 * 256);
  s.step = 500 * 256;
  search_case("real2", s, signal, true, 200000);

  // Refused hand-off
  search_case("real2 refused", s, signal, true, 200000, true);

  // Aborts while the host holds the hand-off back, then before it answers
  search_case("real2 abort offered", s, signal, true, 200000, false, AbortAt::Offer);
  search_case("real2 abort answer", s, signal, true, 200000, false, AbortAt::Answer);

  // 1-bit real with blanking
  s.format = 0;
  s.requant = 6;
  signal.blank_some = true;
  search_case("real1", s, signal, false, 200000);
  signal.blank_some = false;

  // 2-bit complex, negative Doppler, code memory, two coherent ms and two dwells
  s.format = 2;
  s.requant = 16;
  s.source = 1;
  s.slot = 3;
  s.bins = 3;
  s.coherent = 2;
  s.dwells = 2;
  signal.freq = 4.0e6 - 700.0;
  search_case("complex2", s, signal, true, 600000);

  if (!quick) {
    // Cold search: 64 bins at 1 ms within the cycle budget, writer at 32 MHz
    acq_ref::Settings cold;
    cold.seed2 = 0x155;
    cold.format = 1;
    cold.bins = 64;
    cold.center = static_cast<int32_t>(4.0e6 * 256);
    Signal fast = signal;
    fast.fs = 32.0e6;
    fast.freq = 4.0e6 + 3000.0;
    fast.amplitude = 0.8;
    search_case("cold", cold, fast, false, 560000);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
