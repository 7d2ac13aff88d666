// Stimulus and reference model for the data-extraction testbench, written from doc/navigation.rst
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <vector>

namespace {

constexpr int kChannels = 64;
constexpr int kUsed = 8;
constexpr int kLatencyGap = 8;  // cycles between two records of one channel, at least
constexpr int kModeOpen = 0;
constexpr int kModeFll = 1;
constexpr int kModePll = 2;
constexpr int kSearch = 0;
constexpr int kCandidate = 1;
constexpr int kSynced = 2;
constexpr uint32_t kTowLast = 100799;
constexpr int kNoEvent = 0;
constexpr int kSlip = 1;
constexpr int kLockDrop = 2;
constexpr int kBigGap = 3;
constexpr int kSmallGap = 4;

std::mt19937_64 rng;

int pick(int range) { return static_cast<int>(rng() % static_cast<uint64_t>(range)); }
bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
uint32_t tow_next(uint32_t t) { return t == kTowLast ? 0 : t + 1; }

// Parity lists of the navigation document, data bits d1 to d24
const std::vector<std::vector<int>> kParityList = {
    {1, 2, 3, 5, 6, 10, 11, 12, 13, 14, 17, 18, 20, 23},
    {2, 3, 4, 6, 7, 11, 12, 13, 14, 15, 18, 19, 21, 24},
    {1, 3, 4, 5, 7, 8, 12, 13, 14, 15, 16, 19, 20, 22},
    {2, 4, 5, 6, 8, 9, 13, 14, 15, 16, 17, 20, 21, 23},
    {1, 3, 5, 6, 7, 9, 10, 14, 15, 16, 17, 18, 21, 22, 24},
    {3, 5, 6, 8, 9, 10, 11, 13, 15, 19, 22, 23, 24}};
const bool kFromD29[6] = {true, false, true, false, false, true};

// Parity bits D25 to D30 of data bits d[1..24] after a word ending in d29s, d30s
std::array<int, 6> parity_bits(const int *d, int d29s, int d30s) {
  std::array<int, 6> p{};
  for (int k = 0; k < 6; k++) {
    int v = kFromD29[k] ? d29s : d30s;
    for (int i : kParityList[k]) v ^= d[i];
    p[k] = v;
  }
  return p;
}

// Word ending in r[0], as the document numbers its bits
bool parity_holds(uint32_t r) {
  auto bit = [&](int n) { return int((r >> n) & 1); };
  const int d29s = bit(31), d30s = bit(30);
  int d[25];
  for (int i = 1; i <= 24; i++) d[i] = bit(30 - i) ^ d30s;
  const std::array<int, 6> p = parity_bits(d, d29s, d30s);
  for (int k = 0; k < 6; k++)
    if (bit(5 - k) != p[k]) return false;
  return true;
}

// Reference model of one channel
struct State {
  bool live = false;
  int gen = 0;
  uint16_t epoch = 0;
  int position = 0;
  bool sign = false;
  bool lock = false;
  bool bit_sync = false;
  std::array<int, 20> bins{};
  int64_t sum = 0;
  int run = 0;
  uint32_t shift = 0;
  int frame = kSearch;
  int polarity = 0;
  int k = 0;
  uint32_t tow = 0;
  uint64_t buffer = 0;
  int count = 0;
  uint16_t buffer_epoch = 0;
};

struct Expect {
  int chan, gen, epoch;
  int bit_sync, frame_sync, inverted, bit_count, bit_epoch, tow;
  int chan_data;
  bool nav = false;
  uint64_t nav_beat[3] = {0, 0, 0};
  bool report = false;
  int report_edge = 0;
  bool frame_sync_event = false, frame_loss_event = false;
};

struct Counters {
  int records = 0, bit_syncs = 0, frame_syncs = 0, frame_losses = 0, nav = 0, nav_inverted = 0;
  int candidates_failed = 0, slips_found = 0, gap_losses = 0, lock_resets = 0, wraps = 0;
  int gaps = 0, partial_records = 0, disabled_records = 0, stops = 0, tow_wraps = 0;
  int synced_gaps = 0, late_rejections = 0;
} seen;

State model[kChannels];
int chan_data[kChannels];
bool enable = false;
int cfg_count = 16, cfg_margin = 8, mon_chan = 0;
bool mon_valid = false;
int mon_raw = 0;
uint32_t mon_magnitude = 0;
uint32_t nav_count = 0;
std::deque<Expect> expected;
int last_out_chan_data = 0;
int last_polarity[kChannels];

uint64_t nav_beat0(int chan, int gen, bool synced, bool inverted, int count, uint16_t epoch) {
  return 3ull | (uint64_t(chan) << 8) | (uint64_t(gen) << 16) | (1ull << 18) |
         (uint64_t(synced) << 19) | (uint64_t(inverted) << 20) | (uint64_t(count) << 24) |
         (uint64_t(epoch) << 32);
}

Expect step(int chan, int gen, uint16_t epoch, int32_t prompt, bool lock, int mode) {
  State &s = model[chan];
  Expect e{};
  e.chan = chan;
  e.gen = gen;
  e.epoch = epoch;
  seen.records++;
  if (!enable) {
    seen.disabled_records++;
    e.chan_data = 0;
    return e;
  }
  const int nm = epoch % 20;
  const bool sign = prompt < 0;
  const bool synced_before = s.live && s.gen == gen && s.bit_sync && s.frame == kSynced;
  const bool inverted_before = synced_before && s.polarity;

  if (!s.live || s.gen != gen || (s.lock && !lock)) {
    if (s.live && s.gen == gen) seen.lock_resets++;
    s = State{};
    s.live = true;
    s.gen = gen;
    s.epoch = epoch;
    s.sign = sign;
    s.lock = lock;
    s.position = nm;
    e.frame_loss_event = synced_before;
    if (synced_before) seen.frame_losses++;
    e.chan_data = 0;
    chan_data[chan] = 0;
    return e;
  }

  const int d = (epoch - s.epoch) & 0xFFFF;
  const int x = s.position + d;
  const int position = x % 20;
  const int q = x / 20;
  bool complete = false;
  int raw = 0;

  if (!s.bit_sync) {
    if (d == 1 && mode != kModeFll && sign != s.sign) {
      const int b = std::min(s.bins[position] + 1, 255);
      s.bins[position] = b;
      bool declare = b >= cfg_count;
      for (int i = 0; i < 20; i++) {
        if (i != position && b < s.bins[i] + cfg_margin) declare = false;
      }
      if (declare) {
        const int keep_gen = s.gen;
        s = State{};
        s.live = true;
        s.gen = keep_gen;
        s.bit_sync = true;
        s.sum = prompt;
        e.report = true;
        e.report_edge = nm;
        seen.bit_syncs++;
      }
    }
    s.position = s.bit_sync ? 0 : position;
  } else {
    const int j0 = s.position;
    const bool new_bit = x >= 20;
    const bool follows = j0 == 19 && d <= 20;
    s.sum = new_bit ? prompt : s.sum + prompt;
    if (new_bit && !follows) s.run = 0;
    if (s.frame == kSynced) {
      if (d >= 6000) {
        s.frame = kSearch;
        seen.gap_losses++;
      } else {
        s.k += q;
        if (s.k >= 300) {
          s.k -= 300;
          if (s.tow == kTowLast) seen.tow_wraps++;
          s.tow = tow_next(s.tow);
        }
      }
    } else if (s.frame == kCandidate) {
      if (new_bit && !follows) {
        s.frame = kSearch;
      } else {
        s.k += q;
      }
    }
    if (position == 19) {
      complete = true;
      raw = s.sum < 0;
      s.run = std::min(s.run + 1, 63);
      s.shift = (s.shift << 1) | uint32_t(raw);
      const uint32_t decoded = (s.shift & 0x1FFFF) ^ (((s.shift >> 17) & 1) ? 0x1FFFF : 0);
      const int low8 = s.shift & 0xFF;
      const int preamble = s.polarity ? 0x74 : 0x8B;
      bool searching = s.frame == kSearch;
      bool failed = false;
      if (s.frame == kCandidate) {
        if ((s.k == 29 || s.k == 59) && s.run >= 32 && !parity_holds(s.shift)) failed = true;
        if (s.k == 46) {
          if (decoded > kTowLast) failed = true;
          else s.tow = decoded;
        }
        if (s.k == 307 && low8 != preamble) failed = true;
        if (s.k == 346) {
          if (decoded == tow_next(s.tow)) {
            s.frame = kSynced;
            s.k = 46;
            s.tow = decoded;
          } else {
            failed = true;
          }
        }
        if (failed) seen.candidates_failed++;
        if (failed && s.k >= 300) seen.late_rejections++;
      } else if (s.frame == kSynced) {
        if (s.k == 7 && s.run >= 8 && low8 != preamble) failed = true;
        if (s.k == 46 && s.run >= 18 && decoded != s.tow) failed = true;
        if (failed) seen.frame_losses++;
      }
      if (failed) {
        s.frame = kSearch;
        searching = true;
      }
      if (searching && s.run >= 8) {
        if (low8 == 0x8B || low8 == 0x74) {
          s.frame = kCandidate;
          s.polarity = low8 == 0x74;
          s.k = 7;
        }
      }
    }
    s.position = position;
  }

  s.epoch = epoch;
  s.sign = sign;
  s.lock = lock;

  const bool synced_after = s.bit_sync && s.frame == kSynced;
  const bool inverted_after = synced_after && s.polarity;
  if (synced_after && !synced_before) {
    e.frame_sync_event = true;
    seen.frame_syncs++;
    if (last_polarity[chan] >= 0 && last_polarity[chan] != s.polarity) seen.slips_found++;
    last_polarity[chan] = s.polarity;
  }
  if (synced_before && !synced_after) e.frame_loss_event = true;
  if (synced_before && synced_after && d > 1) seen.synced_gaps++;

  if (complete) {
    const uint16_t first = static_cast<uint16_t>(epoch - 19);
    uint64_t bits = 0;
    int count = 0;
    uint16_t first_epoch = 0;
    bool emit = false;
    if (s.count > 0 && s.run == 1) {
      emit = true;
      bits = s.buffer;
      count = s.count;
      first_epoch = s.buffer_epoch;
      s.buffer = uint64_t(raw);
      s.count = 1;
      s.buffer_epoch = first;
      seen.partial_records++;
    } else {
      if (s.count == 0) s.buffer_epoch = first;
      s.buffer |= uint64_t(raw) << s.count;
      s.count++;
      if (s.count == 64 || synced_after != synced_before || inverted_after != inverted_before) {
        emit = true;
        bits = s.buffer;
        count = s.count;
        first_epoch = s.buffer_epoch;
        s.buffer = 0;
        s.count = 0;
      }
    }
    if (emit) {
      const uint64_t mask = count == 64 ? ~0ull : ((1ull << count) - 1);
      e.nav = true;
      e.nav_beat[0] = nav_beat0(chan, gen, synced_after, inverted_after, count, first_epoch);
      e.nav_beat[1] = bits ^ (inverted_after ? mask : 0);
      e.nav_beat[2] = synced_after ? s.tow : 0;
      nav_count++;
      seen.nav++;
      if (inverted_after) seen.nav_inverted++;
    }
    if (chan == mon_chan) {
      mon_valid = true;
      mon_raw = raw;
      mon_magnitude = static_cast<uint32_t>(s.sum < 0 ? -s.sum : s.sum);
    }
  }

  e.bit_sync = s.bit_sync;
  e.frame_sync = synced_after;
  e.inverted = inverted_after;
  e.bit_count = synced_after ? s.k : 0;
  e.bit_epoch = s.bit_sync ? s.position : 0;
  e.tow = synced_after ? static_cast<int>(s.tow) : 0;
  const int edge = s.bit_sync ? (nm - s.position + 20) % 20 : 0;
  e.chan_data = (s.bit_sync ? 1 : 0) | (edge << 1) | (synced_after << 6) | (inverted_after << 7);
  chan_data[chan] = e.chan_data;
  return e;
}

// Signal of one channel: subframes with preamble, TOW and random words, optional false preambles
struct Signal {
  bool active = false;
  int gen = 0;
  int64_t t = 0;  // milliseconds since the channel started
  uint16_t start_epoch = 0;
  int edge = 0;   // t at which bit 0 of the stream begins, modulo 20
  std::vector<int> bits;
  uint32_t tow = 0;
  int polarity = 1;
  int amplitude = 3000;
  int noise = 2000;
  int mode = kModePll;
  bool open_loop = false;
  bool lock = false;
  int64_t lock_at = 0;
  int64_t lock_drop_at = -1;
  int64_t slip_at = -1;
  int event = 0;
  int64_t event_at = -1;
  int64_t big_gap_at = -1;
  int64_t small_gap_at = -1;
  int64_t last_cycle = -100;
  int d29 = 0, d30 = 0;
  bool stopped_once = false;
  bool first = true;
  uint16_t last_epoch = 0;
};

Signal sig[kChannels];
int64_t cycle_now = 0;
int phase = 0;
int64_t phase_records = 0;
int64_t limit_records = 0;
std::deque<std::array<int, 8>> pending_ops;
int passed = 0, failed = 0;

void check(bool ok, const char *what, int chan, int value, int want) {
  if (ok) {
    passed++;
  } else {
    failed++;
    if (failed <= 30)
      std::printf("ERROR %s chan %d: seen 0x%x, expected 0x%x\n", what, chan, value, want);
  }
}

// One subframe of ten parity-coded words: TLM with the preamble, HOW with the TOW count, and
// random words, the last one solved so that the next TLM is sent as is
void add_subframe(Signal &g, bool false_preamble) {
  std::vector<int> sub;
  const int preamble[8] = {1, 0, 0, 0, 1, 0, 1, 1};
  for (int w = 0; w < 10; w++) {
    int d[25];
    for (int i = 1; i <= 24; i++) d[i] = pick(2);
    if (w == 0)
      for (int i = 0; i < 8; i++) d[1 + i] = preamble[i];
    if (w == 1)
      for (int i = 0; i < 17; i++) d[1 + i] = (g.tow >> (16 - i)) & 1;
    std::array<int, 6> p{};
    for (int t = 0; t < 4; t++) {
      if (w == 9) {
        d[23] = t & 1;
        d[24] = t >> 1;
      }
      p = parity_bits(d, g.d29, g.d30);
      if (w != 9 || (p[4] == 0 && p[5] == 0)) break;
    }
    for (int i = 1; i <= 24; i++) sub.push_back(d[i] ^ g.d30);
    for (int k = 0; k < 6; k++) sub.push_back(p[k]);
    g.d29 = p[4];
    g.d30 = p[5];
  }
  if (false_preamble) {
    const int at = 70 + pick(160);
    if (chance(0.5)) {
      // A copy of this subframe's TLM and HOW after two zero bits: both parities hold, and only
      // the second preamble or the TOW 300 bits later can reject it
      const bool inverted = chance(0.5);
      sub[at - 2] = inverted;
      sub[at - 1] = inverted;
      for (int i = 0; i < 60; i++) sub[at + i] = sub[i] ^ inverted;
    } else {
      const bool inverted = chance(0.5);
      for (int i = 0; i < 8; i++) sub[at + i] = preamble[i] ^ inverted;
    }
  }
  g.bits.insert(g.bits.end(), sub.begin(), sub.end());
  g.tow = tow_next(g.tow);
}

void start_channel(int c) {
  Signal &g = sig[c];
  g.active = true;
  g.gen = (g.gen + 1) & 3;
  g.t = 0;
  g.start_epoch = static_cast<uint16_t>(c == 1 ? 65536 - 4000 : pick(65536));
  g.edge = pick(20);
  g.bits.clear();
  g.tow = c == 2 ? kTowLast - 1 : static_cast<uint32_t>(pick(100000));
  g.d29 = 0;
  g.d30 = 0;
  // The stream starts 40 to 120 bits before a preamble
  const int lead = c == 3 ? 260 : 40 + pick(80);
  for (int i = 0; i < lead; i++) g.bits.push_back(c == 2 ? i & 1 : pick(2));
  // The word before a TLM ends in two zero bits
  g.bits[lead - 2] = 0;
  g.bits[lead - 1] = 0;
  if (c == 3) {
    // A copy of a TLM and HOW with valid parity starts a candidate before the first true
    // preamble, which the second preamble check must reject
    Signal header;
    header.tow = static_cast<uint32_t>(pick(100000));
    add_subframe(header, false);
    g.bits[148] = 0;
    g.bits[149] = 0;
    for (int i = 0; i < 60; i++) g.bits[150 + i] = header.bits[i];
  }
  g.polarity = chance(0.5) ? 1 : -1;
  g.amplitude = 2000 + pick(20000);
  g.noise = g.amplitude / 2;
  g.open_loop = c == 3;
  g.lock = false;
  g.lock_at = g.open_loop ? -1 : 30 + pick(100);
  g.mode = g.open_loop ? kModeOpen : kModeFll;
  // Events placed a few seconds after the channel's first frame sync
  g.event = (c == 0 || c == 6) ? kSlip : (c == 4 || c == 5) ? kLockDrop : c == 7 ? kBigGap
      : (c == 1 || c == 2) ? kSmallGap : kNoEvent;
  g.event_at = -1;
  g.lock_drop_at = -1;
  g.slip_at = -1;
  g.big_gap_at = -1;
  g.small_gap_at = -1;
  g.first = true;
  last_polarity[c] = -1;
}

int bit_at(Signal &g, int64_t t) {
  const int64_t index = (t + 20 - g.edge) / 20;
  while (static_cast<int64_t>(g.bits.size()) <= index) add_subframe(g, &g != &sig[2] && chance(0.3));
  return g.bits[index];
}

// Next record of channel c: advance time, possibly across a gap
void make_record(int c, std::array<int, 8> &op) {
  Signal &g = sig[c];
  if (g.event != kNoEvent && g.event_at < 0 && model[c].live && model[c].bit_sync &&
      model[c].frame == kSynced) {
    g.event_at = g.t + 2000 + pick(4000);
    if (g.event == kSlip) g.slip_at = g.event_at;
    if (g.event == kLockDrop) g.lock_drop_at = g.event_at;
    if (g.event == kBigGap) g.big_gap_at = g.event_at;
    if (g.event == kSmallGap) g.small_gap_at = g.event_at;
    g.event = kNoEvent;
  }
  int64_t step = 1;
  if ((&g != &sig[2] && chance(0.00005)) || (g.small_gap_at >= 0 && g.t >= g.small_gap_at)) {
    step = 2 + pick(150);
    if (step % 20 == 0) step++;
    g.small_gap_at = -1;
    seen.gaps++;
  }
  if (g.big_gap_at >= 0 && g.t >= g.big_gap_at) {
    step = 6000 + pick(400);
    g.big_gap_at = -1;
    seen.gaps++;
  }
  if (g.first) {
    g.first = false;
  } else {
    g.t += step;
  }
  if (g.slip_at >= 0 && g.t >= g.slip_at) {
    g.polarity = -g.polarity;
    g.slip_at = -1;
  }
  if (!g.open_loop && g.t >= g.lock_at) {
    g.lock = true;
    g.mode = kModePll;
  }
  bool lock = g.lock;
  if (g.lock_drop_at >= 0 && g.t >= g.lock_drop_at) {
    lock = false;
    g.lock = false;
    g.lock_at = g.t + 5;
    g.lock_drop_at = -1;
  }
  const int data = bit_at(g, g.t) ? -1 : 1;
  int32_t value = g.polarity * data * g.amplitude + pick(2 * g.noise + 1) - g.noise;
  if (chance(0.02)) value = -value;
  if (c == 7 && chance(0.0001)) value = chance(0.5) ? -524288 : 524287;
  value = std::max(-524288, std::min(524287, value));
  const uint16_t epoch = static_cast<uint16_t>(g.start_epoch + g.t);
  if (g.t > 0 && epoch < g.last_epoch) seen.wraps++;
  g.last_epoch = epoch;
  op[0] = 0;
  op[1] = c;
  op[2] = g.gen;
  op[3] = epoch;
  op[4] = value;
  op[5] = lock;
  op[6] = g.mode;
}

}  // namespace

