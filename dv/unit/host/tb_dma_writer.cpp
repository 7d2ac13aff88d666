// Unit testbench of msl_dma_writer with a randomized AXI4 slave
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "Vmsl_dma_writer.h"
#include "msl_regs.h"
#include "tb_bits.h"
#include "verilated.h"

namespace {

constexpr int kRings = 3;
constexpr int kSources = 3;
constexpr int kMaxOutstanding = 4;
// Closest spacing of two records of one source at the writer inputs (epoch, measurement, navigation)
constexpr uint64_t kSpacing[kSources] = {8, 7, 8};

struct Record {
  uint64_t beat[8];
};

struct Burst {
  int id;
  uint64_t addr;
  int beats;
  Record data;
};

struct Response {
  int id;
  int resp;
  uint64_t ready_cycle;
  uint64_t addr;
  Record data;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) { dut_ = new Vmsl_dma_writer; }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  // Results
  int passed = 0;
  int failed = 0;

  void check(bool ok, const char* what) {
    if (ok) {
      passed++;
    } else {
      failed++;
      std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle_, what);
    }
  }

  // Slave behaviour
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int b_delay_max = 8;
  int error_pct = 0;
  int force_error_ring = -1;
  int force_error_resp = MSL_RESP_SLVERR;
  bool host_consumes = true;
  int host_consume_pct = 5;
  // While set, a response is given only for each one released
  bool hold_responses = false;

  // Protocol observations
  int max_outstanding = 0;
  int ring_full_strobes = 0;
  int ring_error_strobes = 0;
  int protocol_errors = 0;

  void reset() {
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    dut_->eval();
    for (int i = 0; i < 4; i++) {
      tick();
      check(!dut_->m_axi_awvalid_o && !dut_->m_axi_wvalid_o && !dut_->m_axi_bready_o,
            "AXI outputs low in reset");
    }
    dut_->rst_ni = 1;
    dut_->eval();
    check(!dut_->m_axi_awvalid_o && !dut_->m_axi_wvalid_o && !dut_->m_axi_bready_o,
          "AXI outputs low in the first cycle after reset");
  }

  void configure(int ring, bool enable, uint64_t base, int size_log2) {
    enable_[ring] = enable;
    base_[ring] = base;
    size_log2_[ring] = size_log2;
    if (enable) {
      wi_model_[ring] = read_index_[ring];
      sync_[ring] = true;
      exact_addr_[ring] = true;
      consumed_upto_[ring] = read_index_[ring];
      slots_[ring].clear();
    }
  }

  // A restart waits three cycles after an error, until any burst issued in the error's cycle
  // shows its AW request, so that the model knows whether the ring is busy. Without the wait it is
  // driven in the next cycle, for a test that knows no burst was issued.
  void restart(int ring, bool wait = true) {
    restart_wanted_[ring] = true;
    restart_now_[ring] = !wait;
  }
  void clear_drops(int ring) { drops_clear_[ring] = true; }
  void release(int responses) { released_ += responses; }

  // The host's RING_READ_INDEX write, ahead of an enable
  void set_read_index(int ring, uint32_t index) { read_index_[ring] = consumed_upto_[ring] = index; }

  // Queue a record for a source ring; returns its sequence number
  void send(int ring) {
    Record rec;
    uint32_t seq = next_seq_[ring]++;
    rec.beat[0] = uint64_t(ring + 1) | (uint64_t(ring) << 8) | (uint64_t(seq) << 32);
    for (int b = 1; b < 8; b++) rec.beat[b] = rng_();
    pending_send_[ring].push_back(rec);
    idle_count_ = 0;
    sent_[ring].push_back(rec);
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  // Run until every queued record has been offered
  void run_until_sent() {
    for (int r = 0; r < kSources; r++)
      while (!pending_send_[r].empty()) step();
  }

  // Run until every sent record is written or dropped and the bus is quiet
  bool drain(int limit) {
    for (int i = 0; i < limit; i++) {
      step();
      if (quiet() && idle_count_ > 40) return true;
    }
    return false;
  }

  uint32_t write_index(int ring) { return uint32_t(getf(dut_->ring_status_o, ring_fields::kWriteIndex + 32 * ring, 32)); }
  uint32_t drops(int ring) { return uint32_t(getf(dut_->ring_status_o, ring_fields::kDrops + 32 * ring, 32)); }
  bool halted(int ring) { return getf(dut_->ring_status_o, ring_fields::kHalted + ring, 1); }
  int resp(int ring) { return int(getf(dut_->ring_status_o, ring_fields::kResp + 2 * ring, 2)); }
  bool busy(int ring) { return getf(dut_->ring_status_o, ring_fields::kBusy + ring, 1); }
  uint32_t read_index(int ring) { return read_index_[ring]; }
  uint32_t wi_model(int ring) { return wi_model_[ring]; }
  bool halted_model(int ring) { return halted_model_[ring]; }
  size_t covered(int ring) { return covered_[ring]; }
  size_t sent_count(int ring) { return sent_[ring].size(); }
  size_t written_ok(int ring) { return written_ok_[ring]; }
  size_t errors(int ring) { return error_bursts_[ring]; }

  // Host consumption of every record up to the write index
  void consume_all(int ring) { consume(ring, true); }

  // Records that reached memory or an error response, by ring
  size_t bursts(int ring) { return bursts_[ring]; }

  // Sequence numbers seen in bursts must rise within a ring
  bool in_order() { return order_ok_; }

 private:
  Vmsl_dma_writer* dut_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int idle_count_ = 0;

  bool enable_[kRings] = {};
  uint64_t base_[kRings] = {};
  int size_log2_[kRings] = {};
  uint32_t read_index_[kRings] = {};
  bool sync_[kRings] = {};
  bool restart_[kRings] = {};
  bool restart_wanted_[kRings] = {};
  bool restart_now_[kRings] = {};
  bool drops_clear_[kRings] = {};
  int released_ = 0;
  uint32_t wi_model_[kRings] = {};
  bool halted_model_[kRings] = {};
  uint64_t halted_at_[kRings] = {};
  size_t covered_[kRings] = {};
  int inflight_[kRings] = {};
  bool exact_addr_[kRings] = {};
  uint32_t consumed_upto_[kRings] = {};
  std::map<uint32_t, Record> slots_[kRings];
  uint32_t next_seq_[kRings] = {};
  std::deque<Record> pending_send_[kRings];
  bool offered_any_[kSources] = {};
  uint64_t last_offer_[kSources] = {};
  std::vector<Record> sent_[kRings];
  size_t written_ok_[kRings] = {};
  size_t error_bursts_[kRings] = {};
  size_t bursts_[kRings] = {};
  int64_t last_seq_[kRings] = {-1, -1, -1};
  bool order_ok_ = true;

  std::map<uint64_t, uint64_t> memory_;
  std::deque<Burst> aw_queue_;
  std::deque<Response> b_queue_[kRings];
  bool b_presenting_ = false;
  Response b_current_{};
  Burst w_current_{};
  bool w_open_ = false;

  bool prev_awvalid_ = false, prev_awready_ = false;
  uint64_t prev_awaddr_ = 0;
  int prev_awid_ = 0;
  bool prev_wvalid_ = false, prev_wready_ = false;
  uint64_t prev_wdata_ = 0;
  bool prev_wlast_ = false;

  bool chance(int pct) { return int(rng_() % 100) < pct; }

  bool quiet() {
    for (int r = 0; r < kSources; r++)
      if (!pending_send_[r].empty()) return false;
    for (int r = 0; r < kRings; r++)
      if (!b_queue_[r].empty() || inflight_[r]) return false;
    return aw_queue_.empty() && !b_presenting_ && !dut_->m_axi_awvalid_o && !dut_->m_axi_wvalid_o;
  }

  int outstanding() {
    int n = 0;
    for (int r = 0; r < kRings; r++) n += inflight_[r];
    return n;
  }

  uint32_t size(int ring) { return 1u << size_log2_[ring]; }

  void consume(int ring, bool all) {
    uint32_t wi = write_index(ring);
    while (consumed_upto_[ring] != wi && (all || chance(50))) {
      uint32_t slot = consumed_upto_[ring] & (size(ring) - 1);
      auto it = slots_[ring].find(slot);
      check(it != slots_[ring].end(), "record present below the write index");
      if (it != slots_[ring].end()) {
        for (int b = 0; b < 8; b++) {
          uint64_t word = memory_[base_[ring] + 64ull * slot + 8ull * b];
          if (word != it->second.beat[b]) {
            check(false, "memory beat matches the record written");
            break;
          }
        }
        slots_[ring].erase(it);
      }
      consumed_upto_[ring]++;
    }
    read_index_[ring] = consumed_upto_[ring];
  }

  void tick() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    cycle_++;
  }

  void drive_inputs() {
    // record strobes, each source no closer than its spacing
    dut_->epoch_valid_i = 0;
    dut_->meas_valid_i = 0;
    dut_->nav_valid_i = 0;
    for (int r = 0; r < kSources; r++) {
      if (pending_send_[r].empty()) continue;
      if (offered_any_[r] && cycle_ - last_offer_[r] < kSpacing[r]) continue;
      offered_any_[r] = true;
      last_offer_[r] = cycle_;
      const Record& rec = pending_send_[r].front();
      if (r == 0) {
        dut_->epoch_valid_i = 1;
        for (int b = 0; b < 8; b++) setf(dut_->epoch_rec_i, 64 * b, 64, rec.beat[b]);
      } else if (r == 1) {
        dut_->meas_valid_i = 1;
        for (int b = 0; b < 8; b++) setf(dut_->meas_rec_i, 64 * b, 64, rec.beat[b]);
      } else {
        dut_->nav_valid_i = 1;
        for (int b = 0; b < 8; b++) setf(dut_->nav_rec_i, 64 * b, 64, rec.beat[b]);
      }
      pending_send_[r].pop_front();
    }
    // The restart is taken only while no burst of the ring is in flight
    for (int r = 0; r < kRings; r++) {
      if (!restart_wanted_[r]) continue;
      if (halted_model_[r] && cycle_ < halted_at_[r] + 3 && !restart_now_[r]) continue;
      restart_wanted_[r] = false;
      restart_now_[r] = false;
      restart_[r] = true;
      bool aw_waiting = dut_->m_axi_awvalid_o && int(dut_->m_axi_awid_o) == r;
      if (halted_model_[r] && inflight_[r] == 0 && !aw_waiting) {
        halted_model_[r] = false;
        exact_addr_[r] = true;
      }
    }
    for (int r = 0; r < kRings; r++) {
      setf(dut_->ring_ctrl_i, ring_fields::kEnable + r, 1, enable_[r]);
      setf(dut_->ring_ctrl_i, ring_fields::kBase + 40 * r, 40, base_[r]);
      setf(dut_->ring_ctrl_i, ring_fields::kSizeLog2 + 5 * r, 5, size_log2_[r]);
      setf(dut_->ring_ctrl_i, ring_fields::kReadIndex + 32 * r, 32, read_index_[r]);
      setf(dut_->ring_ctrl_i, ring_fields::kSync + r, 1, sync_[r]);
      setf(dut_->ring_ctrl_i, ring_fields::kRestart + r, 1, restart_[r]);
      setf(dut_->ring_ctrl_i, ring_fields::kDropsClear + r, 1, drops_clear_[r]);
      sync_[r] = restart_[r] = drops_clear_[r] = false;
    }
    dut_->m_axi_awready_i = chance(aw_ready_pct);
    dut_->m_axi_wready_i = chance(w_ready_pct);

    // B channel: pick a ready response from a random ring, hold it until taken
    if (!b_presenting_ && (!hold_responses || released_ > 0)) {
      int start = int(rng_() % kRings);
      for (int k = 0; k < kRings; k++) {
        int r = (start + k) % kRings;
        if (!b_queue_[r].empty() && b_queue_[r].front().ready_cycle <= cycle_) {
          b_current_ = b_queue_[r].front();
          b_queue_[r].pop_front();
          b_presenting_ = true;
          if (hold_responses) released_--;
          break;
        }
      }
    }
    dut_->m_axi_bvalid_i = b_presenting_;
    dut_->m_axi_bid_i = b_presenting_ ? b_current_.id : 0;
    dut_->m_axi_bresp_i = b_presenting_ ? b_current_.resp : 0;
    dut_->eval();
  }

  void observe() {
    bool awvalid = dut_->m_axi_awvalid_o;
    bool awready = dut_->m_axi_awready_i;
    uint64_t awaddr = dut_->m_axi_awaddr_o;
    int awid = dut_->m_axi_awid_o;
    bool wvalid = dut_->m_axi_wvalid_o;
    bool wready = dut_->m_axi_wready_i;
    uint64_t wdata = dut_->m_axi_wdata_o;
    bool wlast = dut_->m_axi_wlast_o;

    // payload held under backpressure
    if (prev_awvalid_ && !prev_awready_) {
      if (!awvalid || awaddr != prev_awaddr_ || awid != prev_awid_) {
        protocol_errors++;
        check(false, "AW held until ready");
      }
    }
    if (prev_wvalid_ && !prev_wready_) {
      if (!wvalid || wdata != prev_wdata_ || wlast != prev_wlast_) {
        protocol_errors++;
        check(false, "W held until ready");
      }
    }
    prev_awvalid_ = awvalid;
    prev_awready_ = awready;
    prev_awaddr_ = awaddr;
    prev_awid_ = awid;
    prev_wvalid_ = wvalid;
    prev_wready_ = wready;
    prev_wdata_ = wdata;
    prev_wlast_ = wlast;

    if (awvalid && awready) {
      bool fixed_ok = dut_->m_axi_awlen_o == 7 && dut_->m_axi_awsize_o == 3 &&
                      dut_->m_axi_awburst_o == 1 && dut_->m_axi_awcache_o == 3 &&
                      dut_->m_axi_awprot_o == 0;
      if (!fixed_ok) check(false, "AW burst attributes");
      if ((awaddr & 0xFFF) + 64 > 0x1000) check(false, "burst crosses 4 KB");
      if (awid >= kSources) check(false, "AW id names a ring with records");
      if (awid < kSources) {
        uint64_t offset = awaddr - base_[awid];
        bool in_ring = awaddr >= base_[awid] && offset % 64 == 0 && offset / 64 < size(awid);
        if (!in_ring) check(false, "AW address inside its ring");
        if (exact_addr_[awid] && !halted_model_[awid]) {
          uint32_t expect = (wi_model_[awid] + inflight_[awid]) & (size(awid) - 1);
          if (offset / 64 != expect) check(false, "AW address at write index plus in flight");
        }
        inflight_[awid]++;
      }
      aw_queue_.push_back(Burst{awid, awaddr, 0, {}});
      max_outstanding = std::max(max_outstanding, outstanding());
      if (outstanding() > kMaxOutstanding) check(false, "at most four bursts outstanding");
    }

    if (wvalid && wready) {
      if (!w_open_) {
        if (aw_queue_.empty()) {
          check(false, "W beat follows an accepted AW");
        } else {
          w_current_ = aw_queue_.front();
          aw_queue_.pop_front();
          w_open_ = true;
        }
      }
      if (w_open_) {
        if (w_current_.beats < 8) w_current_.data.beat[w_current_.beats] = wdata;
        w_current_.beats++;
        if (wlast != (w_current_.beats == 8)) check(false, "wlast exactly on beat 8");
        if (wlast) {
          finish_burst(w_current_);
          w_open_ = false;
        }
      }
    }

    // From an error until the restart the write index stays, and every record answered is one
    // that it never covers
    if (b_presenting_ && dut_->m_axi_bready_o) {
      int r = b_current_.id;
      inflight_[r]--;
      if (b_current_.resp == MSL_RESP_OKAY && !halted_model_[r]) {
        uint32_t slot = wi_model_[r] & (size(r) - 1);
        if (b_current_.addr != base_[r] + 64ull * slot) check(false, "OKAY counts the slot its burst wrote");
        slots_[r][slot] = b_current_.data;
        wi_model_[r]++;
        covered_[r]++;
      }
      if (b_current_.resp != MSL_RESP_OKAY && !halted_model_[r]) {
        halted_model_[r] = true;
        halted_at_[r] = cycle_;
        exact_addr_[r] = false;
      }
      b_presenting_ = false;
    }

    if (getf(dut_->ring_status_o, ring_fields::kFull, 1)) ring_full_strobes++;
    if (getf(dut_->ring_status_o, ring_fields::kError, 1)) ring_error_strobes++;
  }

  void finish_burst(const Burst& burst) {
    int r = burst.id;
    if (r >= kSources) return;
    bursts_[r]++;
    int64_t seq = int64_t(burst.data.beat[0] >> 32);
    if (seq <= last_seq_[r]) order_ok_ = false;
    last_seq_[r] = seq;
    if (seq >= int64_t(sent_[r].size())) {
      check(false, "burst carries a record that was sent");
    } else {
      const Record& want = sent_[r][size_t(seq)];
      for (int b = 0; b < 8; b++) {
        if (want.beat[b] != burst.data.beat[b]) {
          check(false, "burst data equals the record sent");
          break;
        }
      }
    }
    int resp = MSL_RESP_OKAY;
    if (force_error_ring == r) {
      resp = force_error_resp;
      force_error_ring = -1;
    } else if (chance(error_pct)) {
      resp = chance(50) ? MSL_RESP_SLVERR : MSL_RESP_DECERR;
    }
    uint32_t slot = uint32_t((burst.addr - base_[r]) / 64);
    if (slots_[r].count(slot)) check(false, "no overwrite of an unconsumed record");
    if (resp == MSL_RESP_OKAY) {
      for (int b = 0; b < 8; b++) memory_[burst.addr + 8ull * b] = burst.data.beat[b];
      written_ok_[r]++;
    } else {
      error_bursts_[r]++;
    }
    uint64_t delay = b_delay_max ? rng_() % (b_delay_max + 1) : 0;
    b_queue_[r].push_back(Response{r, resp, cycle_ + delay, burst.addr, burst.data});
  }

  void step() {
    drive_inputs();
    observe();
    tick();
    if (host_consumes && chance(host_consume_pct)) {
      for (int r = 0; r < kSources; r++)
        if (enable_[r]) consume(r, false);
    }
    idle_count_ = quiet() ? idle_count_ + 1 : 0;
  }
};

