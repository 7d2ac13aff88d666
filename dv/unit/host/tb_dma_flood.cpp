// DMA writer with every source at its closest legal spacing, checked against a port-level model of the rings
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <unordered_map>

#include "Vmsl_dma_writer.h"
#include "msl_regs.h"
#include "tb_bits.h"
#include "verilated.h"

namespace {

constexpr int kRings = 3;
constexpr int kBufferDepth = 8;
constexpr int kBeats = 8;
constexpr int kReadIndexLag = 3;
constexpr int kHistory = 16;
constexpr uint64_t kNever = UINT64_MAX;
// Cycles from the issue decision to AWVALID
constexpr uint64_t kIssueToAw = 3;
// Closest spacing of two records of one source at the writer inputs (epoch, measurement, navigation)
constexpr uint64_t kSpacing[kRings] = {8, 7, 8};

struct Record {
  uint64_t beat[kBeats];
};

bool same(const Record& a, const Record& b) {
  for (int i = 0; i < kBeats; i++)
    if (a.beat[i] != b.beat[i]) return false;
  return true;
}

struct Burst {
  int ring;
  Record data;
  uint64_t addr;
  uint64_t issue;
};

struct Response {
  int ring;
  int resp;
  uint64_t due;
  uint64_t issue;
  uint64_t addr;
  Record data;
};

// A burst from its issue, three cycles before AWVALID, to its write response
struct Flight {
  uint64_t issue;
  uint64_t answer = kNever;
};

// Ring state as seen from the ports. A record stays in its ring's buffer from the cycle it is
// accepted until the last beat of its burst is taken or the writer drops it for its ring. A burst
// issued before the ring's last enable is old: it still writes memory, but its OKAY response does
// not count in the write index. From an error until the restart no response counts, and each
// burst of the current generation answered in that time is a drop, as are those still in flight
// at an enable.
struct RingModel {
  bool enable = false;
  uint64_t base = 0;
  int size_log2 = 0;
  uint32_t read_index = 0;
  uint32_t read_history[kReadIndexLag] = {};
  uint32_t write_index = 0;
  bool halted = false;
  std::deque<Record> buffer;
  size_t issued = 0;
  uint32_t drops_seen = 0;
  uint64_t halted_at = 0;

  // Bursts seen issued, oldest first, and the enables that made some of them old
  std::deque<Flight> flights;
  std::deque<uint64_t> syncs;
  uint64_t last_sync = 0;
  bool synced = false;

  // Per cycle: the write index after the cycle's edge, and the ring inputs and BUSY during it
  uint32_t write_index_after[kHistory] = {};
  bool enable_at[kHistory] = {};
  uint64_t base_at[kHistory] = {};
  int size_log2_at[kHistory] = {};
  bool busy_at[kHistory] = {};

  // Record counted in the write index for each slot since the last enable
  std::map<uint32_t, Record> counted;

  // Drops of records the write index never covers: answered this cycle, and at an enable while
  // halted, checked once every burst issued before it has shown its AW request
  uint32_t uncovered_now = 0;
  bool enable_halted = false;
  uint64_t enable_halted_at = 0;
  uint32_t enable_halted_drops = 0;

  uint64_t offered = 0;
  uint64_t accepted = 0;
  uint64_t overflows = 0;
  uint64_t ring_drops = 0;
  uint64_t written = 0;
  uint64_t halted_written = 0;
  uint64_t uncovered = 0;
  uint64_t errors = 0;
  uint64_t old_written = 0;
  uint64_t old_errors = 0;
  uint64_t busy_enables = 0;
  uint64_t sync_responses = 0;
  uint64_t restarts_ignored = 0;
  uint64_t restarts_taken = 0;
  uint64_t enabled_halted_live = 0;

  uint32_t size() const { return 1u << size_log2; }

  bool old(const Flight& f) const { return synced && last_sync > f.issue; }

  // Bursts of the current generation not yet answered
  int live() const {
    int n = 0;
    for (const Flight& f : flights)
      if (f.answer == kNever && !old(f)) n++;
    return n;
  }

  int unanswered() const {
    int n = 0;
    for (const Flight& f : flights)
      if (f.answer == kNever) n++;
    return n;
  }

  // Live bursts after the edge of cycle j, as the writer counts them
  int live_after(uint64_t j) const {
    int n = 0;
    for (const Flight& f : flights) {
      if (f.issue > j || (f.answer != kNever && f.answer <= j)) continue;
      bool made_old = false;
      for (uint64_t s : syncs)
        if (s > f.issue && s <= j) made_old = true;
      if (!made_old) n++;
    }
    return n;
  }

  // Some burst in flight after the edge of cycle j
  bool busy_after(uint64_t j) const {
    for (const Flight& f : flights)
      if (f.issue <= j && (f.answer == kNever || f.answer > j)) return true;
    return false;
  }
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) { dut_ = new Vmsl_dma_writer; }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  int passed = 0;
  int failed = 0;

  // Slave and host behaviour
  int aw_ready_pct = 50;
  int w_ready_pct = 50;
  int b_delay_max = 12;
  int error_pct = 0;
  bool host_consumes = true;