extern "C" void tb_seed(int seed) { rng.seed(static_cast<uint64_t>(seed) * 7919u + 11u); }

extern "C" void tb_limit(int records) { limit_records = records; }

// Operation codes: 0 record, 1 channel status, 2 register access, 3 wait, 4 end
extern "C" int tb_next(int *a0, int *a1, int *a2, int *a3, int *a4, int *a5, int *a6) {
  std::array<int, 8> op{};
  if (pending_ops.empty()) {
    if (phase == 0) {
      cfg_count = 6 + pick(10);
      cfg_margin = 2 + pick(5);
      mon_chan = pick(kUsed);
      pending_ops.push_back({2, 1, 0x0604, cfg_count | (cfg_margin << 8), 0, 0, 0, 0});
      pending_ops.push_back({2, 1, 0x0600, 1 | (mon_chan << 8), 0, 0, 0, 0});
      for (int c = 0; c < kUsed; c++) {
        start_channel(c);
        pending_ops.push_back({1, c, 1, sig[c].gen, 0, 0, 0, 0});
      }
      phase = 1;
    } else if (phase == 1 && phase_records >= limit_records) {
      // Disable and enable again: every channel restarts, fields read 0 meanwhile
      pending_ops.push_back({3, 16, 0, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 0, 0x0608, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 0, 0x060C, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 1, 0x0600, mon_chan << 8, 0, 0, 0, 0});
      phase = 2;
      phase_records = 0;
    } else if (phase == 2 && phase_records >= 300) {
      pending_ops.push_back({3, 16, 0, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 1, 0x0600, 1 | (mon_chan << 8), 0, 0, 0, 0});
      phase = 3;
      phase_records = 0;
    } else if (phase == 3 && phase_records >= 3000) {
      pending_ops.push_back({3, 16, 0, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 0, 0x0600, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 0, 0x0604, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 0, 0x0608, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 0, 0x060C, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 1, 0x0608, 5, 0, 0, 0, 0});
      pending_ops.push_back({2, 1, 0x060C, 5, 0, 0, 0, 0});
      pending_ops.push_back({2, 0, 0x0610, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 1, 0x06FC, 0, 0, 0, 0, 0});
      pending_ops.push_back({4, 0, 0, 0, 0, 0, 0, 0});
      phase = 4;
    } else if (phase == 4) {
      pending_ops.push_back({4, 0, 0, 0, 0, 0, 0, 0});
    } else if (phase == 1 && chance(0.0005)) {
      // Drain, then read the monitor and the record count
      pending_ops.push_back({3, 16, 0, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 0, 0x0608, 0, 0, 0, 0, 0});
      pending_ops.push_back({2, 0, 0x060C, 0, 0, 0, 0, 0});
    } else if (phase == 1 && !sig[5].stopped_once && phase_records > limit_records / 2) {
      // Stop channel 5 and start it again with the next generation
      sig[5].stopped_once = true;
      pending_ops.push_back({3, 16, 0, 0, 0, 0, 0, 0});
      pending_ops.push_back({1, 5, 0, sig[5].gen, 0, 0, 0, 0});
      pending_ops.push_back({3, 4, 0, 0, 0, 0, 0, 0});
      start_channel(5);
      pending_ops.push_back({1, 5, 1, sig[5].gen, 0, 0, 0, 0});
    } else {
      // A record of a channel that had none for at least kLatencyGap cycles
      int delay = chance(0.7) ? 2 : 2 + pick(12);
      int c = pick(kUsed);
      for (int tries = 0; tries < 64; tries++) {
        if (cycle_now + delay - sig[c].last_cycle >= kLatencyGap) break;
        c = pick(kUsed);
        if (tries > 32) delay++;
      }
      while (cycle_now + delay - sig[c].last_cycle < kLatencyGap) delay++;
      make_record(c, op);
      cycle_now += delay;
      sig[c].last_cycle = cycle_now;
      op[7] = delay;
      phase_records++;
      pending_ops.push_back(op);
    }
  }
  op = pending_ops.front();
  pending_ops.pop_front();
  switch (op[0]) {
    case 0:
      expected.push_back(step(op[1], op[2], static_cast<uint16_t>(op[3]), op[4], op[5], op[6]));
      *a0 = op[1];
      *a1 = op[2];
      *a2 = op[3];
      *a3 = op[4];
      *a4 = op[5];
      *a5 = op[6];
      *a6 = op[7];
      break;
    case 1:
      if (op[2] == 0) {
        model[op[1]].live = false;
        chan_data[op[1]] = 0;
        seen.stops++;
      }
      *a0 = op[1];
      *a1 = op[2];
      *a2 = op[3];
      break;
    case 2:
      *a0 = op[1];
      *a1 = op[2];
      *a2 = op[3];
      break;
    case 3:
      *a0 = op[1];
      cycle_now += op[1];
      break;
    default:
      break;
  }
  return op[0];
}

