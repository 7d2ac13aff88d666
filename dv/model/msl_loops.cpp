// Tracking loops. Grid, windows, restarts, lock counters and mode control are shared by
// both arithmetics; the policies hold the record terms, discriminators, filters and C/N0.
#include "msl_loops.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace msl {
namespace model {

namespace {

constexpr int kGridLength = 20;
constexpr uint32_t kEpochMask = 0xFFFF;
constexpr int32_t kDivideLimit = 32767;
constexpr uint32_t kWindowMask = 0xFFFFFF;
constexpr int64_t kAidFactor = 10894;
constexpr double kCarrierToCode = 1540.0;

int64_t sat32(int64_t value) { return std::min<int64_t>(std::max<int64_t>(value, INT32_MIN), INT32_MAX); }

int32_t sign_extend24(uint32_t value) {
  value &= kWindowMask;
  return static_cast<int32_t>(value ^ 0x800000u) - 0x800000;
}

int bit_length(uint32_t value) {
  int length = 0;
  while (value) {
    ++length;
    value >>= 1;
  }
  return length;
}

uint16_t epoch_difference(uint32_t later, uint32_t earlier) { return static_cast<uint16_t>((later - earlier) & kEpochMask); }

}  // namespace

int32_t loop_divide(int64_t numerator, int64_t denominator) {
  if (denominator == 0) return 0;
  const int64_t magnitude = numerator < 0 ? -numerator : numerator;
  const int64_t quotient = std::min<int64_t>((magnitude << 15) / denominator, kDivideLimit);
  return static_cast<int32_t>(numerator < 0 ? -quotient : quotient);
}

uint32_t robertson(int32_t i, int32_t q) {
  const uint32_t a = static_cast<uint32_t>(std::abs(i));
  const uint32_t b = static_cast<uint32_t>(std::abs(q));
  return std::max(a, b) + (std::min(a, b) >> 2);
}

// Fixed point

struct FixedLoopPolicy {
  using Record = EpochRecord;
  using Doppler = int32_t;
  using Mu = uint32_t;

  struct Terms {
    uint32_t ae, al;
    int32_t pi, pq;
    int32_t ci, cq;
    int64_t cw;
  };
  struct Window {
    uint32_t se = 0, sl = 0;
    int32_t si = 0, sq = 0;
  };
  struct Cell {
    int64_t ni = 0, nq = 0, w = 0;
  };
  struct Prompt {
    int32_t i = 0, q = 0;
  };
  struct Discriminators {
    int32_t tau = 0, phi = 0, nu = 0;
  };
  struct Update {
    uint32_t carrier = 0;
    uint32_t code = 0;
  };

  static uint32_t epoch(const Record& record) { return record.epoch; }
  static uint32_t generation(const Record& record) { return record.generation; }
  static uint32_t track(const Record& record) { return record.track; }
  static bool cfg_changed(const Record& record) { return record.cfg_changed; }

  static Terms terms(const Record& record) {
    Terms terms;
    terms.ae = robertson(record.early_i, record.early_q);
    terms.al = robertson(record.late_i, record.late_q);
    terms.pi = record.prompt_i;
    terms.pq = record.prompt_q;
    terms.ci = std::clamp(record.prompt_i >> 3, -1024, 1023);
    terms.cq = std::clamp(record.prompt_q >> 3, -1024, 1023);
    terms.cw = static_cast<int64_t>(terms.ci) * terms.ci + static_cast<int64_t>(terms.cq) * terms.cq;
    return terms;
  }

  static Window window_of(const Terms& terms) {
    Window window;
    window.se = terms.ae & kWindowMask;
    window.sl = terms.al & kWindowMask;
    window.si = sign_extend24(static_cast<uint32_t>(terms.pi));
    window.sq = sign_extend24(static_cast<uint32_t>(terms.pq));
    return window;
  }

