// Lane unit testbench: random ring grants, round-robin jobs, per-sample reference
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_lane_top.h"
#include "verilated.h"

namespace {

constexpr int kWordsPerBlock = 64;
constexpr int kSamplesPerBlock = 1024;
constexpr int kRingWords = 4096;
constexpr int kReadLatency = 2;
constexpr int kHoldChannels = 64;

struct Cfg {
  uint32_t spacing = 0, int_len = 0, profile = 0;
  uint32_t pack() const { return (spacing << 7) | (int_len << 2) | profile; }
};

struct Record {
  uint32_t epoch = 0, gen = 0;
  int32_t sums[6] = {0, 0, 0, 0, 0, 0};
  uint32_t cfg = 0;
  bool changed = false, marker = false;
};

struct Slot {
  uint32_t chip = 0, frac = 0, epoch = 0, carr_phase = 0, carr_cycles = 0, code_inc = 0, carr_inc = 0;
  uint32_t gen = 0, id = 0, low = 0, seq = 0;
};

// Latch bus and slot holds as driven by the bench
struct Bus {
  bool latch = false;
  uint64_t sample = 0;
  uint32_t id = 0, seq = 0;
  uint64_t held = 0;
  uint8_t hold_gen[kHoldChannels] = {};
};

// The bus takes `state` once `word` words of job `job` have arrived (job -1 is the state from reset).
// A change never falls between a job's take and its first word, so every job sees one bus.
struct BusStep {
  int job = -1, word = 0;
  Bus state;
};

struct Channel {
  uint32_t chip = 0, frac = 0, code_inc = 0, carr_phase = 0, carr_inc = 0;
  Cfg cfg;
  bool memory = false;
  uint32_t slot = 0, seed1 = 0, seed2 = 0, gen = 0;
  std::vector<Cfg> cfg_host;         // per block of the run
  std::vector<uint32_t> rate_code;   // per block
  std::vector<uint32_t> rate_carr;   // per block
  int want_block_start = 0;          // taps that must cross together on a block's first sample
};

struct Global {
  uint32_t format = 0, length = 1023, taps1 = 0x204, taps2 = 0x3A6, stages1 = 10, stages2 = 10;
  uint64_t first_block = 100;
  int blocks = 8;
  std::vector<uint64_t> slots;  // per stream word
  std::vector<uint8_t> blank;
  std::vector<uint64_t> memory = std::vector<uint64_t>(256);
  std::vector<BusStep> bus;  // in job order
};

// Bus seen by job `job` at its start
Bus bus_at_job(const Global& g, int job) {
  Bus bus;
  for (const BusStep& step : g.bus)
    if (step.job < job) bus = step.state;
  return bus;
}

bool bus_moves_during(const Global& g, int job) {
  for (const BusStep& step : g.bus)
    if (step.job == job) return true;
  return false;
}

int32_t wrap20(int64_t value) {
  int64_t masked = value & 0xFFFFF;
  return masked >= 0x80000 ? static_cast<int32_t>(masked - 0x100000) : static_cast<int32_t>(masked);
}

uint32_t lfsr_step(uint32_t state, uint32_t taps, uint32_t stages) {
  uint32_t mask = (1u << stages) - 1;
  uint32_t feedback = __builtin_parity(state & taps & mask);
  return ((state << 1) | feedback) & mask;
}

std::vector<uint8_t> make_code(const Global& g, const Channel& ch) {
  std::vector<uint8_t> bits(g.length);
  uint32_t s1 = ch.seed1 & ((1u << g.stages1) - 1), s2 = ch.seed2 & ((1u << g.stages2) - 1);
  for (uint32_t n = 0; n < g.length; n++) {
    if (ch.memory) {
      uint32_t bit = ch.slot * 1024 + n;
      bits[n] = (g.memory[bit / 64] >> (bit % 64)) & 1;
    } else {
      bits[n] = ((s1 >> (g.stages1 - 1)) ^ (s2 >> (g.stages2 - 1))) & 1;
      s1 = lfsr_step(s1, g.taps1, g.stages1);
      s2 = lfsr_step(s2, g.taps2, g.stages2);
    }
  }
  return bits;
}

bool legal(uint32_t code_inc, uint32_t spacing) {
  return 15ull * code_inc + (uint64_t(spacing + 1) << 29) < (1ull << 34);
}

int sample_value(bool sign, bool mag, uint32_t format) {
  int v = (mag && format != 0) ? 3 : 1;
  return sign ? -v : v;
}

const int kCos[8] = {2, 1, -1, -2, -2, -1, 1, 2};
const int kSin[8] = {1, 2, 2, 1, -1, -2, -2, -1};

struct RefResult {
  std::vector<Record> records;
  std::vector<int> has_boundary;  // per block
  std::vector<int> boundary_word;  // per block, -1 when none
  int refused = 0;
  std::vector<Slot> slots;
  int slots_bus_moved = 0;             // slots of jobs whose bus changed while they ran
  int taken_other_gen = 0;             // latches taken while a slot of another generation was held
  std::vector<Slot> held_latches;      // latches refused because the channel held a slot
  std::vector<uint32_t> held_epochs;   // records those latches would have marked
  int crossings[3][16] = {};
  std::vector<int> block_start_taps;  // per block, taps crossing on its first sample
};

// Per-sample channel straight from the numerics rules
RefResult reference(const Global& g, const Channel& ch, int chan, int channels) {
  RefResult out;
  const auto code = make_code(g, ch);
  const int64_t L = g.length;
  const int64_t unit = int64_t(1) << 32;
  int64_t epoch = 0;
  int64_t pos = int64_t(ch.chip) * unit + ch.frac;  // prompt phase within the epoch
  uint64_t carr = ch.carr_phase;
  uint32_t inc = ch.code_inc, cinc = ch.carr_inc;
  Cfg cfg = ch.cfg;
  bool pending = false;
  uint32_t pending_code = 0, pending_carr = 0;
  int64_t acc[3][2] = {}, tap_epoch[3] = {};
  int64_t dump[2][2] = {};
  uint32_t cur_cfg = cfg.pack(), dump_cfg = 0;
  bool cur_changed = false, dump_changed = false, cur_marker = false, dump_marker = false;
  bool latch_pending = false, held_pending = false;
  bool first = true;
  int64_t prev_epoch = 0;
  for (int b = 0; b < g.blocks; b++) {
    if (pending) {
      inc = pending_code;
      cinc = pending_carr;
      pending = false;
    }
    const Cfg host = ch.cfg_host[b];
    const bool host_legal = legal(inc, host.spacing);
    const int job = b * channels + chan;
    const Bus bus = bus_at_job(g, job);
    const bool latch_here = bus.latch && bus.sample / kSamplesPerBlock == g.first_block + b;
    const bool held = ((bus.held >> chan) & 1) && bus.hold_gen[chan] == ch.gen;
    const bool taken = latch_here && !held;
    if (latch_here && held) {
      Slot h;
      h.id = bus.id;
      h.low = uint32_t(bus.sample);
      h.seq = bus.seq;
      out.held_latches.push_back(h);
    }
    if (taken && ((bus.held >> chan) & 1)) out.taken_other_gen++;
    bool armed = true;
    int apply_word = -1;
    out.has_boundary.push_back(0);
    out.boundary_word.push_back(-1);
    out.block_start_taps.push_back(0);
    for (int j = 0; j < kSamplesPerBlock; j++) {
      const int w = j / 16;
      if (j % 16 == 0 && w == apply_word) {
        inc = ch.rate_code[b];
        cinc = ch.rate_carr[b];
      }
      const uint64_t sample = (g.first_block + b) * kSamplesPerBlock + j;
      const bool boundary = !first && epoch > prev_epoch;
      bool marker_now = latch_pending;
      if (boundary) {
        out.has_boundary[b] = 1;
        out.boundary_word[b] = w;
        bool differs = host.pack() != cfg.pack();
        if (host_legal) {
          cfg = host;
        } else if (differs) {
          out.refused++;
        }
        if (armed) {
          armed = false;
          if (w == kWordsPerBlock - 1) {
            pending = true;
            pending_code = ch.rate_code[b];
            pending_carr = ch.rate_carr[b];
          } else {
            apply_word = w + 1;
          }
        }
        // Prompt crossing flags
        dump_cfg = cur_cfg;
        dump_changed = cur_changed;
        dump_marker = cur_marker;
        cur_cfg = cfg.pack();
        cur_changed = host_legal && differs;
        cur_marker = marker_now;
        if (held_pending && !marker_now) out.held_epochs.push_back(uint32_t(epoch) & 0xFFFF);
        latch_pending = false;
        held_pending = false;
      }
      if (latch_here && sample == bus.sample) {
        if (taken) {
          Slot s;
          s.chip = uint32_t(pos / unit);
          s.frac = uint32_t(pos % unit);
          s.epoch = uint32_t(epoch) & 0xFFFF;
          s.carr_phase = uint32_t(carr);
          s.carr_cycles = uint32_t(carr >> 32);
          s.code_inc = inc;
          s.carr_inc = cinc;
          s.gen = ch.gen;
          s.id = bus.id;
          s.low = uint32_t(bus.sample);
          s.seq = bus.seq;
          out.slots.push_back(s);
          out.slots_bus_moved += bus_moves_during(g, job);
          latch_pending = true;
        } else {
          held_pending = true;
        }
      }
      const int64_t d = int64_t(cfg.spacing + 1) << 28;
      const int64_t tap_pos[3] = {pos + d, pos, pos - d};
      // Wiped sample
      const uint64_t word = (sample / 16) - g.first_block * kWordsPerBlock;
      const int k = int(sample % 16);
      const uint32_t bits = (g.slots[word] >> (4 * k)) & 0xF;
      const bool blanked = (g.blank[word] >> (k / 2)) & 1;
      int vi = sample_value(bits & 8, bits & 4, g.format);
      int vq = g.format >= 2 ? sample_value(bits & 2, bits & 1, g.format) : 0;
      const uint32_t octant = uint32_t(carr >> 29) & 7;
      const int wi = vi * kCos[octant] + vq * kSin[octant];
      const int wq = vq * kCos[octant] - vi * kSin[octant];
      for (int t = 0; t < 3; t++) {
        int64_t e = epoch, p = tap_pos[t];
        if (p >= L * unit) { e++; p -= L * unit; }
        if (p < 0) { e--; p += L * unit; }
        const int chip = code[p / unit] ? -1 : 1;
        if (first) {
          tap_epoch[t] = e;
        } else if (e > tap_epoch[t]) {
          out.crossings[t][k] = 1;
          if (j == 0) out.block_start_taps[b] |= 1 << t;
          if (t < 2) {
            dump[t][0] = acc[t][0];
            dump[t][1] = acc[t][1];
          } else if (tap_epoch[t] >= 0) {
            Record r;
            r.epoch = uint32_t(tap_epoch[t]) & 0xFFFF;
            r.gen = ch.gen;
            r.sums[0] = wrap20(dump[0][0]);
            r.sums[1] = wrap20(dump[0][1]);
            r.sums[2] = wrap20(dump[1][0]);
            r.sums[3] = wrap20(dump[1][1]);
            r.sums[4] = wrap20(acc[2][0]);
            r.sums[5] = wrap20(acc[2][1]);
            r.cfg = dump_cfg;
            r.changed = dump_changed;
            r.marker = dump_marker;
            out.records.push_back(r);
          }
          acc[t][0] = acc[t][1] = 0;
          tap_epoch[t] = e;
        }
        if (!blanked) {
          acc[t][0] += wi * chip;
          acc[t][1] += wq * chip;
        }
      }
      first = false;
      prev_epoch = epoch;
      pos += inc;
      if (pos >= L * unit) { pos -= L * unit; epoch++; }
      carr += uint64_t(int64_t(int32_t(cinc)));
    }
  }
  // Only records the run posted can be looked at
  auto unposted = [&](uint32_t epoch) {
    return std::none_of(out.records.begin(), out.records.end(), [&](const Record& r) { return r.epoch == epoch; });
  };
  out.held_epochs.erase(std::remove_if(out.held_epochs.begin(), out.held_epochs.end(), unposted),
                        out.held_epochs.end());
  return out;
}

struct RtlChannel {
  std::vector<Record> records;
  std::vector<std::pair<int, uint32_t>> wbs;  // has_epoch, epoch
  std::vector<uint32_t> wb_gens;
  int refused = 0;
  std::vector<Slot> slots;
};

struct Bench {
  Vtb_lane_top* top;
  std::mt19937_64 rng;
  uint64_t cycles = 0;
  void tick() {
    top->clk_i = 0;
    top->eval();
    top->clk_i = 1;
    top->eval();
    cycles++;
  }
};

int g_passed = 0, g_failed = 0;
int g_crossings[3][16] = {};
int g_word63_carry = 0;
int g_slots_bus_moved = 0, g_taken_other_gen = 0, g_held = 0;

void check(bool ok, const char* name, const char* what) {
  if (ok) {
    g_passed++;
  } else {
    g_failed++;
    std::printf("FAIL %s: %s\n", name, what);
  }
}

void drive_bus(Vtb_lane_top& top, const Bus& bus) {
  top.latch_valid_i = bus.latch;
  top.latch_sample_i = bus.sample;
  top.latch_id_i = bus.id;
  top.latch_seq_i = bus.seq;
  top.hold_held_i = bus.held;
  for (int w = 0; w < kHoldChannels * 2 / 32; w++) top.hold_gen_i[w] = 0;
  for (int c = 0; c < kHoldChannels; c++) top.hold_gen_i[c / 16] |= uint32_t(bus.hold_gen[c] & 3) << (c % 16 * 2);
}

std::string describe(const Slot& s) {
  char text[160];
  std::snprintf(text, sizeof text, "%u.%08x ep %u carr %08x:%08x gen %u id %04x low %08x seq %04x", s.chip, s.frac,
                s.epoch, s.carr_cycles, s.carr_phase, s.gen, s.id, s.low, s.seq);
  return text;
}

bool same_slot(const Slot& a, const Slot& e) {
  return a.chip == e.chip && a.frac == e.frac && a.epoch == e.epoch && a.carr_phase == e.carr_phase &&
         a.carr_cycles == e.carr_cycles && a.code_inc == e.code_inc && a.carr_inc == e.carr_inc &&
         a.gen == e.gen && a.id == e.id && a.low == e.low && a.seq == e.seq;
}

// Runs one scenario with several channels sharing the lane, round robin per block
void run_case(const char* name, Global g, std::vector<Channel> chans, uint64_t seed, double grant_prob,
              int max_block_cycles = 0) {
  Vtb_lane_top top;
  Bench bench{&top, std::mt19937_64(seed)};
  std::uniform_real_distribution<double> uni(0, 1);
  const int nch = int(chans.size());

  top.rst_ni = 0;
  top.format_i = g.format;
  top.taps1_i = g.taps1;
  top.taps2_i = g.taps2;
  top.stages1_i = g.stages1;
  top.stages2_i = g.stages2;
  top.length_i = g.length;
  drive_bus(top, bus_at_job(g, 0));
  for (int i = 0; i < 4; i++) bench.tick();
  top.rst_ni = 1;
  bench.tick();

  // Code memory through the host window
  for (int a = 0; a < 256; a++) {
    top.cm_req_i = 1;
    top.cm_we_i = 1;
    top.cm_addr_i = a;
    top.cm_wdata_i = g.memory[a];
    int guard = 0;
    do { bench.tick(); } while (!top.cm_ack_o && ++guard < 10);
    top.cm_req_i = 0;
    bench.tick();
  }
  bool readback_ok = true;
  for (int a = 0; a < 256; a += 37) {
    top.cm_req_i = 1;
    top.cm_we_i = 0;
    top.cm_addr_i = a;
    int guard = 0;
    do { bench.tick(); } while (!top.cm_ack_o && ++guard < 10);
    if (top.cm_rdata_o != g.memory[a]) readback_ok = false;
    top.cm_req_i = 0;
    bench.tick();
  }
  check(readback_ok, name, "code memory readback");

  std::vector<uint64_t> ring(kRingWords);
  std::vector<uint8_t> ring_blank(kRingWords);
  for (size_t w = 0; w < g.slots.size(); w++) {
    uint64_t stream_word = g.first_block * kWordsPerBlock + w;
    ring[stream_word % kRingWords] = g.slots[w];
    ring_blank[stream_word % kRingWords] = g.blank[w];
  }

  std::vector<RtlChannel> rtl(nch);
  std::deque<std::pair<int, uint32_t>> returns;  // cycle due, address
  int job_index = 0;
  const int total_jobs = nch * g.blocks;
  int wbs = 0;
  uint64_t words_in = 0;
  size_t next_step = 0;
  while (next_step < g.bus.size() && g.bus[next_step].job < 0) next_step++;
  uint64_t last_take = 0;
  int max_gap = 0;
  uint64_t guard = 0;
  while (wbs < total_jobs && guard++ < 400000) {
    // Latch bus and holds
    while (next_step < g.bus.size() &&
           words_in >= uint64_t(g.bus[next_step].job) * kWordsPerBlock + g.bus[next_step].word) {
      drive_bus(top, g.bus[next_step].state);
      next_step++;
    }
    // Job driver
    const int b = job_index / nch, c = job_index % nch;
    if (job_index < total_jobs) {
      const Channel& ch = chans[c];
      top.job_valid_i = 1;
      top.job_fresh_i = (b == 0);
      top.job_chan_i = c;
      top.job_gen_i = ch.gen;
      top.job_block_i = uint32_t(g.first_block + b);
      top.start_chip_i = ch.chip;
      top.start_frac_i = ch.frac;
      top.start_code_inc_i = ch.code_inc;
      top.start_carr_phase_i = ch.carr_phase;
      top.start_carr_inc_i = ch.carr_inc;
      top.start_cfg_i = ch.cfg.pack();
      top.cfg_host_i = ch.cfg_host[b].pack();
      top.rate_code_inc_i = ch.rate_code[b];
      top.rate_carr_inc_i = ch.rate_carr[b];
      top.code_source_i = ch.memory;
      top.code_slot_i = ch.slot;
      top.seed1_i = ch.seed1;
      top.seed2_i = ch.seed2;
    } else {
      top.job_valid_i = 0;
    }
    // Ring port
    top.ring_gnt_i = top.ring_req_o && uni(bench.rng) < grant_prob;
    top.ring_valid_i = 0;
    if (!returns.empty() && returns.front().first <= int(bench.cycles)) {
      top.ring_valid_i = 1;
      top.ring_slots_i = ring[returns.front().second];
      top.ring_blank_i = ring_blank[returns.front().second];
      returns.pop_front();
      words_in++;
    }
    top.clk_i = 0;
    top.eval();
    const bool take = top.job_valid_i && top.job_ready_o;
    const bool grant = top.ring_req_o && top.ring_gnt_i;
    const uint32_t addr = top.ring_addr_o;
    bench.tick();
    if (grant) returns.push_back({int(bench.cycles) + kReadLatency - 1, addr});
    if (take) {
      if (job_index > nch) max_gap = std::max(max_gap, int(bench.cycles - last_take));
      last_take = bench.cycles;
      job_index++;
    }
    // Outputs after the edge
    if (top.rec_valid_o) {
      Record r;
      r.epoch = top.rec_epoch_o;
      r.gen = top.rec_gen_o;
      const uint32_t raw[6] = {top.rec_ei_o, top.rec_eq_o, top.rec_pi_o, top.rec_pq_o, top.rec_li_o, top.rec_lq_o};
      for (int i = 0; i < 6; i++) r.sums[i] = wrap20(raw[i]);
      r.cfg = top.rec_cfg_o;
      r.changed = top.rec_changed_o;
      r.marker = top.rec_marker_o;
      rtl[top.rec_chan_o].records.push_back(r);
    }
    if (top.wb_valid_o) {
      rtl[top.wb_chan_o].wbs.push_back({top.wb_has_epoch_o, top.wb_epoch_o});
      rtl[top.wb_chan_o].wb_gens.push_back(top.wb_gen_o);
      wbs++;
    }
    if (top.refused_o) rtl[job_index % nch].refused++;
    if (top.slot_valid_o) {
      rtl[top.slot_chan_o].slots.push_back({top.slot_chip_o, top.slot_frac_o, top.slot_epoch_o,
                                            top.slot_carr_phase_o, top.slot_carr_cycles_o, top.slot_code_inc_o,
                                            top.slot_carr_inc_o, top.slot_gen_o, top.slot_id_o, top.slot_low_o,
                                            top.slot_seq_o});
    }
  }
  for (int i = 0; i < 4; i++) bench.tick();
  check(wbs == total_jobs, name, "all jobs written back");
  check(next_step == g.bus.size(), name, "every latch bus change driven");
  check(!top.busy_o && !top.rec_valid_o && !top.wb_valid_o, name, "idle at the end");
  if (max_block_cycles > 0) {
    char msg[96];
    std::snprintf(msg, sizeof msg, "cycles between jobs %d within %d", max_gap, max_block_cycles);
    check(max_gap <= max_block_cycles, name, msg);
  }

  for (int c = 0; c < nch; c++) {
    const RefResult ref = reference(g, chans[c], c, nch);
    const RtlChannel& got = rtl[c];
    for (int t = 0; t < 3; t++)
      for (int k = 0; k < 16; k++) g_crossings[t][k] |= ref.crossings[t][k];
    for (size_t b = 0; b + 1 < ref.boundary_word.size(); b++) g_word63_carry += ref.boundary_word[b] == 63;
    char msg[256];
    bool count_ok = got.records.size() == ref.records.size();
    std::snprintf(msg, sizeof msg, "channel %d record count rtl %zu ref %zu", c, got.records.size(),
                  ref.records.size());
    check(count_ok, name, msg);
    int bad = 0;
    for (size_t i = 0; i < std::min(got.records.size(), ref.records.size()); i++) {
      const Record& a = got.records[i];
      const Record& e = ref.records[i];
      bool same = a.epoch == e.epoch && a.gen == e.gen && a.cfg == e.cfg && a.changed == e.changed &&
                  a.marker == e.marker;
      for (int s = 0; s < 6; s++) same = same && a.sums[s] == e.sums[s];
      if (!same && bad++ < 3) {
        std::printf("  ch %d rec %zu rtl ep %u E %d %d P %d %d L %d %d cfg %x ch %d mk %d\n", c, i, a.epoch,
                    a.sums[0], a.sums[1], a.sums[2], a.sums[3], a.sums[4], a.sums[5], a.cfg, a.changed, a.marker);
        std::printf("  ch %d rec %zu ref ep %u E %d %d P %d %d L %d %d cfg %x ch %d mk %d\n", c, i, e.epoch,
                    e.sums[0], e.sums[1], e.sums[2], e.sums[3], e.sums[4], e.sums[5], e.cfg, e.changed, e.marker);
      }
    }
    std::snprintf(msg, sizeof msg, "channel %d records match (%d differ)", c, bad);
    check(bad == 0 && !ref.records.empty(), name, msg);
    if (chans[c].want_block_start != 0) {
      bool reached = false;
      for (int taps : ref.block_start_taps) reached = reached || taps == chans[c].want_block_start;
      std::snprintf(msg, sizeof msg, "channel %d crosses with taps %x on a block's first sample", c,
                    chans[c].want_block_start);
      check(reached, name, msg);
    }
    // Boundary flags of the next block
    int wb_bad = 0;
    for (size_t b = 0; b + 1 < ref.has_boundary.size() && b < got.wbs.size(); b++) {
      if (got.wbs[b].first != ref.has_boundary[b + 1]) wb_bad++;
    }
    std::snprintf(msg, sizeof msg, "channel %d next_has_epoch (%d differ)", c, wb_bad);
    check(wb_bad == 0, name, msg);
    const bool wb_gens_ok = std::all_of(got.wb_gens.begin(), got.wb_gens.end(),
                                        [&](uint32_t gen) { return gen == chans[c].gen; });
    std::snprintf(msg, sizeof msg, "channel %d write-back generation", c);
    check(wb_gens_ok, name, msg);
    std::snprintf(msg, sizeof msg, "channel %d spacing refusals rtl %d ref %d", c, got.refused, ref.refused);
    check(got.refused == ref.refused, name, msg);
    // Measurement slots, in order
    std::snprintf(msg, sizeof msg, "channel %d slot count rtl %zu ref %zu", c, got.slots.size(), ref.slots.size());
    check(got.slots.size() == ref.slots.size(), name, msg);
    int slot_bad = 0;
    for (size_t i = 0; i < std::min(got.slots.size(), ref.slots.size()); i++) {
      if (same_slot(got.slots[i], ref.slots[i])) continue;
      slot_bad++;
      std::printf("  ch %d slot %zu rtl %s\n", c, i, describe(got.slots[i]).c_str());
      std::printf("  ch %d slot %zu ref %s\n", c, i, describe(ref.slots[i]).c_str());
    }
    std::snprintf(msg, sizeof msg, "channel %d slots match (%d differ)", c, slot_bad);
    check(slot_bad == 0, name, msg);

    // Latches refused for a held slot leave neither a slot nor a marker
    for (const Slot& h : ref.held_latches) {
      const bool slot_seen = std::any_of(got.slots.begin(), got.slots.end(), [&](const Slot& s) {
        return s.low == h.low || (s.seq == h.seq && s.id == h.id);
      });
      std::snprintf(msg, sizeof msg, "channel %d held, no slot for latch %04x at %08x", c, h.seq, h.low);
      check(!slot_seen, name, msg);
    }
    for (uint32_t epoch : ref.held_epochs) {
      int found = 0;
      bool marked = false;
      for (const Record& r : got.records) {
        if (r.epoch != epoch) continue;
        found++;
        marked = marked || r.marker;
      }
      std::snprintf(msg, sizeof msg, "channel %d held, record of epoch %u posted once and unmarked", c, epoch);
      check(found == 1 && !marked, name, msg);
    }
    g_slots_bus_moved += ref.slots_bus_moved;
    g_taken_other_gen += ref.taken_other_gen;
    g_held += int(ref.held_epochs.size());
  }
}

uint32_t inc_for(double chips_per_sample) { return uint32_t(chips_per_sample * 4294967296.0); }

Global make_global(std::mt19937_64& rng, uint32_t format, int blocks, double blank_prob) {
  Global g;
  g.format = format;
  g.blocks = blocks;
  std::uniform_real_distribution<double> uni(0, 1);
  for (int w = 0; w < blocks * kWordsPerBlock; w++) {
    g.slots.push_back(rng());
    uint8_t blank = 0;
    for (int p = 0; p < 8; p++) blank |= (uni(rng) < blank_prob ? 1 : 0) << p;
    g.blank.push_back(blank);
  }
  for (auto& word : g.memory) word = rng();
  return g;
}

// Programmable LFSRs of seven stages each, with the 127-chip code they make
void use_short_lfsrs(Global& g) {
  g.length = 127;
  g.taps1 = 0x41;
  g.stages1 = 7;
  g.taps2 = 0x48;
  g.stages2 = 7;
}

Channel make_channel(std::mt19937_64& rng, const Global& g, double chips_per_sample, uint32_t spacing) {
  Channel ch;
  ch.chip = uint32_t(rng() % g.length);
  ch.frac = uint32_t(rng());
  ch.code_inc = inc_for(chips_per_sample) + uint32_t(rng() % 4096);
  ch.carr_phase = uint32_t(rng());
  ch.carr_inc = uint32_t(int32_t(rng() % 200000000) - 100000000);
  ch.cfg.spacing = spacing;
  ch.cfg.int_len = uint32_t(rng() % 32);
  ch.cfg.profile = uint32_t(rng() % 4);
  ch.seed1 = 0x3FF;
  ch.seed2 = uint32_t(rng() % 1023) + 1;
  for (int b = 0; b < g.blocks; b++) {
    ch.cfg_host.push_back(ch.cfg);
    ch.rate_code.push_back(ch.code_inc);
    ch.rate_carr.push_back(ch.carr_inc);
  }
  return ch;
}

// Start phase that puts the prompt boundary of epoch 1 at a given sample of the run
void place_boundary(Channel& ch, const Global& g, uint64_t sample) {
  const uint64_t span = (uint64_t(g.length) << 32);
  const uint64_t travel = uint64_t(ch.code_inc) * sample;
  const uint64_t start = (span - (travel % span)) % span;
  ch.chip = uint32_t(start >> 32);
  ch.frac = uint32_t(start);
  // Nudge so the crossing falls on the sample itself
  if (ch.frac == 0 && ch.chip == 0) ch.frac = 1;
}

// Start phase that puts the prompt phase at a given sample of the run at an epoch start plus
// offset, in 2^-32 chip (negative offsets fall just before the epoch start)
void place_prompt(Channel& ch, const Global& g, uint64_t sample, int64_t offset) {
  const int64_t span = int64_t(g.length) << 32;
  const int64_t travel = int64_t(uint64_t(ch.code_inc) * sample % uint64_t(span));
  const int64_t start = ((offset - travel) % span + span) % span;
  ch.chip = uint32_t(start >> 32);
  ch.frac = uint32_t(start);
}

// Channel whose taps in `taps` (bit 0 early, 1 prompt, 2 late) all cross on the first sample
// of block `block`, and no other tap does
Channel block_start_channel(std::mt19937_64& rng, const Global& g, double chips_per_sample,
                            uint32_t spacing, int taps, int block) {
  Channel ch = make_channel(rng, g, chips_per_sample, spacing);
  ch.code_inc = inc_for(chips_per_sample);
  for (int b = 0; b < g.blocks; b++) ch.rate_code[b] = ch.code_inc;
  const int64_t inc = ch.code_inc;
  const int64_t d = int64_t(spacing + 1) << 28;
  int64_t offset = 0;
  switch (taps) {
    case 1:  // early alone
      offset = -std::max(d - inc / 2, d / 2);
      break;
    case 3:  // early and prompt
      offset = std::min(d, inc - d) / 2;
      break;
    case 6:  // prompt and late
      offset = (std::max(d, inc - d) + inc) / 2;
      break;
    case 7:  // all three
      offset = inc / 2;
      break;
    default:  // late alone
      offset = (std::max(d, inc) + d + inc) / 2;
      break;
  }
  place_prompt(ch, g, uint64_t(block) * kSamplesPerBlock, offset);
  ch.want_block_start = taps;
  return ch;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(20240611);

  // Basic: three formats, C/A length, 4 and 5.7 samples per chip, random grants
  for (uint32_t format = 0; format < 3; format++) {
    Global g = make_global(rng, format, 10, 0.0);
    std::vector<Channel> chans;
    for (int c = 0; c < 4; c++) chans.push_back(make_channel(rng, g, c % 2 ? 1.023 / 4.092 : 0.179, 0));
    char name[32];
    std::snprintf(name, sizeof name, "format%u", format);
    run_case(name, g, chans, rng(), 0.7);
  }

  // Throughput with immediate grants
  {
    Global g = make_global(rng, 2, 8, 0.05);
    std::vector<Channel> chans;
    for (int c = 0; c < 4; c++) chans.push_back(make_channel(rng, g, 0.179, 3));
    run_case("throughput", g, chans, rng(), 1.0, 72);
  }

  // Blanking
  {
    Global g = make_global(rng, 2, 8, 0.3);
    std::vector<Channel> chans;
    for (int c = 0; c < 3; c++) chans.push_back(make_channel(rng, g, 0.2, c));
    run_case("blanking", g, chans, rng(), 0.8);
  }

  // Every spacing, changed at run time, with a slow code
  {
    Global g = make_global(rng, 1, 12, 0.0);
    std::vector<Channel> chans;
    for (int c = 0; c < 8; c++) {
      Channel ch = make_channel(rng, g, 0.128, uint32_t(c));
      for (int b = 3; b < g.blocks; b++) ch.cfg_host[b].spacing = uint32_t((c + 3) % 8);
      for (int b = 7; b < g.blocks; b++) ch.cfg_host[b].int_len = (ch.cfg.int_len + 1) % 32;
      chans.push_back(ch);
    }
    run_case("spacings", g, chans, rng(), 0.75);
  }

  // Illegal spacing change at 4.092 MHz is refused
  {
    Global g = make_global(rng, 0, 10, 0.0);
    std::vector<Channel> chans;
    for (int c = 0; c < 3; c++) {
      Channel ch = make_channel(rng, g, 1.023 / 4.092, 0);
      ch.code_inc = inc_for(1.023 / 4.092);
      for (int b = 0; b < g.blocks; b++) ch.rate_code[b] = ch.code_inc;
      for (int b = 2; b < g.blocks; b++) ch.cfg_host[b].spacing = 5;
      chans.push_back(ch);
    }
    run_case("refused", g, chans, rng(), 0.9);
  }

  // Rate changes, with the boundary in word 63 so the rates carry into the next block
  {
    Global g = make_global(rng, 2, 12, 0.0);
    std::vector<Channel> chans;
    for (int c = 0; c < 4; c++) {
      Channel ch = make_channel(rng, g, 0.25, 1);
      place_boundary(ch, g, uint64_t(2) * kSamplesPerBlock + 63 * 16 + 3 + c * 4);
      for (int b = 0; b < g.blocks; b++) {
        ch.rate_code[b] = ch.code_inc + uint32_t(b * 1000003);
        ch.rate_carr[b] = ch.carr_inc + uint32_t(b * 7777777);
      }
      chans.push_back(ch);
    }
    run_case("rates_word63", g, chans, rng(), 0.7);
  }

  // Code memory source with a short code
  {
    Global g = make_global(rng, 2, 10, 0.0);
    g.length = 511;
    std::vector<Channel> chans;
    for (int c = 0; c < 4; c++) {
      Channel ch = make_channel(rng, g, 0.12, uint32_t(c * 2));
      ch.memory = true;
      ch.slot = uint32_t(c * 3 + 1);
      chans.push_back(ch);
    }
    run_case("memory", g, chans, rng(), 0.7);
  }

  // Programmable LFSRs with a short code
  {
    Global g = make_global(rng, 1, 10, 0.0);
    use_short_lfsrs(g);
    std::vector<Channel> chans;
    for (int c = 0; c < 3; c++) {
      Channel ch = make_channel(rng, g, 0.06, uint32_t(c));
      ch.seed2 = uint32_t(c + 5);
      chans.push_back(ch);
    }
    run_case("short_lfsr", g, chans, rng(), 0.7);
  }

  // Measurement latch
  for (int t = 0; t < 3; t++) {
    Global g = make_global(rng, 2, 8, 0.0);
    BusStep step;
    step.state.latch = true;
    step.state.sample = g.first_block * kSamplesPerBlock + 2500 + uint64_t(rng() % 3000);
    step.state.id = 0x1234 + t;
    step.state.seq = 0x8000 + t;
    g.bus.push_back(step);
    std::vector<Channel> chans;
    for (int c = 0; c < 3; c++) {
      chans.push_back(make_channel(rng, g, 0.2 + 0.02 * c, 2));
      chans.back().gen = uint32_t(c + t) % 4;
    }
    char name[32];
    std::snprintf(name, sizeof name, "latch%d", t);
    run_case(name, g, chans, rng(), 0.8);
  }

  // Latch bus moving while jobs run, above 2^32 samples so the low half differs from the sample
  {
    Global g = make_global(rng, 2, 18, 0.0);
    g.first_block = (uint64_t(3) << 22) + 40;
    use_short_lfsrs(g);
    std::vector<Channel> chans;
    for (int c = 0; c < 3; c++) {
      Channel ch = make_channel(rng, g, 0.1, uint32_t(c));
      ch.seed2 = uint32_t(c + 9);
      ch.gen = uint32_t(c + 1);
      chans.push_back(ch);
    }
    Bus bus;
    for (int c = 0; c < 3; c++) bus.hold_gen[c] = uint8_t(chans[c].gen);
    auto at = [&](int job, int word, bool latch, int block, uint32_t offset, uint32_t id, uint32_t seq) {
      bus.latch = latch;
      bus.sample = (g.first_block + block) * kSamplesPerBlock + offset;
      bus.id = id;
      bus.seq = seq;
      g.bus.push_back({job, word, bus});
    };
    at(-1, 0, true, 3, 517, 0x1101, 0x0011);
    at(3 * 3 + 1, 20, true, 3, 900, 0x1102, 0x0012);    // before the latch word of channel 1
    at(4 * 3 + 2, 50, true, 7, 3, 0x1103, 0x0013);
    at(7 * 3 + 1, 1, false, 7, 600, 0x1104, 0x0014);    // withdrawn after channel 1 took it
    at(9 * 3 + 2, 40, true, 9, 1000, 0x1105, 0x0015);   // every block 9 job has started
    at(11 * 3 + 0, 63, true, 14, 1023, 0x1106, 0xFFFF);
    at(15 * 3 + 0, 30, true, 15, 64, 0x1107, 0x0000);
    run_case("latch_moves", g, chans, rng(), 0.8);
  }

  // Held slots: the same generation blocks the latch, another generation does not
  {
    Global g = make_global(rng, 1, 14, 0.0);
    use_short_lfsrs(g);
    const uint32_t gens[6] = {1, 2, 3, 0, 1, 2};
    std::vector<Channel> chans;
    for (int c = 0; c < 6; c++) {
      Channel ch = make_channel(rng, g, 0.09, uint32_t(c % 3));
      ch.seed2 = uint32_t(c + 3);
      ch.gen = gens[c];
      chans.push_back(ch);
    }
    Bus bus;
    // Channels the bench does not run hold slots at random
    for (int c = 6; c < kHoldChannels; c++) {
      bus.held |= (rng() & 1) << c;
      bus.hold_gen[c] = uint8_t(rng() % 4);
    }
    auto hold = [&](int chan, bool held, uint32_t gen_flip) {
      bus.held = (bus.held & ~(uint64_t(1) << chan)) | (uint64_t(held) << chan);
      bus.hold_gen[chan] = uint8_t(gens[chan] ^ gen_flip);
    };
    auto latch = [&](int block, uint32_t offset, uint32_t id, uint32_t seq) {
      bus.latch = true;
      bus.sample = (g.first_block + block) * kSamplesPerBlock + offset;
      bus.id = id;
      bus.seq = seq;
    };

    latch(2, 300, 0x2201, 0x0101);
    hold(0, true, 0);
    hold(1, true, 1);
    hold(2, false, 0);
    hold(3, false, 0);
    hold(4, true, 0);
    hold(5, true, 3);
    g.bus.push_back({-1, 0, bus});
    hold(3, true, 0);  // after channel 3 took the latch
    g.bus.push_back({2 * 6 + 3, 5, bus});
    hold(4, false, 0);  // after channel 4 was refused it
    g.bus.push_back({2 * 6 + 4, 5, bus});

    latch(6, 777, 0x2202, 0x0102);
    hold(0, true, 2);
    hold(1, true, 0);
    hold(2, true, 0);
    hold(3, false, 0);
    hold(4, true, 1);
    hold(5, true, 0);
    g.bus.push_back({4 * 6 + 0, 30, bus});

    latch(10, 5, 0x2203, 0x0103);
    for (int c = 0; c < 6; c++) hold(c, true, 0);
    hold(2, true, 1);
    g.bus.push_back({8 * 6 + 5, 10, bus});
    for (int c = 0; c < 6; c++) hold(c, false, 0);  // released within block 10
    g.bus.push_back({10 * 6 + 2, 33, bus});
    run_case("latch_hold", g, chans, rng(), 0.8);
  }

  // Random latches and holds
  for (int t = 0; t < 2; t++) {
    Global g = make_global(rng, uint32_t(t + 1), 16, 0.02);
    use_short_lfsrs(g);
    const int nch = 8;
    std::vector<Channel> chans;
    for (int c = 0; c < nch; c++) {
      Channel ch = make_channel(rng, g, 0.06 + 0.007 * c, uint32_t(c % 4));
      ch.seed2 = uint32_t(c + 17);
      ch.gen = uint32_t(rng() % 4);
      chans.push_back(ch);
    }
    Bus bus;
    for (int job = -1; job < nch * g.blocks; job += 1 + int(rng() % 6)) {
      const int round = std::max(job, 0) / nch;
      bus.latch = rng() % 5 != 0;
      bus.sample = (g.first_block + round + rng() % 3) * kSamplesPerBlock + rng() % kSamplesPerBlock;
      bus.id = uint32_t(rng()) & 0xFFFF;
      bus.seq = uint32_t(rng()) & 0xFFFF;
      bus.held = rng();
      for (int c = 0; c < kHoldChannels; c++) bus.hold_gen[c] = uint8_t(rng() % 4);
      g.bus.push_back({job, 1 + int(rng() % 63), bus});
    }
    char name[32];
    std::snprintf(name, sizeof name, "latch_random%d", t);
    run_case(name, g, chans, rng(), 0.75);
  }

  // Taps crossing on a block's first sample, at the listed settings that allow each pattern
  {
    struct Setting {
      double chips_per_sample;
      uint32_t spacing;
    };
    const Setting settings[] = {{0.25, 0},   {1.023 / 5.0, 0}, {1.023 / 5.0, 1}, {1.023 / 5.0, 2},
                                {0.179, 0},  {0.1279, 0},      {0.1279, 1},      {0.0639, 0}};
    const int patterns[] = {3, 7, 1, 6, 4};
    for (int taps : patterns) {
      Global g = make_global(rng, 2, 10, 0.05);
      std::vector<Channel> chans;
      int index = 0;
      for (const Setting& s : settings) {
        const int64_t inc = int64_t(inc_for(s.chips_per_sample));
        const int64_t d = int64_t(s.spacing + 1) << 28;
        const bool possible = (taps == 3 && inc > d) || (taps == 7 && inc > 2 * d) ||
                              (taps == 6 && inc > d) || taps == 1 || taps == 4;
        if (!possible) continue;
        chans.push_back(block_start_channel(rng, g, s.chips_per_sample, s.spacing, taps, 2 + index++ % 3));
      }
      char name[32];
      std::snprintf(name, sizeof name, "block_start_taps%d", taps);
      run_case(name, g, chans, rng(), 0.8);
    }
  }

  // Coverage: every tap crossed at every sample of a word, and a boundary in word 63
  int covered = 0;
  for (int t = 0; t < 3; t++)
    for (int k = 0; k < 16; k++) covered += g_crossings[t][k];
  char msg[64];
  std::snprintf(msg, sizeof msg, "tap crossing offsets covered %d of 48", covered);
  check(covered == 48, "coverage", msg);
  check(g_word63_carry > 0, "coverage", "prompt boundary in word 63");
  check(g_slots_bus_moved > 0, "coverage", "slot of a job whose latch bus changed while it ran");
  check(g_taken_other_gen > 0, "coverage", "latch taken with a slot of another generation held");
  check(g_held > 0, "coverage", "latch refused with a slot of the job's generation held");
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