// Register response of the access just made (write, address, data)
extern "C" void tb_reg_response(int write, int addr, int wdata, int error, int rdata) {
  int want_error = 0;
  int want_rdata = 0;
  switch (addr & 0xFC) {
    case 0x00:
      if (write) {
        enable = wdata & 1;
        mon_chan = (wdata >> 8) & 63;
        mon_valid = false;
        mon_raw = 0;
        mon_magnitude = 0;
        if (!enable) {
          for (int c = 0; c < kChannels; c++) {
            model[c].live = false;
            chan_data[c] = 0;
          }
        }
      } else {
        want_rdata = (enable ? 1 : 0) | (mon_chan << 8);
      }
      break;
    case 0x04:
      if (write) {
        cfg_count = wdata & 0xFF;
        cfg_margin = (wdata >> 8) & 0xFF;
      } else {
        want_rdata = cfg_count | (cfg_margin << 8);
      }
      break;
    case 0x08:
      want_error = write;
      if (!write)
        want_rdata = (mon_valid ? 1 << 31 : 0) | (mon_raw << 24) | static_cast<int>(mon_magnitude);
      break;
    case 0x0C:
      want_error = write;
      if (!write) want_rdata = static_cast<int>(nav_count);
      break;
    default:
      want_error = 1;
      break;
  }
  check(error == want_error, "register error", addr, error, want_error);
  check(rdata == want_rdata, "register data", addr, rdata, want_rdata);
}