  static void add(Window* window, const Terms& terms) {
    window->se = (window->se + terms.ae) & kWindowMask;
    window->sl = (window->sl + terms.al) & kWindowMask;
    window->si = sign_extend24(static_cast<uint32_t>(window->si) + static_cast<uint32_t>(terms.pi));
    window->sq = sign_extend24(static_cast<uint32_t>(window->sq) + static_cast<uint32_t>(terms.pq));
  }

  static Cell cell_of(const Terms& terms) {
    Cell cell;
    cell.ni = terms.ci;
    cell.nq = terms.cq;
    cell.w = terms.cw;
    return cell;
  }

  static void add(Cell* cell, const Terms& terms) {
    cell->ni += terms.ci;
    cell->nq += terms.cq;
    cell->w += terms.cw;
  }

  static Prompt reduce(const Window& window) {
    const uint32_t v = ((window.si < 0 ? ~static_cast<uint32_t>(window.si) : static_cast<uint32_t>(window.si)) |
                        (window.sq < 0 ? ~static_cast<uint32_t>(window.sq) : static_cast<uint32_t>(window.sq))) &
                       kWindowMask;
    const int shift = std::max(0, bit_length(v) - 9);
    Prompt prompt;
    prompt.i = window.si >> shift;
    prompt.q = window.sq >> shift;
    return prompt;
  }

  static Discriminators discriminate(const Window& window, const Prompt& previous, const Prompt& current,
                                     bool nu_valid) {
    Discriminators result;
    const int64_t se = window.se;
    const int64_t sl = window.sl;
    result.tau = loop_divide(se - sl, se + sl);
    const int64_t si = window.si;
    const int64_t sq = window.sq;
    result.phi = loop_divide(si < 0 ? -sq : sq, std::llabs(si) + std::llabs(sq));
    if (nu_valid) {
      const int64_t cross = static_cast<int64_t>(previous.i) * current.q - static_cast<int64_t>(previous.q) * current.i;
      const int64_t dot = static_cast<int64_t>(previous.i) * current.i + static_cast<int64_t>(previous.q) * current.q;
      result.nu = loop_divide(dot < 0 ? -cross : cross, std::llabs(cross) + std::llabs(dot));
    }
    return result;
  }

  static bool pll_pass(const Discriminators& values, const LoopProfile& profile) {
    return std::abs(values.phi) <= static_cast<int32_t>(profile.pll_threshold() * 128);
  }

  static bool fll_pass(const Discriminators& values, const LoopProfile& profile) {
    return std::abs(values.nu) <= static_cast<int32_t>(profile.fll_threshold() * 128);
  }

  static Doppler initial_doppler(const ChannelRun& run, const LoopRegisters& registers) {
    const int64_t difference = static_cast<int64_t>(run.carr_freq) - registers.if_freq;
    const int64_t clamped = std::clamp<int64_t>(difference, -(int64_t{1} << 23), (int64_t{1} << 23) - 1);
    return static_cast<Doppler>(sat32(clamped * 256));
  }

  static Update filter(uint32_t mode, const LoopProfile& profile, const Discriminators& values, bool nu_valid,
                       const LoopRegisters& registers, uint32_t fe_rate_k, Doppler* doppler, RateEntry* entry) {
    const int64_t t1 = (static_cast<int64_t>(profile.k1()) * values.phi) >> 9;
    const int64_t t2 = (static_cast<int64_t>(profile.k2()) * values.phi) >> 9;
    const int64_t tf = (static_cast<int64_t>(profile.kf()) * values.nu) >> 9;
    const int64_t td = (static_cast<int64_t>(profile.kd()) * values.tau) >> 17;

    int64_t next = *doppler;
    int64_t carrier_hz = 0;
    if (mode == kLoopModeFll) {
      if (nu_valid) next = sat32(next + tf);
      carrier_hz = next;
    } else {
      next = sat32(next + t2);
      if (profile.assist() && nu_valid) next = sat32(next + tf);
      carrier_hz = sat32(next + t1);
    }
    *doppler = static_cast<Doppler>(next);

    const int64_t high = static_cast<int64_t>(next) >> 16;
    const int64_t low = static_cast<int64_t>(static_cast<uint32_t>(next) & 0xFFFF);
    const int64_t aid = (high * kAidFactor + ((low * kAidFactor) >> 16)) >> 16;

    Update update;
    update.carrier = static_cast<uint32_t>(registers.if_freq) + static_cast<uint32_t>(carrier_hz >> 8);
    update.code = registers.code_freq + static_cast<uint32_t>(aid) + static_cast<uint32_t>(td);
    entry->code_inc = code_inc_from_freq(update.code, fe_rate_k);
    entry->carr_inc = carr_inc_from_freq(static_cast<int32_t>(update.carrier), fe_rate_k);
    return update;
  }