// Records on slots 32 and 33, then an error response for slot 34 with `behind` bursts of the same
// generation in flight behind it. The write index stops at the failed slot, each record it never
// covers is counted as a drop, a restart while BUSY is 1 is ignored, and the first record after the
// restart takes the failed slot.
void error_with_bursts_behind(Bench& tb, int behind) {
  constexpr int kRing = 0;
  constexpr uint32_t kReadIndex = 32;
  constexpr uint32_t kFailedIndex = kReadIndex + 2;
  tb.host_consumes = false;
  tb.aw_ready_pct = 100;
  tb.w_ready_pct = 100;
  tb.b_delay_max = 0;
  tb.set_read_index(kRing, kReadIndex);
  tb.configure(kRing, true, 0x60000ull, 6);
  tb.clear_drops(kRing);
  tb.run(4);

  // Two records written and counted
  tb.send(kRing);
  tb.send(kRing);
  tb.check(tb.drain(5000), "error behind: first records drain");
  tb.check(tb.write_index(kRing) == kFailedIndex, "error behind: first records counted");

  // The failed burst and the bursts behind it, all written before the first response
  size_t bursts_before = tb.bursts(kRing);
  tb.hold_responses = true;
  tb.force_error_ring = kRing;
  tb.force_error_resp = MSL_RESP_SLVERR;
  for (int i = 0; i <= behind; i++) tb.send(kRing);
  for (int i = 0; i < 2000 && tb.bursts(kRing) - bursts_before < size_t(behind + 1); i++) tb.run(1);
  tb.check(tb.bursts(kRing) - bursts_before == size_t(behind + 1), "error behind: every burst written");
  tb.check(tb.busy(kRing), "error behind: BUSY with the bursts in flight");

  // The error first, then a restart while the rest are in flight
  tb.release(1);
  for (int i = 0; i < 200 && !tb.halted(kRing); i++) tb.run(1);
  tb.check(tb.halted(kRing) && tb.resp(kRing) == MSL_RESP_SLVERR, "error behind: SLVERR halts the ring");
  tb.restart(kRing);
  tb.run(8);
  tb.check(tb.halted(kRing) && tb.busy(kRing), "error behind: restart ignored while BUSY is 1");
  tb.hold_responses = false;
  tb.check(tb.drain(5000), "error behind: responses drain");
  tb.check(!tb.busy(kRing), "error behind: BUSY falls after the last response");
  tb.check(tb.halted(kRing), "error behind: still halted once drained");

  // The index range holds exactly the records written OKAY before the error
  tb.check(tb.write_index(kRing) == tb.wi_model(kRing) && tb.wi_model(kRing) == kFailedIndex,
           "error behind: write index stops at the failed slot");
  tb.check(tb.drops(kRing) == uint32_t(behind + 1),
           "error behind: every record in flight at the error dropped");
  tb.consume_all(kRing);
  tb.check(tb.read_index(kRing) == kFailedIndex, "error behind: host reads up to the failed slot");

  // After the restart the records go on from the failed slot
  tb.restart(kRing);
  tb.run(8);
  tb.check(!tb.halted(kRing) && tb.resp(kRing) == 0, "error behind: restart taken once BUSY reads 0");
  for (int i = 0; i < behind + 2; i++) tb.send(kRing);
  tb.check(tb.drain(5000), "error behind: records after the restart drain");
  tb.check(tb.write_index(kRing) == tb.wi_model(kRing) &&
               tb.wi_model(kRing) == kFailedIndex + uint32_t(behind + 2),
           "error behind: write index counts the records after the restart");
  tb.consume_all(kRing);
  tb.check(tb.drops(kRing) == uint32_t(behind + 1), "error behind: no drop after the restart");

  tb.host_consumes = true;
  tb.aw_ready_pct = 70;
  tb.w_ready_pct = 70;
  tb.b_delay_max = 8;
}