// One output record with every strobe of its cycle
extern "C" void tb_out(int chan, int gen, int epoch, int bit_sync, int frame_sync, int inverted,
                       int bit_count, int bit_epoch, int tow, int nav, long long nav0, long long nav1,
                       long long nav2, int report, int report_chan, int report_gen,
                       int report_epoch, int report_edge, int sync_event, int loss_event) {
  if (expected.empty()) {
    check(false, "unexpected record", chan, epoch, 0);
    return;
  }
  const Expect e = expected.front();
  expected.pop_front();
  check(chan == e.chan && gen == e.gen && epoch == e.epoch, "record order", chan, epoch, e.epoch);
  check(bit_sync == e.bit_sync, "BIT_SYNC", chan, bit_sync, e.bit_sync);
  check(frame_sync == e.frame_sync, "FRAME_SYNC", chan, frame_sync, e.frame_sync);
  check(inverted == e.inverted, "INVERTED", chan, inverted, e.inverted);
  check(bit_count == e.bit_count, "BIT_COUNT", chan, bit_count, e.bit_count);
  check(bit_epoch == e.bit_epoch, "BIT_EPOCH", chan, bit_epoch, e.bit_epoch);
  check(tow == e.tow, "TOW", chan, tow, e.tow);
  check(nav == e.nav, "nav record strobe", chan, nav, e.nav);
  if (nav && e.nav) {
    check(uint64_t(nav0) == e.nav_beat[0], "nav beat 0", chan, int(nav0 >> 24), int(e.nav_beat[0] >> 24));
    check(uint64_t(nav1) == e.nav_beat[1], "nav beat 1", chan, int(nav1), int(e.nav_beat[1]));
    check(uint64_t(nav2) == e.nav_beat[2], "nav beat 2", chan, int(nav2), int(e.nav_beat[2]));
  }
  check(report == e.report, "bit-sync report strobe", chan, report, e.report);
  if (report && e.report) {
    check(report_chan == chan && report_gen == gen && report_epoch == epoch, "bit-sync report",
          chan, report_epoch, epoch);
    check(report_edge == e.report_edge, "bit-sync edge", chan, report_edge, e.report_edge);
  }
  check(sync_event == e.frame_sync_event, "FRAME_SYNC event", chan, sync_event, e.frame_sync_event);
  check(loss_event == e.frame_loss_event, "FRAME_LOSS event", chan, loss_event, e.frame_loss_event);
  last_out_chan_data = e.chan_data;
}