  static uint32_t cn0_ratio(const Cell& cell) {
    return static_cast<uint32_t>(loop_divide(cell.ni * cell.ni + cell.nq * cell.nq, 32 * cell.w));
  }

  static Mu smooth(Mu mu, uint32_t ratio, uint32_t shift) {
    const int64_t step = (static_cast<int64_t>(ratio) - static_cast<int64_t>(mu)) >> shift;
    return static_cast<Mu>((static_cast<int64_t>(mu) + step) & 0xFFFF);
  }

  static void report(Record* record, const Discriminators& values, const Update& update, bool updated,
                     bool nu_valid, uint32_t ratio, bool ratio_valid, Doppler doppler, Mu mu) {
    LoopFields& fields = record->fields;
    if (updated) {
      fields.tau = static_cast<int16_t>(values.tau);
      fields.phi = static_cast<int16_t>(values.phi);
      fields.carrier_freq = update.carrier;
      fields.code_freq = update.code;
    }
    if (nu_valid) fields.nu = static_cast<int16_t>(values.nu);
    if (ratio_valid) fields.cn0_ratio = static_cast<uint16_t>(ratio);
    fields.doppler = doppler;
    record->loop.cn0 = static_cast<uint16_t>(mu);
  }
};

// Double precision

struct DoubleLoopPolicy {
  using Record = DoubleEpoch;
  using Doppler = double;
  using Mu = double;

  struct Terms {
    double ae, al, pi, pq, cw;
  };
  struct Window {
    double se = 0, sl = 0, si = 0, sq = 0;
  };
  struct Cell {
    double ni = 0, nq = 0, w = 0;
  };
  struct Prompt {
    double i = 0, q = 0;
  };
  struct Discriminators {
    double tau = 0, phi = 0, nu = 0;
  };
  struct Update {
    double carrier = 0, code = 0;
  };

  static uint32_t epoch(const Record& record) { return record.epoch & kEpochMask; }
  static uint32_t generation(const Record&) { return 0; }
  static uint32_t track(const Record& record) { return record.track; }
  static bool cfg_changed(const Record& record) { return record.cfg_changed; }

  static double ratio(double numerator, double denominator) { return denominator == 0 ? 0 : numerator / denominator; }

  static Terms terms(const Record& record) {
    Terms terms;
    terms.ae = std::hypot(record.early_i, record.early_q);
    terms.al = std::hypot(record.late_i, record.late_q);
    terms.pi = record.prompt_i;
    terms.pq = record.prompt_q;
    terms.cw = record.prompt_i * record.prompt_i + record.prompt_q * record.prompt_q;
    return terms;
  }

  static Window window_of(const Terms& terms) { return Window{terms.ae, terms.al, terms.pi, terms.pq}; }

  static void add(Window* window, const Terms& terms) {
    window->se += terms.ae;
    window->sl += terms.al;
    window->si += terms.pi;
    window->sq += terms.pq;
  }

  static Cell cell_of(const Terms& terms) { return Cell{terms.pi, terms.pq, terms.cw}; }

  static void add(Cell* cell, const Terms& terms) {
    cell->ni += terms.pi;
    cell->nq += terms.pq;
    cell->w += terms.cw;
  }

  static Prompt reduce(const Window& window) { return Prompt{window.si, window.sq}; }