// A ring of four with three records counted and the fourth failed. The restart comes in the first
// cycle in which BUSY reads 0, together with a record, which must take the one free slot.
void restart_at_once(Bench& tb) {
  constexpr int kRing = 1;
  constexpr uint32_t kReadIndex = 100;
  tb.host_consumes = false;
  tb.aw_ready_pct = 100;
  tb.w_ready_pct = 100;
  tb.b_delay_max = 0;
  tb.set_read_index(kRing, kReadIndex);
  tb.configure(kRing, true, 0x70000ull, 2);
  tb.clear_drops(kRing);
  tb.run(4);
  for (int i = 0; i < 3; i++) tb.send(kRing);
  tb.check(tb.drain(5000), "restart at once: first records drain");

  int full_before = tb.ring_full_strobes;
  tb.force_error_ring = kRing;
  tb.force_error_resp = MSL_RESP_DECERR;
  tb.send(kRing);
  for (int i = 0; i < 2000 && !tb.halted_model(kRing); i++) tb.run(1);
  tb.restart(kRing, false);
  tb.send(kRing);
  tb.check(tb.drain(5000), "restart at once: drains");
  tb.check(!tb.halted(kRing), "restart at once: restart taken");
  tb.check(tb.write_index(kRing) == tb.wi_model(kRing) && tb.wi_model(kRing) == kReadIndex + 4,
           "restart at once: the record takes the failed slot");
  tb.check(tb.drops(kRing) == 1, "restart at once: only the failed record dropped");
  tb.check(tb.ring_full_strobes == full_before, "restart at once: no RING_FULL");
  tb.consume_all(kRing);

  tb.host_consumes = true;
  tb.aw_ready_pct = 70;
  tb.w_ready_pct = 70;
  tb.b_delay_max = 8;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (std::sscanf(argv[i], "+seed=%llu", (unsigned long long*)&seed) == 1) break;
  std::printf("seed %llu\n", (unsigned long long)seed);

  Bench tb(seed);
  tb.reset();

  // Streaming with random backpressure and wrap-around
  tb.configure(0, true, 0x12'3456'7000ull, 3);
  tb.configure(1, true, 0xAB'FFFF'FF00ull, 2);
  tb.configure(2, true, 0x00'0000'1F00ull, 3);
  for (int i = 0; i < 400; i++) {
    if (i % 3 == 0) tb.send(0);
    if (i % 5 == 0) tb.send(1);
    if (i % 4 == 1) tb.send(2);
    tb.run(30);
  }
  tb.check(tb.drain(20000), "stream phase drains");
  for (int r = 0; r < kSources; r++) {
    tb.consume_all(r);
    tb.check(tb.sent_count(r) == tb.written_ok(r) + tb.drops(r),
             "stream: every record written or counted as dropped");
    tb.check(tb.write_index(r) == tb.wi_model(r), "stream: write index counts OKAY responses");
    tb.check(tb.written_ok(r) > 50, "stream: records reach memory");
  }
  tb.check(tb.in_order(), "stream: records of a ring in order");

  // Full ring: the host stops consuming
  tb.host_consumes = false;
  tb.clear_drops(0);
  tb.clear_drops(1);
  tb.run(2);
  tb.configure(0, true, 0x4000ull, 2);
  tb.run(4);
  int full_before = tb.ring_full_strobes;
  size_t ok_before = tb.written_ok(0);
  for (int i = 0; i < 12; i++) {
    tb.send(0);
    tb.run(60);
  }
  tb.check(tb.drain(5000), "full phase drains");
  tb.check(tb.written_ok(0) - ok_before == 4, "full: exactly size records written");
  tb.check(tb.drops(0) == 8, "full: the rest dropped and counted");
  tb.check(tb.ring_full_strobes - full_before == 8, "full: RING_FULL per dropped record");
  tb.check(tb.write_index(0) - tb.read_index(0) == 4, "full: write index is read index plus size");
  tb.consume_all(0);
  tb.host_consumes = true;

  // Outstanding limit with slow responses
  tb.b_delay_max = 0;
  tb.aw_ready_pct = 100;
  tb.w_ready_pct = 100;
  tb.configure(0, true, 0x8000ull, 5);
  tb.run(4);
  tb.max_outstanding = 0;
  {
    // hold every response for a long time by queueing them late
    for (int i = 0; i < 10; i++) tb.send(0);
  }
  tb.b_delay_max = 0;
  tb.run(1);
  tb.check(tb.drain(5000), "outstanding phase drains");
  tb.check(tb.max_outstanding <= 4, "outstanding: never more than four bursts");

  tb.b_delay_max = 400;
  tb.max_outstanding = 0;
  tb.clear_drops(0);
  tb.run(2);
  for (int i = 0; i < 8; i++) tb.send(0), tb.run(3);
  tb.check(tb.drain(20000), "slow responses drain");
  tb.check(tb.max_outstanding == 4, "outstanding: reaches four with slow responses");
  tb.check(tb.drops(0) == 0, "outstanding: nothing dropped while waiting");
  tb.b_delay_max = 8;
  tb.aw_ready_pct = 70;
  tb.w_ready_pct = 70;

  // Error response halts the ring until restarted
  tb.configure(1, true, 0x10000ull, 4);
  tb.clear_drops(1);
  tb.run(4);
  int errors_before = tb.ring_error_strobes;
  tb.force_error_ring = 1;
  tb.force_error_resp = MSL_RESP_SLVERR;
  uint32_t wi_before = tb.write_index(1);
  tb.send(1);
  tb.check(tb.drain(5000), "error phase drains");
  tb.check(tb.halted(1), "error: ring halted");
  tb.check(tb.resp(1) == MSL_RESP_SLVERR, "error: response code kept");
  tb.check(tb.ring_error_strobes - errors_before == 1, "error: RING_ERROR raised");
  tb.check(tb.write_index(1) == wi_before, "error: write index does not advance");
  size_t bursts_before = tb.bursts(1);
  for (int i = 0; i < 3; i++) tb.send(1), tb.run(20);
  tb.check(tb.drain(5000), "halted phase drains");
  tb.check(tb.bursts(1) == bursts_before, "halted: no burst issued");
  tb.check(tb.drops(1) == 1 + 3, "halted: the failed record and the later ones dropped and counted");
  tb.restart(1);
  tb.run(4);
  tb.check(!tb.halted(1) && tb.resp(1) == 0, "restart clears HALTED");
  tb.send(1);
  tb.check(tb.drain(5000), "restart phase drains");
  tb.check(tb.write_index(1) == wi_before + 1, "restart: next record written");

  tb.force_error_ring = 0;
  tb.force_error_resp = MSL_RESP_DECERR;
  tb.send(0);
  tb.check(tb.drain(5000), "decerr phase drains");
  tb.check(tb.halted(0) && tb.resp(0) == MSL_RESP_DECERR, "DECERR halts with its code");
  tb.restart(0);
  tb.run(4);

  error_with_bursts_behind(tb, 2);
  error_with_bursts_behind(tb, 3);
  restart_at_once(tb);

  // Disabled ring drops without RING_FULL
  tb.configure(0, false, 0x8000ull, 5);
  tb.clear_drops(0);
  tb.run(4);
  full_before = tb.ring_full_strobes;
  bursts_before = tb.bursts(0);
  for (int i = 0; i < 3; i++) tb.send(0), tb.run(10);
  tb.check(tb.drain(5000), "disabled phase drains");
  tb.check(tb.drops(0) == 3, "disabled: records counted as drops");
  tb.check(tb.bursts(0) == bursts_before, "disabled: no burst issued");
  tb.check(tb.ring_full_strobes == full_before, "disabled: no RING_FULL");

  // FIFO overflow while the bus is stalled
  tb.configure(1, true, 0x20000ull, 8);
  tb.clear_drops(1);
  tb.run(4);
  tb.aw_ready_pct = 0;
  size_t sent_before = tb.sent_count(1);
  size_t ok_before1 = tb.written_ok(1);
  for (int i = 0; i < 20; i++) tb.send(1), tb.run(1);
  tb.run_until_sent();
  tb.run(50);
  tb.aw_ready_pct = 70;
  tb.check(tb.drain(5000), "overflow phase drains");
  tb.check(tb.drops(1) > 0, "overflow: records dropped at the buffer");
  tb.check((tb.sent_count(1) - sent_before) == (tb.written_ok(1) - ok_before1) + tb.drops(1),
           "overflow: written plus dropped equals sent");

  // Navigation ring buffer full while the bus is stalled: eight records wait, the rest are counted
  tb.configure(2, true, 0x40000ull, 6);
  tb.clear_drops(2);
  tb.run(4);
  tb.aw_ready_pct = 0;
  size_t ok_before2 = tb.written_ok(2);
  for (int i = 0; i < 20; i++) tb.send(2), tb.run(2);
  tb.run_until_sent();
  tb.run(20);
  tb.check(tb.drops(2) == 12, "nav overflow: the records beyond the buffer dropped and counted");
  tb.aw_ready_pct = 70;
  tb.check(tb.drain(5000), "nav overflow phase drains");
  tb.check(tb.written_ok(2) - ok_before2 == 8, "nav overflow: the buffered records written");

  // Random errors and backpressure, then accounting: every record is counted by the write index or
  // as a drop
  tb.error_pct = 10;
  tb.configure(0, true, 0x30000ull, 4);
  size_t sent_at[kRings];
  size_t covered_at[kRings];
  size_t errors_at[kRings];
  for (int r = 0; r < kSources; r++) {
    tb.clear_drops(r);
    sent_at[r] = tb.sent_count(r);
    covered_at[r] = tb.covered(r);
    errors_at[r] = tb.errors(r);
  }
  for (int i = 0; i < 300; i++) {
    for (int r = 0; r < kSources; r++)
      if (tb.halted(r)) tb.restart(r);
    tb.send(i % kSources);
    tb.run(25);
  }
  tb.error_pct = 0;
  tb.check(tb.drain(20000), "random error phase drains");
  for (int r = 0; r < kSources; r++) {
    tb.check(tb.write_index(r) == tb.wi_model(r), "random errors: write index as the model");
    tb.check(tb.sent_count(r) - sent_at[r] == tb.covered(r) - covered_at[r] + tb.drops(r),
             "random errors: every record counted by the write index or as a drop");
    tb.check(tb.errors(r) > errors_at[r], "random errors: error responses seen");
    tb.consume_all(r);
  }
  tb.check(tb.in_order(), "records of a ring stay in order");
  tb.check(tb.protocol_errors == 0, "no protocol error seen");

  std::printf("%d passed, %d failed\n", tb.passed, tb.failed);
  return tb.failed ? 1 : 0;
}