// CH_DATA of the channel of the last record, the cycle after it left
extern "C" void tb_chan_data_after(int chan, int value) {
  check(value == last_out_chan_data, "CH_DATA after record", chan, value, last_out_chan_data);
}

// CH_DATA of every channel once the pipeline is empty
extern "C" void tb_chan_data_idle(int chan, int value) {
  check(value == chan_data[chan], "CH_DATA", chan, value, chan_data[chan]);
}

extern "C" int tb_final(int drops) {
  check(expected.empty(), "records missing at the end", 0, static_cast<int>(expected.size()), 0);
  const int want_drops = std::max(0, seen.nav - 8);
  check(drops == want_drops, "ring 2 drops", 2, drops, want_drops);
  std::printf("records %d, disabled %d, bit syncs %d, frame syncs %d (inverted %d), frame losses %d\n",
              seen.records, seen.disabled_records, seen.bit_syncs, seen.frame_syncs,
              seen.slips_found, seen.frame_losses);
  std::printf("nav records %d (inverted %d, after a gap %d), failed candidates %d (at the second "
              "preamble or TOW %d), gap losses %d,\n",
              seen.nav, seen.nav_inverted, seen.partial_records, seen.candidates_failed,
              seen.late_rejections, seen.gap_losses);
  std::printf("lock resets %d, stops %d, gaps %d (crossed in frame sync %d), epoch wraps %d, TOW wraps %d\n",
              seen.lock_resets, seen.stops, seen.gaps, seen.synced_gaps, seen.wraps, seen.tow_wraps);
  // Every case of the plan must have happened, or the run proves nothing about it
  check(seen.bit_syncs >= kUsed, "bit syncs reached", 0, seen.bit_syncs, kUsed);
  check(seen.frame_syncs >= kUsed, "frame syncs reached", 0, seen.frame_syncs, kUsed);
  check(seen.slips_found > 0, "inverted frame sync reached", 0, seen.slips_found, 1);
  check(seen.frame_losses > 0, "frame loss reached", 0, seen.frame_losses, 1);
  check(seen.candidates_failed > 0, "failed candidate reached", 0, seen.candidates_failed, 1);
  check(seen.gap_losses > 0, "gap loss reached", 0, seen.gap_losses, 1);
  check(seen.late_rejections > 0, "rejection 300 bits later reached", 0, seen.late_rejections, 1);
  check(seen.lock_resets > 0, "lock reset reached", 0, seen.lock_resets, 1);
  check(seen.partial_records > 0, "record closed by a gap reached", 0, seen.partial_records, 1);
  check(seen.nav_inverted > 0, "inverted nav record reached", 0, seen.nav_inverted, 1);
  check(seen.wraps > 0, "epoch wrap reached", 0, seen.wraps, 1);
  check(seen.tow_wraps > 0, "TOW wrap reached", 0, seen.tow_wraps, 1);
  check(seen.synced_gaps > 0, "gap crossed in frame sync reached", 0, seen.synced_gaps, 1);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed;
}

extern "C" void tb_fail(const char *what) {
  failed++;
  if (failed <= 30) std::printf("ERROR %s\n", what);
}

extern "C" void tb_pass() { passed++; }