  static Discriminators discriminate(const Window& window, const Prompt& previous, const Prompt& current,
                                     bool nu_valid) {
    Discriminators result;
    result.tau = ratio(window.se - window.sl, window.se + window.sl);
    result.phi = ratio(window.si < 0 ? -window.sq : window.sq, std::fabs(window.si) + std::fabs(window.sq));
    if (nu_valid) {
      const double cross = previous.i * current.q - previous.q * current.i;
      const double dot = previous.i * current.i + previous.q * current.q;
      result.nu = ratio(dot < 0 ? -cross : cross, std::fabs(cross) + std::fabs(dot));
    }
    return result;
  }

  static bool pll_pass(const Discriminators& values, const LoopProfile& profile) {
    return std::fabs(values.phi) <= profile.pll_threshold() / 256.0;
  }

  static bool fll_pass(const Discriminators& values, const LoopProfile& profile) {
    return std::fabs(values.nu) <= profile.fll_threshold() / 256.0;
  }

  static Doppler initial_doppler(const ChannelRun& run, const LoopRegisters& registers) {
    return (static_cast<double>(run.carr_freq) - registers.if_freq) / 256.0;
  }

  static Update filter(uint32_t mode, const LoopProfile& profile, const Discriminators& values, bool nu_valid,
                       const LoopRegisters& registers, uint32_t fe_rate_k, Doppler* doppler, RateEntry* entry) {
    const double t1 = profile.k1() / 1024.0 * values.phi;
    const double t2 = profile.k2() / 1024.0 * values.phi;
    const double tf = profile.kf() / 1024.0 * values.nu;
    const double td = profile.kd() / 1024.0 * values.tau;

    double next = *doppler;
    double carrier_hz = 0;
    if (mode == kLoopModeFll) {
      if (nu_valid) next += tf;
      carrier_hz = next;
    } else {
      next += t2;
      if (profile.assist() && nu_valid) next += tf;
      carrier_hz = next + t1;
    }
    *doppler = next;

    Update update;
    update.carrier = registers.if_freq / 256.0 + carrier_hz;
    update.code = registers.code_freq / 256.0 + next / kCarrierToCode + td;
    const double per_sample = std::ldexp(static_cast<double>(fe_rate_k), -20);
    entry->code_inc = static_cast<uint32_t>(std::llround(update.code * per_sample));
    entry->carr_inc = static_cast<uint32_t>(static_cast<int32_t>(std::llround(update.carrier * per_sample)));
    return update;
  }

  static double cn0_ratio(const Cell& cell) { return ratio(cell.ni * cell.ni + cell.nq * cell.nq, cell.w); }

  static Mu smooth(Mu mu, double ratio, uint32_t shift) { return mu + (ratio - mu) / static_cast<double>(1u << shift); }

  static void report(Record* record, const Discriminators&, const Update&, bool updated, bool, double, bool,
                     Doppler doppler, Mu mu) {
    record->update = updated;
    record->doppler = doppler;
    record->cn0_ratio = mu;
  }
};

// Shared control

template <typename Policy>
class LoopEngineModel {
 public:
  using Record = typename Policy::Record;
  using BitSyncInput = std::function<bool(const ChannelRun&, const Record&, LoopBitSync*)>;

  LoopEngineModel(const LoopRegisters& registers, uint32_t fe_rate_k) : registers_(registers), fe_rate_k_(fe_rate_k) {}

  void set_rate_switches(const std::vector<RateSwitch>& switches) { switches_ = switches; }