  void check(bool ok, const char* what) {
    if (ok) {
      passed++;
    } else {
      failed++;
      if (failed <= 20) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle_, what);
    }
  }

  void reset() {
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    dut_->eval();
    for (int i = 0; i < 4; i++) tick();
    dut_->rst_ni = 1;
    dut_->eval();
  }

  // Like a RING_CFG write, so only an enable syncs the write index. The sync is driven in the
  // next cycle, and with answer_at_sync the ring's oldest waiting response comes in that cycle.
  void configure(int ring, bool enable, uint64_t base, int size_log2, bool answer_at_sync = false) {
    RingModel& m = ring_[ring];
    m.enable = enable;
    m.base = base;
    m.size_log2 = size_log2;
    if (!enable) return;
    if (m.unanswered() || m.issued || busy(ring)) m.busy_enables++;
    m.write_index = m.read_index;
    m.last_sync = cycle_;
    m.synced = true;
    m.syncs.push_back(cycle_);
    m.counted.clear();
    if (m.halted) {
      check(!m.enable_halted, "enables of a halted ring at least three cycles apart");
      m.enable_halted = true;
      m.enable_halted_at = cycle_;
    }
    sync_[ring] = true;
    if (answer_at_sync) answer_ring_ = ring;
  }

  bool busy(int ring) const { return getf(dut_->ring_status_o, ring_fields::kBusy + ring, 1); }

  // Run until BUSY of the ring reads 0
  bool wait_idle(int ring, int limit) {
    for (int i = 0; i < limit; i++) {
      if (!busy(ring)) return true;
      paced(1);
    }
    return false;
  }

  // Offer pattern: bit r of the mask offers a record to ring r this cycle
  void offer(unsigned mask) {
    offer_mask_ = mask;
    for (int r = 0; r < kRings; r++) {
      if (!(mask >> r & 1)) continue;
      if (offered_any_[r]) min_gap_[r] = std::min(min_gap_[r], cycle_ - last_offer_[r]);
      offered_any_[r] = true;
      last_offer_[r] = cycle_;
    }
    if (mask == (1u << kRings) - 1) lined_up++;
    if ((mask & 0x2u) && offered_any_[0] && cycle_ - last_offer_[0] < spacing[0])
      meas_phases |= 1u << (cycle_ - last_offer_[0]);
  }

  // Every source in the set offers in one cycle, as soon as each may, and then at its spacing
  // plus up to extra cycles
  void line_up(unsigned sources, int extra) {
    uint64_t start = cycle_;
    for (int r = 0; r < kRings; r++)
      if (offered_any_[r]) start = std::max(start, last_offer_[r] + spacing[r]);
    for (int r = 0; r < kRings; r++) {
      active_[r] = sources >> r & 1;
      next_offer_[r] = start;
      extra_[r] = extra;
    }
  }

  void paced(int cycles) {
    for (int i = 0; i < cycles; i++) {
      unsigned mask = 0;
      for (int r = 0; r < kRings; r++) {
        if (!active_[r] || cycle_ < next_offer_[r]) continue;
        mask |= 1u << r;
        uint64_t slack = extra_[r] ? rng_() % uint64_t(extra_[r] + 1) : 0;
        next_offer_[r] = cycle_ + spacing[r] + slack;
      }
      offer(mask);
      step();
    }
  }

  uint64_t spacing[kRings] = {kSpacing[0], kSpacing[1], kSpacing[2]};
  uint64_t min_gap(int r) const { return min_gap_[r]; }
  void clear_gaps() {
    for (int r = 0; r < kRings; r++) min_gap_[r] = UINT64_MAX;
    lined_up = 0;
    taken_together = 0;
    meas_phases = 0;
  }
  int lined_up = 0;
  int taken_together = 0;
  unsigned meas_phases = 0;  // bit k: a measurement record k cycles after an epoch record

  void step() {
    drive();
    observe();
    for (int r = 0; r < kRings; r++)
      ring_[r].write_index_after[cycle_ % kHistory] = ring_[r].write_index;
    tick();
    for (int r = 0; r < kRings; r++) {
      uint32_t seen = uint32_t(getf(dut_->ring_status_o, ring_fields::kWriteIndex + 32 * r, 32));
      if (seen != ring_[r].write_index) {
        check(false, "write index follows the model in every cycle");
        if (failed <= 20)
          std::printf("  ring %d: write index %u, model %u\n", r, seen, ring_[r].write_index);
      }
    }
    account_drops();
    if (host_consumes) consume();
  }

  // Offer nothing until every record has left and the bus is quiet
  bool drain(int limit) {
    int quiet = 0;
    line_up(0, 0);
    for (int i = 0; i < limit; i++) {
      offer(0);
      step();
      quiet = idle() ? quiet + 1 : 0;
      if (quiet > 40) return true;
    }
    return false;
  }

  // A halted ring is restarted whether or not it is busy. The restart waits three cycles after
  // the error, by which time any burst issued in the error's cycle has shown its AW request, so
  // that the model knows whether the restart is taken.
  void restart_halted() {
    for (int r = 0; r < kRings; r++) {
      if (getf(dut_->ring_status_o, ring_fields::kHalted + r, 1) && cycle_ >= ring_[r].halted_at + 3)
        restart_[r] = true;
    }
  }

  void summary(const char* phase) {
    for (int r = 0; r < kRings; r++) {
      const RingModel& m = ring_[r];
      std::printf(
          "after %s, ring %d: offered %llu accepted %llu buffer-full %llu ring drops %llu written %llu "
          "errors %llu uncovered %llu\n",
          phase, r, (unsigned long long)m.offered, (unsigned long long)m.accepted,
          (unsigned long long)m.overflows, (unsigned long long)m.ring_drops,
          (unsigned long long)m.written, (unsigned long long)m.errors, (unsigned long long)m.uncovered);
    }
  }

  void final_checks(const char* phase) {
    for (int r = 0; r < kRings; r++) {
      RingModel& m = ring_[r];
      check(m.buffer.empty() && m.unanswered() == 0, "every accepted record has left its buffer");
      check(!busy(r), "BUSY 0 once every burst is answered");
      check(m.accepted == m.written + m.halted_written + m.old_written + m.errors + m.ring_drops,
            "every accepted record is written, answered with an error or dropped for its ring");
      check(!m.enable_halted, "drops at an enable while halted checked");
      check(m.offered == m.accepted + m.overflows, "every offered record accepted or counted");
      check(uint32_t(getf(dut_->ring_status_o, ring_fields::kWriteIndex + 32 * r, 32)) == m.write_index,
            "write index counts the OKAY responses");
      // Records the host has not read yet are still in memory
      uint32_t mask = m.size() - 1;
      for (uint32_t i = m.read_index; i != m.write_index; i++) {
        auto counted = m.counted.find(i & mask);
        auto stored = memory_.find(m.base + 64ull * (i & mask));
        if (counted == m.counted.end() || stored == memory_.end() ||
            !same(counted->second, stored->second)) {
          check(false, "unread slot holds the record counted for it");
          break;
        }
      }
    }
    summary(phase);
  }

  const RingModel& ring(int r) const { return ring_[r]; }
  void reseed(uint64_t seed) { rng_.seed(seed); }
  uint64_t pick(uint64_t n) { return rng_() % n; }

 private:
  Vmsl_dma_writer* dut_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint32_t serial_ = 0;
  unsigned offer_mask_ = 0;
  bool active_[kRings] = {};
  uint64_t next_offer_[kRings] = {};
  int extra_[kRings] = {};
  bool offered_any_[kRings] = {};
  uint64_t last_offer_[kRings] = {};
  uint64_t min_gap_[kRings] = {UINT64_MAX, UINT64_MAX, UINT64_MAX};
  RingModel ring_[kRings];
  bool sync_[kRings] = {};
  bool restart_[kRings] = {};
  bool overflow_now_[kRings] = {};

  std::deque<Burst> aw_order_;
  std::deque<Response> b_queue_;
  std::unordered_map<uint64_t, Record> memory_;
  bool aw_seen_ = false;
  int answer_ring_ = -1;
  uint64_t aw_issue_ = 0;
  uint64_t aw_expected_ = 0;
  bool b_presenting_ = false;
  Response b_current_{};
  bool w_open_ = false;
  Burst w_current_{};
  int w_beat_ = 0;

  bool chance(int pct) { return int(rng_() % 100) < pct; }

  void tick() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    cycle_++;
  }

  bool idle() {
    for (int r = 0; r < kRings; r++)
      if (!ring_[r].buffer.empty() || ring_[r].unanswered()) return false;
    return aw_order_.empty() && b_queue_.empty() && !b_presenting_ && !dut_->busy_o;
  }

  Record make_record(int r) {
    Record rec;
    rec.beat[0] = (uint64_t(serial_++) << 8) | uint64_t(r);
    for (int b = 1; b < kBeats; b++) rec.beat[b] = rng_();
    return rec;
  }

  void drive() {
    set_record(0, false, Record{});
    set_record(1, false, Record{});
    set_record(2, false, Record{});
    int taken = 0;
    for (int r = 0; r < kRings; r++) {
      RingModel& m = ring_[r];
      overflow_now_[r] = false;
      if (!(offer_mask_ >> r & 1)) continue;
      Record rec = make_record(r);
      set_record(r, true, rec);
      m.offered++;
      // The buffer decides on the records that left before this cycle
      if (m.buffer.size() < size_t(kBufferDepth)) {
        m.buffer.push_back(rec);
        m.accepted++;
        taken++;
      } else {
        overflow_now_[r] = true;
        m.overflows++;
      }
    }
    if (taken == kRings) taken_together++;

    for (int r = 0; r < kRings; r++) {
      RingModel& m = ring_[r];
      m.enable_at[cycle_ % kHistory] = m.enable;
      m.base_at[cycle_ % kHistory] = m.base;
      m.size_log2_at[cycle_ % kHistory] = m.size_log2;
      setf(dut_->ring_ctrl_i, ring_fields::kEnable + r, 1, m.enable);
      setf(dut_->ring_ctrl_i, ring_fields::kBase + 40 * r, 40, m.base);
      setf(dut_->ring_ctrl_i, ring_fields::kSizeLog2 + 5 * r, 5, uint64_t(m.size_log2));
      setf(dut_->ring_ctrl_i, ring_fields::kReadIndex + 32 * r, 32, m.read_index);
      setf(dut_->ring_ctrl_i, ring_fields::kSync + r, 1, sync_[r]);
      setf(dut_->ring_ctrl_i, ring_fields::kRestart + r, 1, restart_[r]);
      setf(dut_->ring_ctrl_i, ring_fields::kDropsClear + r, 1, 0);
    }

    dut_->m_axi_awready_i = chance(aw_ready_pct);
    dut_->m_axi_wready_i = chance(w_ready_pct);
    // Responses of one ID keep their order, responses of different IDs do not
    if (!b_presenting_ && !b_queue_.empty()) {
      int ring = b_queue_[size_t(rng_() % b_queue_.size())].ring;
      bool forced = false;
      for (const Response& response : b_queue_)
        if (response.ring == answer_ring_) forced = true;
      if (forced) ring = answer_ring_;
      size_t pick = 0;
      while (b_queue_[pick].ring != ring) pick++;
      if (b_queue_[pick].due <= cycle_ || forced) {
        b_current_ = b_queue_[pick];
        b_queue_.erase(b_queue_.begin() + long(pick));
        b_presenting_ = true;
      }
    }
    answer_ring_ = -1;
    dut_->m_axi_bvalid_i = b_presenting_;
    dut_->m_axi_bid_i = b_presenting_ ? b_current_.ring : 0;
    dut_->m_axi_bresp_i = b_presenting_ ? b_current_.resp : 0;
    dut_->eval();
  }

  void set_record(int r, bool valid, const Record& rec) {
    if (r == 0) {
      dut_->epoch_valid_i = valid;
      for (int b = 0; b < kBeats; b++) setf(dut_->epoch_rec_i, 64 * b, 64, rec.beat[b]);
    } else if (r == 1) {
      dut_->meas_valid_i = valid;
      for (int b = 0; b < kBeats; b++) setf(dut_->meas_rec_i, 64 * b, 64, rec.beat[b]);
    } else {
      dut_->nav_valid_i = valid;
      for (int b = 0; b < kBeats; b++) setf(dut_->nav_rec_i, 64 * b, 64, rec.beat[b]);
    }
  }

  void observe() {
    // A new AWVALID dates the issue decision. The ring's slot is the write index plus the live
    // bursts as they stood two cycles before the decision, because the occupancy pipeline is two
    // registers deep.
    if (dut_->m_axi_awvalid_o && !aw_seen_) {
      int r = dut_->m_axi_awid_o;
      aw_seen_ = true;
      aw_issue_ = cycle_ - kIssueToAw;
      if (r < kRings) {
        RingModel& m = ring_[r];
        uint64_t before = aw_issue_ - 2;
        uint32_t index = m.write_index_after[before % kHistory] + uint32_t(m.live_after(before));
        uint32_t mask = (1u << m.size_log2_at[aw_issue_ % kHistory]) - 1;
        aw_expected_ = m.base_at[aw_issue_ % kHistory] + 64ull * (index & mask);
        check(m.enable_at[aw_issue_ % kHistory], "AW issued for an enabled ring");
        m.flights.push_back(Flight{aw_issue_});
      }
    }

    if (dut_->m_axi_awvalid_o && dut_->m_axi_awready_i) {
      int r = dut_->m_axi_awid_o;
      aw_seen_ = false;
      if (r >= kRings) {
        check(false, "AW id names a ring");
      } else {
        RingModel& m = ring_[r];
        if (dut_->m_axi_awaddr_o != aw_expected_) {
          check(false, "AW address at write index plus live bursts");
          if (failed <= 20)
            std::printf("  ring %d: address %llx, model %llx\n", r,
                        (unsigned long long)dut_->m_axi_awaddr_o, (unsigned long long)aw_expected_);
        }
        check(m.issued < m.buffer.size(), "AW issued for a record in the buffer");
        m.issued++;
        aw_order_.push_back(Burst{r, {}, dut_->m_axi_awaddr_o, aw_issue_});
      }
    }

    // BUSY two cycles back, when every issue it covers has shown its AWVALID
    for (int r = 0; r < kRings; r++) {
      RingModel& m = ring_[r];
      m.busy_at[cycle_ % kHistory] = busy(r);
      if (cycle_ < 8) continue;
      uint64_t j = cycle_ - 2;
      bool seen = m.busy_at[j % kHistory];
      if (seen != m.busy_after(j - 1)) {
        check(false, "BUSY while a burst of the ring is in flight");
        if (failed <= 20)
          std::printf("  ring %d cycle %llu: BUSY %d\n", r, (unsigned long long)j, int(seen));
      }

      // Forget old answers and the enables before the oldest burst
      while (!m.flights.empty() && m.flights.front().answer != kNever &&
             m.flights.front().answer + kHistory < cycle_)
        m.flights.pop_front();
      while (!m.syncs.empty() && m.syncs.front() + 4 * kHistory < cycle_ &&
             (m.flights.empty() || m.syncs.front() < m.flights.front().issue))
        m.syncs.pop_front();
    }

    if (dut_->m_axi_wvalid_o && dut_->m_axi_wready_i) {
      if (!w_open_) {
        if (aw_order_.empty()) {
          check(false, "W beat follows an accepted AW");
          return;
        }
        w_current_ = aw_order_.front();
        aw_order_.pop_front();
        w_open_ = true;
        w_beat_ = 0;
      }
      if (w_beat_ < kBeats) w_current_.data.beat[w_beat_] = dut_->m_axi_wdata_o;
      w_beat_++;
      check(bool(dut_->m_axi_wlast_o) == (w_beat_ == kBeats), "WLAST on the eighth beat");
      if (dut_->m_axi_wlast_o) {
        finish(w_current_);
        w_open_ = false;
      }
    }

    if (b_presenting_ && dut_->m_axi_bready_o) {
      RingModel& m = ring_[b_current_.ring];
      Flight* flight = nullptr;
      for (Flight& f : m.flights) {
        if (f.answer == kNever) {
          flight = &f;
          break;
        }
      }
      if (!flight || flight->issue != b_current_.issue) {
        check(false, "write response for the oldest burst of its ring in flight");
      } else {
        bool old = m.old(*flight);
        bool error = b_current_.resp != MSL_RESP_OKAY;
        flight->answer = cycle_;
        if (m.synced && m.last_sync == cycle_) m.sync_responses++;
        if (!error && !old && !m.halted) {
          uint32_t slot = m.write_index & (m.size() - 1);
          auto stored = memory_.find(b_current_.addr);
          check(stored != memory_.end() && same(stored->second, b_current_.data),
                "memory holds the record when its OKAY is counted");
          check(b_current_.addr == m.base + 64ull * slot, "OKAY counts the slot the burst wrote");
          m.counted[slot] = b_current_.data;
          m.write_index++;
          m.written++;
        } else if (!error && !old) {
          m.halted_written++;
        } else if (!error) {
          m.old_written++;
        } else {
          // An error halts the ring whether or not the burst is old
          if (!m.halted) m.halted_at = cycle_;
          m.halted = true;
          m.errors++;
          if (old) m.old_errors++;
        }
        if (!old && (error || m.halted)) {
          m.uncovered_now++;
          m.uncovered++;
        }
      }
      b_presenting_ = false;
    }
  }

  // The burst carries the oldest record of its ring's buffer, which then leaves the buffer
  void finish(const Burst& burst) {
    RingModel& m = ring_[burst.ring];
    if (m.buffer.empty() || m.issued == 0) {
      check(false, "burst for a ring with a record issued");
      return;
    }
    if (!same(burst.data, m.buffer.front())) {
      check(false, "burst data equal to the oldest record of its ring");
      if (failed <= 20)
        std::printf("  ring %d: expected serial %llu, burst carries serial %llu\n", burst.ring,
                  (unsigned long long)(m.buffer.front().beat[0] >> 8),
                  (unsigned long long)(burst.data.beat[0] >> 8));
    }
    m.buffer.pop_front();
    m.issued--;
    memory_[burst.addr] = burst.data;
    int resp = MSL_RESP_OKAY;
    if (chance(error_pct)) resp = chance(50) ? MSL_RESP_SLVERR : MSL_RESP_DECERR;
    uint64_t delay = b_delay_max ? rng_() % uint64_t(b_delay_max + 1) : 0;
    b_queue_.push_back(
        Response{burst.ring, resp, cycle_ + delay, burst.issue, burst.addr, burst.data});
  }

  // Drops seen after the edge: buffer-full drops and records never covered as the model
  // predicted, the rest for the ring. At an enable while halted the bursts still in flight are
  // counted too, and are checked three cycles later, once they have all shown their AW requests.
  void account_drops() {
    int ring_drops_this_cycle = 0;
    uint64_t edge = cycle_ - 1;
    for (int r = 0; r < kRings; r++) {
      RingModel& m = ring_[r];
      uint32_t now = uint32_t(getf(dut_->ring_status_o, ring_fields::kDrops + 32 * r, 32));
      uint32_t delta = now - m.drops_seen;
      m.drops_seen = now;
      uint32_t expected = (overflow_now_[r] ? 1 : 0) + m.uncovered_now;
      m.uncovered_now = 0;
      if (m.enable_halted && m.enable_halted_at == edge) {
        if (delta < expected) {
          check(false, "drop count at an enable while halted");
          continue;
        }
        m.enable_halted_drops = delta - expected;
        continue;
      }
      if (m.enable_halted && edge >= m.enable_halted_at + 3) {
        uint32_t live = uint32_t(m.live_after(m.enable_halted_at - 1));
        check(m.enable_halted_drops == live, "enable while halted: the bursts in flight are drops");
        m.uncovered += live;
        m.enabled_halted_live += live;
        m.enable_halted = false;
      }
      if (delta < expected || delta > expected + 1) {
        check(false,
              "drop count rises by the buffer-full drops and uncovered records plus at most one ring drop");
        continue;
      }
      if (delta == expected) continue;

      ring_drops_this_cycle++;
      bool full = false;
      for (int k = 0; k < kReadIndexLag; k++)
        if (m.write_index + uint32_t(m.live()) - m.read_history[k] >= m.size()) full = true;
      check(!m.enable || m.halted || full, "ring drop only while disabled, halted or full");
      check(m.issued == 0 && !m.buffer.empty(), "ring drop takes the oldest record, none issued");
      if (!m.buffer.empty()) m.buffer.pop_front();
      m.ring_drops++;
    }
    check(ring_drops_this_cycle <= 1, "at most one ring drop per cycle");

    // A restart is taken only while no burst of the ring is in flight
    for (int r = 0; r < kRings; r++) {
      RingModel& m = ring_[r];
      if (restart_[r] && m.halted) {
        if (m.busy_after(edge - 1)) {
          m.restarts_ignored++;
        } else {
          m.halted = false;
          m.restarts_taken++;
        }
      }
      sync_[r] = false;
      restart_[r] = false;
      for (int k = kReadIndexLag - 1; k > 0; k--) m.read_history[k] = m.read_history[k - 1];
      m.read_history[0] = m.read_index;
    }
  }

  void consume() {
    for (int r = 0; r < kRings; r++) {
      RingModel& m = ring_[r];
      if (m.enable && chance(50)) m.read_index = m.write_index;
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  Bench tb(seed);
  // Closer spacing than the writer's inputs allow, to show that the checks see the losses
  for (int i = 1; i < argc; i++) {
    unsigned long long e, m, n;
    if (std::sscanf(argv[i], "+seed=%llu", &e) == 1) seed = e;
    if (std::sscanf(argv[i], "+spacing=%llu,%llu,%llu", &e, &m, &n) == 3) {
      tb.spacing[0] = e;
      tb.spacing[1] = m;
      tb.spacing[2] = n;
    }
  }
  tb.reseed(seed);
  std::printf("seed %llu, spacing %llu %llu %llu\n", (unsigned long long)seed,
              (unsigned long long)tb.spacing[0], (unsigned long long)tb.spacing[1],
              (unsigned long long)tb.spacing[2]);

  constexpr unsigned kAll = 0x7;
  tb.reset();
  tb.configure(0, true, 0x12'3456'7000ull, 10);
  tb.configure(1, true, 0xAB'FFFF'F000ull, 9);
  tb.configure(2, true, 0x00'0000'1000ull, 10);
  tb.paced(4);

  // Trains with every source at its closest spacing, all three starting in the same cycle, under
  // AW, W and B backpressure. Measurement records drift against the others, so every phase between
  // them occurs. The quiet time after each train lets the buffers empty, so that the records of
  // the next train are accepted and go through the staging registers.
  tb.clear_gaps();
  for (int i = 0; i < 60; i++) {
    tb.line_up(kAll, 0);
    tb.paced(40 + int(tb.pick(80)));
    tb.line_up(0, 0);
    tb.paced(300);
  }
  for (int r = 0; r < kRings; r++)
    tb.check(tb.min_gap(r) == tb.spacing[r], "closest spacing: every source at its limit");
  tb.check(tb.lined_up >= 60, "closest spacing: all three sources offer in one cycle");
  tb.check(tb.taken_together >= 60, "closest spacing: all three records accepted in one cycle");
  tb.check(tb.meas_phases == (1u << tb.spacing[0]) - 1,
           "closest spacing: measurement records in every phase");
  tb.check(tb.drain(20000), "closest spacing drains");
  tb.final_checks("closest spacing");
  for (int r = 0; r < kRings; r++)
    tb.check(tb.ring(r).written > 300, "closest spacing: records reach memory");

  // The same without a break, so the buffers stay full and records are dropped at the buffer
  tb.line_up(kAll, 0);
  tb.paced(3000);
  tb.check(tb.drain(20000), "long train drains");
  tb.final_checks("long train");

  // A bus without backpressure, so the W fetch wants the RAM port as often as it can
  tb.aw_ready_pct = 100;
  tb.w_ready_pct = 100;
  tb.b_delay_max = 0;
  tb.line_up(kAll, 0);
  tb.paced(3000);
  tb.check(tb.drain(20000), "ready bus drains");
  tb.final_checks("ready bus");
  tb.aw_ready_pct = 50;
  tb.w_ready_pct = 50;
  tb.b_delay_max = 12;

  // Random slower rates from a common start
  for (int i = 0; i < 40; i++) {
    tb.line_up(kAll, int(tb.pick(17)));
    tb.paced(100 + int(tb.pick(200)));
  }
  tb.check(tb.drain(20000), "slower rates drain");
  tb.final_checks("slower rates");

  // Short trains from empty buffers, lined up again each time
  for (int i = 0; i < 150; i++) {
    tb.line_up(kAll, i % 3);
    tb.paced(8 + 4 * (i % 13));
    tb.line_up(0, 0);
    tb.paced(i % 29);
  }
  tb.check(tb.drain(20000), "short trains drain");
  tb.final_checks("short trains");

  // A stalled AW channel fills the buffers, so records are dropped at the buffer
  uint64_t before[kRings];
  for (int r = 0; r < kRings; r++) before[r] = tb.ring(r).overflows;
  tb.aw_ready_pct = 0;
  tb.line_up(kAll, 0);
  tb.paced(300);
  tb.aw_ready_pct = 50;
  tb.paced(1000);
  tb.check(tb.drain(20000), "stalled bus drains");
  tb.final_checks("stalled bus");
  for (int r = 0; r < kRings; r++)
    tb.check(tb.ring(r).overflows > before[r], "stalled bus: buffer-full drops seen");

  // Disabled rings drop at the writer while the others stream at the closest spacing
  for (int r = 0; r < kRings; r++) before[r] = tb.ring(r).ring_drops;
  tb.configure(1, false, 0x4000ull, 4);
  tb.line_up(kAll, 0);
  tb.paced(2000);
  tb.check(tb.drain(20000), "disabled ring drains");
  tb.configure(0, false, 0x5000ull, 4);
  tb.configure(2, false, 0x6000ull, 4);
  tb.configure(1, true, 0xAB'FFFF'F000ull, 9);
  tb.line_up(kAll, 0);
  tb.paced(1000);
  tb.check(tb.drain(20000), "disabled rings drain");
  tb.final_checks("disabled rings");
  tb.configure(0, true, 0x12'3456'7000ull, 10);
  tb.configure(2, true, 0x00'0000'1000ull, 10);
  for (int r = 0; r < kRings; r++)
    tb.check(tb.ring(r).ring_drops > before[r], "disabled rings: ring drops seen");

  // Error responses halt rings, which are restarted while the records keep coming. A restart
  // while bursts of the ring are in flight is ignored.
  uint64_t restarts_before[2] = {};
  for (int r = 0; r < kRings; r++) {
    before[r] = tb.ring(r).errors;
    restarts_before[0] += tb.ring(r).restarts_ignored;
    restarts_before[1] += tb.ring(r).restarts_taken;
  }
  tb.error_pct = 10;
  tb.line_up(kAll, 0);
  for (int i = 0; i < 100; i++) {
    tb.restart_halted();
    tb.paced(50);
  }
  tb.error_pct = 0;
  tb.check(tb.drain(20000), "error phase drains");
  tb.restart_halted();
  tb.paced(4);
  tb.final_checks("errors");
  {
    uint64_t ignored = 0;
    uint64_t taken = 0;
    for (int r = 0; r < kRings; r++) {
      tb.check(tb.ring(r).errors > before[r], "errors: error responses seen");
      tb.check(!tb.ring(r).halted, "errors: every ring restarted at the end");
      ignored += tb.ring(r).restarts_ignored;
      taken += tb.ring(r).restarts_taken;
    }
    std::printf("restarts ignored while busy %llu, taken %llu\n",
                (unsigned long long)(ignored - restarts_before[0]),
                (unsigned long long)(taken - restarts_before[1]));
    tb.check(ignored > restarts_before[0], "errors: restarts while busy");
    tb.check(taken > restarts_before[1], "errors: restarts taken");
  }

  // Ring syncs while the write index is ahead of the read index, with records in the cycle of the
  // sync and in each of the three cycles after it. Here the bursts before a sync have their
  // responses by then, and the phases at the end re-enable rings with bursts in flight.
  const uint64_t base[kRings] = {0x12'3456'7000ull, 0xAB'FFFF'F000ull, 0x00'0000'1000ull};
  for (int i = 0; i < 48; i++) {
    int r = i % kRings;
    tb.host_consumes = false;
    tb.line_up(kAll, 0);
    tb.paced(40);
    tb.check(tb.drain(20000), "ring syncs: the bursts before the sync end");
    tb.host_consumes = true;
    tb.configure(r, true, base[r], 6);
    tb.paced((i / kRings) % 4);
    tb.line_up(kAll, 0);
    tb.paced(40);
  }
  tb.check(tb.drain(20000), "ring syncs drain");
  tb.final_checks("ring syncs");

  // Full rings: the host stops reading
  for (int r = 0; r < kRings; r++) before[r] = tb.ring(r).ring_drops;
  tb.host_consumes = false;
  tb.configure(0, true, 0x8000ull, 3);
  tb.configure(1, true, 0xA000ull, 4);
  tb.configure(2, true, 0x9000ull, 2);
  tb.line_up(kAll, 0);
  tb.paced(800);
  tb.check(tb.drain(20000), "full rings drain");
  tb.final_checks("full rings");
  for (int r = 0; r < kRings; r++)
    tb.check(tb.ring(r).ring_drops > before[r], "full rings: ring drops seen");

  // Disables and re-enables under a slow B channel without waiting for BUSY, so that old bursts
  // are answered after the enable, in its cycle and while the ring is disabled again. Every
  // write index and record is checked against the model above.
  tb.host_consumes = true;
  tb.b_delay_max = 150;
  for (int r = 0; r < kRings; r++) tb.configure(r, true, base[r], 6);
  uint64_t busy_enables = 0;
  uint64_t old_written = 0;
  for (int r = 0; r < kRings; r++) {
    busy_enables += tb.ring(r).busy_enables;
    old_written += tb.ring(r).old_written;
  }
  for (int i = 0; i < 150; i++) {
    int r = int(tb.pick(kRings));
    tb.line_up(kAll, int(tb.pick(3)));
    tb.paced(10 + int(tb.pick(60)));
    if (tb.pick(3)) {
      tb.configure(r, false, base[r], 6);
      tb.paced(int(tb.pick(40)));
    }
    tb.configure(r, true, base[r], 6, i % 2);
    tb.paced(int(tb.pick(4)));
  }
  tb.check(tb.drain(40000), "re-enables while busy drain");
  tb.final_checks("re-enables while busy");
  {
    uint64_t now_busy = 0;
    uint64_t now_old = 0;
    uint64_t at_sync = 0;
    for (int r = 0; r < kRings; r++) {
      now_busy += tb.ring(r).busy_enables;
      now_old += tb.ring(r).old_written;
      at_sync += tb.ring(r).sync_responses;
    }
    std::printf("responses in the cycle of an enable %llu\n", (unsigned long long)at_sync);
    tb.check(at_sync >= 10, "re-enables while busy: responses in the cycle of the enable");
    std::printf("enables while busy %llu, old bursts written %llu\n",
                (unsigned long long)(now_busy - busy_enables),
                (unsigned long long)(now_old - old_written));
    tb.check(now_busy - busy_enables >= 50, "re-enables while busy: enables with bursts in flight");
    tb.check(now_old - old_written >= 50, "re-enables while busy: old bursts answered OKAY");
  }

  // The same with error responses, which halt the ring also when they answer an old burst
  tb.error_pct = 10;
  uint64_t old_errors = 0;
  uint64_t live_at_halt = 0;
  for (int r = 0; r < kRings; r++) {
    old_errors += tb.ring(r).old_errors;
    live_at_halt += tb.ring(r).enabled_halted_live;
  }
  for (int i = 0; i < 150; i++) {
    int r = int(tb.pick(kRings));
    tb.line_up(kAll, 0);
    for (int k = 0; k < 4; k++) {
      tb.restart_halted();
      tb.paced(5 + int(tb.pick(20)));
    }
    tb.configure(r, false, base[r], 6);
    tb.paced(int(tb.pick(20)));
    tb.configure(r, true, base[r], 6);
  }
  tb.error_pct = 0;
  tb.check(tb.drain(40000), "re-enables with errors drain");
  tb.restart_halted();
  tb.paced(4);
  tb.final_checks("re-enables with errors");
  {
    uint64_t now_old = 0;
    uint64_t now_live = 0;
    for (int r = 0; r < kRings; r++) {
      now_old += tb.ring(r).old_errors;
      now_live += tb.ring(r).enabled_halted_live;
      tb.check(!tb.ring(r).halted, "re-enables with errors: every ring restarted at the end");
    }
    std::printf("old bursts answered with an error %llu, bursts in flight at an enable while halted %llu\n",
                (unsigned long long)(now_old - old_errors), (unsigned long long)(now_live - live_at_halt));
    tb.check(now_old > old_errors, "re-enables with errors: old bursts answered with an error");
    tb.check(now_live > live_at_halt, "re-enables with errors: enables while halted with bursts in flight");
  }

  // The documented way: disable, wait for BUSY 0, then move base and size and enable. The write
  // index then counts every record that reached memory before the enable.
  uint64_t base_now[kRings] = {base[0], base[1], base[2]};
  int size_now[kRings] = {6, 6, 6};
  for (int r = 0; r < kRings; r++) tb.configure(r, true, base_now[r], size_now[r]);
  for (int i = 0; i < 90; i++) {
    int r = int(tb.pick(kRings));
    tb.line_up(kAll, int(tb.pick(3)));
    tb.paced(20 + int(tb.pick(60)));
    tb.configure(r, false, base_now[r], size_now[r]);
    tb.check(tb.busy(r) || tb.ring(r).unanswered() == 0,
             "BUSY at the disable with bursts in flight");
    tb.check(tb.wait_idle(r, 20000), "BUSY falls after a disable");
    tb.check(tb.ring(r).unanswered() == 0, "no burst of the ring in flight once BUSY reads 0");
    if (i % 2) {
      base_now[r] = base[r] + 0x10000ull * uint64_t(1 + tb.pick(4));
      size_now[r] = 3 + int(tb.pick(5));
    }
    tb.configure(r, true, base_now[r], size_now[r]);
  }
  tb.check(tb.drain(40000), "enables after BUSY drain");
  tb.final_checks("enables after BUSY");
  tb.b_delay_max = 12;

  std::printf("%d passed, %d failed\n", tb.passed, tb.failed);
  return tb.failed ? 1 : 0;
}