  void process(const ChannelRun& run, Record* record, RateEntry* entry, const BitSyncInput& bit_sync) {
    State& state = state_for(run);
    const uint32_t n = Policy::epoch(*record);
    const ChTrack track = ChTrack::decode(Policy::track(*record));
    const LoopProfile& profile = registers_.profiles[track.profile & (kProfiles - 1)];
    const bool first = !state.started;
    const uint32_t d = first ? 0 : epoch_difference(n, state.last);
    const bool cfg_changed = Policy::cfg_changed(*record);

    // Bit sync and grid position
    bool sync_now = false;
    if (!first && state.armed && epoch_difference(n, state.report.epoch + 2u) < 0x8000) sync_now = true;
    uint32_t grid = 0;
    if (first) {
      grid = 0;
    } else if (sync_now) {
      grid = (state.report.epoch + kGridLength - state.report.edge + epoch_difference(n, state.report.epoch)) %
             kGridLength;
      state.armed = false;
      state.bit_sync = true;
    } else {
      grid = (state.grid + d) % kGridLength;
    }

    // Wake
    if (!first && d >= 2) {
      state.mode = kLoopModeFll;
      state.entry = n;
      state.wake = true;
      state.pll_count = 0;
      state.pll_lock = false;
    }

    // Window and cell sums
    const uint32_t length = std::min<uint32_t>(track.int_len + 1, kGridLength);
    const uint32_t position = grid % length;
    const bool window_end = position == length - 1 || grid == kGridLength - 1;
    const typename Policy::Terms terms = Policy::terms(*record);
    if (first || sync_now || cfg_changed || d > position) {
      state.window = Policy::window_of(terms);
      state.window_complete = position == 0;
    } else {
      Policy::add(&state.window, terms);
      state.window_complete = state.window_complete && d == 1;
    }
    if (first || sync_now || cfg_changed || d != 1) state.previous_valid = false;

    if (first || sync_now || d > grid) {
      state.cell = Policy::cell_of(terms);
      state.cell_complete = grid == 0;
    } else {
      Policy::add(&state.cell, terms);
      state.cell_complete = state.cell_complete && d == 1;
    }
    bool ratio_valid = false;
    decltype(Policy::cn0_ratio(state.cell)) ratio{};
    if (grid == kGridLength - 1 && state.cell_complete) {
      ratio = Policy::cn0_ratio(state.cell);
      ratio_valid = true;
      state.mu = state.mu_valid ? Policy::smooth(state.mu, ratio, profile.cn0_shift()) : ratio;
      state.mu_valid = true;
    }

    // Discriminators, filters, lock and mode
    typename Policy::Discriminators values;
    typename Policy::Update update;
    bool nu_valid = false;
    bool lost = false;
    if (window_end) {
      const typename Policy::Prompt current = Policy::reduce(state.window);
      nu_valid = state.window_complete && state.previous_valid;
      values = Policy::discriminate(state.window, state.previous, current, nu_valid);
      update = Policy::filter(state.mode, profile, values, nu_valid, registers_, rate_k_at(record->post_sample),
                              &state.doppler, entry);

      const uint32_t count = profile.count();
      if (nu_valid) step_counter(Policy::fll_pass(values, profile), count, &state.fll_count, &state.fll_lock);
      const bool pll_before = state.pll_lock;
      if (state.mode == kLoopModePll)
        step_counter(Policy::pll_pass(values, profile), count, &state.pll_count, &state.pll_lock);

      const uint32_t wait = state.wake ? profile.handoff_wake() : profile.handoff_start();
      if (state.mode == kLoopModeFll) {
        if (epoch_difference(n, state.entry) >= wait && state.fll_lock) {
          state.mode = kLoopModePll;
          state.pll_count = count;
          state.pll_lock = true;
          state.wake = false;
        }
      } else if (pll_before && !state.pll_lock) {
        state.mode = kLoopModeFll;
        state.entry = n;
        state.wake = false;
        state.fll_count = 0;
        state.fll_lock = false;
        lost = true;
      }

      state.previous = current;
      state.previous_valid = state.window_complete;
    }

    state.started = true;
    state.last = n;
    state.grid = grid;
    fill_status(state, record, grid, window_end, nu_valid, lost);
    Policy::report(record, values, update, window_end, nu_valid, ratio, ratio_valid, state.doppler,
                   state.mu_valid ? state.mu : typename Policy::Mu{});

    // Data extraction sees the record after the loop engine
    LoopBitSync incoming;
    if (bit_sync && bit_sync(run, *record, &incoming) && incoming.generation == Policy::generation(*record)) {
      state.armed = true;
      state.report = incoming;
    }
  }

 private:
  struct State {
    const ChannelRun* run = nullptr;
    bool started = false;
    uint32_t last = 0;
    uint32_t grid = 0;
    typename Policy::Window window;
    bool window_complete = false;
    typename Policy::Prompt previous;
    bool previous_valid = false;
    typename Policy::Cell cell;
    bool cell_complete = false;
    typename Policy::Doppler doppler{};
    typename Policy::Mu mu{};
    bool mu_valid = false;
    uint32_t mode = kLoopModeFll;
    uint32_t entry = 0;
    bool wake = false;
    uint32_t pll_count = 0;
    uint32_t fll_count = 0;
    bool pll_lock = false;
    bool fll_lock = false;
    bool bit_sync = false;
    bool armed = false;
    LoopBitSync report;
  };

  static void step_counter(bool pass, uint32_t limit, uint32_t* count, bool* lock) {
    if (pass) {
      *count = std::min(*count + 1, limit);
    } else if (*count > 0) {
      --*count;
    }
    if (*count == limit) {
      *lock = true;
    } else if (*count == 0) {
      *lock = false;
    }
  }

  // Every start clears the state, so a run of a channel never sees another run's state
  State& state_for(const ChannelRun& run) {
    State& state = states_[run.channel];
    if (state.run != &run) {
      state = State();
      state.run = &run;
      state.doppler = Policy::initial_doppler(run, registers_);
    }
    return state;
  }

  void fill_status(const State& state, EpochRecord* record, uint32_t grid, bool updated, bool nu_valid, bool lost) {
    record->loop.mode = state.mode;
    record->loop.lock = state.mode == kLoopModePll ? state.pll_lock : state.fll_lock;
    LoopFields& fields = record->fields;
    fields.update = updated;
    fields.nu_valid = nu_valid;
    fields.fll_lock = state.fll_lock;
    fields.pll_lock = state.pll_lock;
    fields.loss_of_lock = lost;
    fields.bit_sync = state.bit_sync;
    fields.grid = grid;
    fields.pll_count = state.pll_count;
    fields.fll_count = state.fll_count;
    fields.wake = state.wake;
  }

  void fill_status(const State& state, DoubleEpoch* epoch, uint32_t, bool, bool, bool) {
    epoch->mode = state.mode;
    epoch->lock = state.mode == kLoopModePll ? state.pll_lock : state.fll_lock;
  }

  uint32_t rate_k_at(uint64_t post_sample) const {
    uint32_t rate_k = fe_rate_k_;
    for (const RateSwitch& change : switches_)
      if (post_sample >= change.block * kSamplesPerBlock) rate_k = change.rate_k;
    return rate_k;
  }

  LoopRegisters registers_;
  uint32_t fe_rate_k_;
  std::vector<RateSwitch> switches_;
  std::map<int, State> states_;
};

// Wrappers

FixedLoops::FixedLoops(const LoopRegisters& registers, uint32_t fe_rate_k)
    : engine_(std::make_unique<LoopEngineModel<FixedLoopPolicy>>(registers, fe_rate_k)) {}

FixedLoops::~FixedLoops() = default;

LoopEngine FixedLoops::hook() {
  return [this](const ChannelRun& run, EpochRecord* record, RateEntry* entry) {
    engine_->process(run, record, entry, bit_sync);
  };
}

void FixedLoops::set_rate_switches(const std::vector<RateSwitch>& switches) { engine_->set_rate_switches(switches); }

DoubleLoops::DoubleLoops(const LoopRegisters& registers, uint32_t fe_rate_k)
    : engine_(std::make_unique<LoopEngineModel<DoubleLoopPolicy>>(registers, fe_rate_k)) {}

DoubleLoops::~DoubleLoops() = default;

DoubleLoopEngine DoubleLoops::hook() {
  return [this](const ChannelRun& run, DoubleEpoch* epoch, RateEntry* entry) {
    engine_->process(run, epoch, entry, bit_sync);
  };
}

void DoubleLoops::set_rate_switches(const std::vector<RateSwitch>& switches) { engine_->set_rate_switches(switches); }

}  // namespace model
}  // namespace msl
