// Register access testbench of msl_host
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <vector>

#include "Vmsl_host.h"
#include "msl_regs.h"
#include "tb_bits.h"
#include "verilated.h"

namespace {

// Bit positions of the packed payloads
constexpr int kStatusBits = 9;
constexpr int kCodeCfgBits = 25;
constexpr int kTrackBits = 10;
constexpr int kPendBits = 27;
// Scheduler settings read: setting in force, pending setting, code selection from the top
constexpr int kSetPendLsb = kCodeCfgBits;
constexpr int kSetCfgLsb = kSetPendLsb + kPendBits;
constexpr int kUnitRspBits = 33;
constexpr int kChanDataBits = 8;

// Unit slots of the register ports
enum Unit { kUnitNone = 0, kUnitRateSwitch, kUnitLoop, kUnitAcq, kUnitPower, kUnitData, kNumUnits };

int unit_of(uint32_t addr) {
  if (addr >= MSL_RATE_SWITCH_BLOCK_BASE && addr <= MSL_RATE_SWITCH_BLOCK_END) return kUnitRateSwitch;
  if (addr >= MSL_PROFILE_BLOCK_BASE && addr <= MSL_PROFILE_BLOCK_END) return kUnitLoop;
  if (addr >= MSL_ACQ_BLOCK_BASE && addr <= MSL_ACQ_BLOCK_END) return kUnitAcq;
  if (addr >= MSL_POWER_BLOCK_BASE && addr <= MSL_POWER_BLOCK_END) return kUnitPower;
  if (addr >= MSL_NAV_BLOCK_BASE && addr <= MSL_NAV_BLOCK_END) return kUnitData;
  return kUnitNone;
}

// Registers held by the behavioural units. Other addresses in a unit's range are holes.
std::vector<uint32_t> unit_registers() {
  std::vector<uint32_t> regs = {MSL_RS_CTRL,         MSL_RS_RATE_K,        MSL_RS_RATIO,
                                MSL_RS_PERIOD_INT,   MSL_RS_PERIOD_FRAC,   MSL_RS_CORE_RATIO,
                                MSL_RS_BLOCK,        MSL_RS_DEAD,          MSL_ACQ_CTRL,
                                MSL_ACQ_CODE,        MSL_ACQ_CENTER_FREQ,  MSL_ACQ_BIN_STEP,
                                MSL_ACQ_SEARCH,      MSL_ACQ_SNAPSHOT_LO,  MSL_ACQ_SNAPSHOT_HI,
                                MSL_ACQ_THRESHOLD,   MSL_ACQ_HANDOFF_CHAN, MSL_ACQ_PEAK_LO,
                                MSL_ACQ_PEAK_HI,     MSL_ACQ_PEAK_PHASE,   MSL_ACQ_PEAK_BIN,
                                MSL_ACQ_SECOND_LO,   MSL_ACQ_SECOND_HI,    MSL_ACQ_STATUS,
                                MSL_ACQ_CYCLES,      MSL_PWR_CTRL,         MSL_PWR_ON_BLOCKS,
                                MSL_PWR_OFF_BLOCKS,  MSL_PWR_STATUS,       MSL_DE_CTRL,
                                MSL_DE_BIT_SYNC};
  for (uint32_t p = 0; p < 4; p++) {
    for (uint32_t addr : {MSL_LOOP_DLL_GAIN(p), MSL_LOOP_PLL_K1(p), MSL_LOOP_PLL_K2(p),
                          MSL_LOOP_FLL_GAIN(p), MSL_LOOP_HANDOFF_MS(p), MSL_LOOP_LOCK(p),
                          MSL_LOOP_CN0(p)})
      regs.push_back(addr);
  }
  return regs;
}

struct UnitRequest {
  int unit;
  bool write;
  uint32_t addr;
  uint32_t wdata;
  uint64_t cycle;
};

struct UnitAnswer {
  bool error;
  uint32_t rdata;
  int latency;
};

struct Handoff {
  int chan;
  int source;
  int slot;
  uint32_t seed1;
  uint32_t seed2;
  uint32_t block;
  uint32_t chip;
  uint32_t frac;
  uint32_t carr_freq;
  uint32_t code_freq;
};

struct StartSeen {
  int chan;
  uint32_t cfg, code_freq, carr_freq, carr_phase, frac, chip, block;
  bool refuse;
};

struct Access {
  uint32_t data;
  int resp;
};

// Answer a silent unit owes, with the request it answers
struct HeldAnswer {
  UnitRequest request;
  UnitAnswer answer;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), sched_rng_(seed ^ 0x5EED) {
    dut_ = new Vmsl_host;
    for (uint32_t addr : unit_registers()) unit_regs[addr] = uint32_t(rng_());
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  int passed = 0;
  int failed = 0;
  Vmsl_host* dut_;

  // Lane and loop-engine responders
  int cm_ack_delay = 3;
  int start_ready_delay = 5;
  uint64_t cm_word[256] = {};
  std::function<void()> each_cycle;

  // Behavioural units with random latency and errors
  std::map<uint32_t, uint32_t> unit_regs;
  int unit_error_percent = 20;
  std::vector<UnitRequest> unit_requests;
  UnitAnswer last_answer{};
  int unit_latency = 0;

  // Silent units keep every answer until it is released, and then give the oldest one as a
  // slow unit would. A late answer can also be timed to come with the next normal answer, or
  // a fixed number of cycles after its request.
  std::array<bool, kNumUnits> unit_silent{};
  std::array<std::deque<HeldAnswer>, kNumUnits> unit_held;
  int release_with_next_answer = kUnitNone;
  int silent_answer_after = 0;
  int late_answers = 0;
  bool late_beside_answer = false;
  uint64_t last_late_cycle = 0;
  uint64_t address_cycle = 0;
  uint64_t response_cycle = 0;

  void release(int unit, int delay) { release_due_[unit] = delay; }

  // Hand-off driver and scheduler decisions
  bool handoff_pending = false;
  Handoff handoff{};
  int handoffs_taken = 0;
  int handoff_dones = 0;
  bool handoff_refused = false;
  bool handoff_during_access = false;
  uint64_t handoff_taken_cycle = 0;
  uint64_t handoff_done_cycle = 0;
  int decisions_refused = 0;
  StartSeen last_start{};

  void check(bool ok, const char* what) {
    if (ok) {
      passed++;
    } else {
      failed++;
      std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle_, what);
    }
  }

  void reset() {
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    dut_->mem_awake_i = 1;
    dut_->s_axil_awvalid_i = 1;
    dut_->s_axil_wvalid_i = 1;
    dut_->s_axil_arvalid_i = 1;
    dut_->eval();
    for (int i = 0; i < 3; i++) tick();
    check(!dut_->s_axil_awready_o && !dut_->s_axil_arready_o, "no ready in reset");
    dut_->rst_ni = 1;
    reset_cycle_ = cycle_;
    dut_->eval();
    check(!dut_->s_axil_awready_o && !dut_->s_axil_arready_o && !dut_->s_axil_wready_o,
          "no ready in the first cycle after reset");
    // finish the requests that waited through reset
    dut_->s_axil_awaddr_i = MSL_FE_STALL_LIMIT;
    dut_->s_axil_wstrb_i = 0xF;
    dut_->s_axil_araddr_i = MSL_ID;
    dut_->s_axil_bready_i = 1;
    dut_->s_axil_rready_i = 1;
    int responses = 0;
    bool write_first = false;
    for (int i = 0; i < 100 && responses < 2; i++) {
      bool aw = dut_->s_axil_awready_o, ar = dut_->s_axil_arready_o;
      if (responses == 0 && dut_->s_axil_bvalid_o) write_first = true;
      responses += dut_->s_axil_bvalid_o + dut_->s_axil_rvalid_o;
      tick();
      if (aw) dut_->s_axil_awvalid_i = 0, dut_->s_axil_wvalid_i = 0;
      if (ar) dut_->s_axil_arvalid_i = 0;
    }
    check(responses == 2, "requests waiting through reset are served");
    check(write_first, "first contest after reset goes to the write");
    dut_->s_axil_bready_i = 0;
    dut_->s_axil_rready_i = 0;
    for (int i = 0; i < 4; i++) cycle();
  }

  void set_state(int chan, int state) {
    setf(dut_->sched_i, sched_fields::kStatus + kStatusBits * chan + 7, 2, state);
  }
  int state_of(int chan) {
    return int(getf(dut_->sched_i, sched_fields::kStatus + kStatusBits * chan + 7, 2));
  }
  int gen_of(int chan) {
    return int(getf(dut_->sched_i, sched_fields::kStatus + kStatusBits * chan + 5, 2));
  }

  void drive_handoff() {
    auto& h = dut_->acq_handoff_req_i;
    setf(h, 0, 32, handoff.code_freq);
    setf(h, 32, 32, handoff.carr_freq);
    setf(h, 64, 32, handoff.frac);
    setf(h, 96, 10, handoff.chip);
    setf(h, 106, 32, handoff.block);
    setf(h, 138, 10, handoff.seed2);
    setf(h, 148, 10, handoff.seed1);
    setf(h, 158, 4, handoff.slot);
    setf(h, 162, 1, handoff.source);
    setf(h, 163, 6, handoff.chan);
  }

  int write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    dut_->s_axil_awaddr_i = addr;
    dut_->s_axil_wdata_i = data;
    dut_->s_axil_wstrb_i = strb;
    dut_->s_axil_awvalid_i = 1;
    dut_->s_axil_wvalid_i = 1;
    bool aw_done = false;
    for (int i = 0; i < 200 && !aw_done; i++) {
      aw_done = dut_->s_axil_awready_o;
      if (aw_done && !dut_->s_axil_wready_o) check(false, "AW and W taken together");
      if (aw_done) address_cycle = cycle_;
      cycle();
    }
    dut_->s_axil_awvalid_i = 0;
    dut_->s_axil_wvalid_i = 0;
    dut_->s_axil_bready_i = 1;
    int resp = -1;
    for (int i = 0; i < 400 && resp < 0; i++) {
      if (dut_->s_axil_bvalid_o) resp = dut_->s_axil_bresp_o, response_cycle = cycle_;
      cycle();
    }
    dut_->s_axil_bready_i = 0;
    check(aw_done && resp >= 0, "write completes");
    return resp;
  }

  Access read(uint32_t addr) {
    dut_->s_axil_araddr_i = addr;
    dut_->s_axil_arvalid_i = 1;
    bool ar_done = false;
    for (int i = 0; i < 200 && !ar_done; i++) {
      ar_done = dut_->s_axil_arready_o;
      if (ar_done) address_cycle = cycle_;
      cycle();
    }
    dut_->s_axil_arvalid_i = 0;
    dut_->s_axil_rready_i = 1;
    Access result{0, -1};
    int latency = 0;
    for (int i = 0; i < 400 && result.resp < 0; i++) {
      if (dut_->s_axil_rvalid_o) {
        result = Access{dut_->s_axil_rdata_o, dut_->s_axil_rresp_o};
        latency = i + 1;
        response_cycle = cycle_;
      }
      cycle();
    }
    // Cycles from the address handshake to RVALID, for reads that no unit or lane answers
    if (addr >= 0x1000 && addr < 0x2000) {
      window_latency[latency]++;
    } else if (addr < 0x2000 && unit_of(addr) == kUnitNone) {
      register_latency[latency]++;
    }
    dut_->s_axil_rready_i = 0;
    check(ar_done && result.resp >= 0, "read completes");
    return result;
  }

  void expect_read(uint32_t addr, uint32_t value, const char* what) {
    Access a = read(addr);
    if (a.resp != MSL_RESP_OKAY || a.data != value) {
      std::printf("  addr 0x%04x read 0x%08x resp %d, expected 0x%08x\n", addr, a.data, a.resp,
                  value);
    }
    check(a.resp == MSL_RESP_OKAY && a.data == value, what);
  }

  // The scheduler's settings read: one cycle to the read, answered after that edge
  uint64_t settings(int chan) {
    if (sched_read_last_) cycle();
    forced_read_ = chan;
    cycle();
    return dut_->set_rd_data_o;
  }

  void cycle() {
    if (refused_pulse_) {
      setf(dut_->sched_i, sched_fields::kRefused, 1, 0);
      refused_pulse_ = false;
    }

    // Scheduler reads in the background, never two in a row, contend for the window RAM port.
    // No channel can be active while the window RAM is cleared after reset, so none come then.
    if (forced_read_ >= 0) {
      dut_->set_rd_valid_i = 1;
      dut_->set_rd_chan_i = forced_read_;
      forced_read_ = -1;
    } else {
      dut_->set_rd_valid_i = sched_reads && !sched_read_last_ && cycle_ > reset_cycle_ + 64 &&
                             sched_rng_() % 3 == 0;
      dut_->set_rd_chan_i = sched_rng_() % 64;
    }
    sched_read_last_ = dut_->set_rd_valid_i;
    if (dut_->set_rd_valid_i) sched_read_count++;

    // unit responder
    dut_->unit_rsp_valid_i = 0;
    bool normal_answer = false;
    if (unit_due_ > 0 && --unit_due_ == 0) {
      drive_answer(unit_pending_, last_answer);
      normal_answer = true;
    }
    for (int u = 0; u < kNumUnits; u++) {
      if (release_due_[u] > 0 && --release_due_[u] == 0 && !unit_held[u].empty()) {
        HeldAnswer late = unit_held[u].front();
        unit_held[u].pop_front();
        if (late.request.write && !late.answer.error) unit_regs[late.request.addr] = late.request.wdata;
        drive_answer(u, late.answer);
        late_answers++;
        late_beside_answer = normal_answer;
        last_late_cycle = cycle_;
      }
    }
    if (uint32_t strobes = dut_->unit_req_valid_o) {
      uint64_t req = dut_->unit_req_o;
      UnitRequest r{__builtin_ctz(strobes), bool((req >> 48) & 1), uint32_t((req >> 32) & 0xFFFF),
                    uint32_t(req), cycle_};
      unit_requests.push_back(r);
      check((strobes & (strobes - 1)) == 0, "one unit request strobe at a time");
      check(r.unit == unit_of(r.addr) && r.unit != kUnitNone, "request goes to the unit of its address");
      check(unit_due_ == 0, "no request while a unit answer is due");
      bool exists = unit_regs.count(r.addr) != 0;
      bool error = !exists || int(rng_() % 100) < unit_error_percent;
      int latency = 1 + int(rng_() % 15);
      if (unit_latency) latency = unit_latency;
      if (unit_silent[r.unit]) {
        // the answer a host must never take: no error and a recognizable word
        unit_held[r.unit].push_back(HeldAnswer{r, UnitAnswer{false, 0xBAD00000u | r.addr, 0}});
        if (silent_answer_after) release_due_[r.unit] = silent_answer_after;
      } else {
        if (r.write && !error) unit_regs[r.addr] = r.wdata;
        // junk read data with every error, which the host must not pass on
        uint32_t rdata = (error || r.write) ? uint32_t(rng_()) | 1u : unit_regs[r.addr];
        last_answer = UnitAnswer{error, rdata, latency};
        unit_pending_ = r.unit;
        unit_due_ = last_answer.latency;
        if (release_with_next_answer != kUnitNone) {
          release_due_[release_with_next_answer] = latency;
          release_with_next_answer = kUnitNone;
        }
      }
    }

    // code memory responder
    dut_->cm_ack_i = 0;
    if (getf(dut_->cm_req_o, cm_fields::kReq, 1)) {
      if (++cm_wait_ > cm_ack_delay) {
        dut_->cm_ack_i = 1;
        uint32_t w = getf(dut_->cm_req_o, cm_fields::kAddr, cm_fields::kAddrW);
        if (getf(dut_->cm_req_o, cm_fields::kWe, 1)) {
          cm_word[w] = getf(dut_->cm_req_o, cm_fields::kWdata, 64);
        } else {
          dut_->cm_rdata_i = cm_word[w];
        }
        cm_wait_ = 0;
      }
    }
    // start acceptance, then the scheduler's decision a few cycles later
    dut_->start_ready_i = 0;
    dut_->start_done_i = 0;
    if (decide_delay_ > 0 && --decide_delay_ == 0) {
      if (state_of(decide_chan_) == MSL_CH_STATE_IDLE && !decide_refuse_) {
        set_state(decide_chan_, MSL_CH_STATE_ACTIVE);
        setf(dut_->sched_i, sched_fields::kStatus + kStatusBits * decide_chan_ + 5, 2,
             (gen_of(decide_chan_) + 1) & 3);
      } else {
        setf(dut_->sched_i, sched_fields::kRefused, 1, 1);
        refused_pulse_ = true;
        decisions_refused++;
      }
    }
    if (start_done_delay_ > 0 && --start_done_delay_ == 0) {
      dut_->start_done_i = 1;
      decide_delay_ = 1 + int(rng_() % 4);
    }
    if (getf(dut_->loop_o, loop_fields::kStartValid, 1)) {
      starts_seen_cycles++;
      if (++start_wait_ > start_ready_delay) {
        dut_->start_ready_i = 1;
        auto start = [&](int lsb, int width) { return getf(dut_->loop_o, loop_fields::kStart + lsb, width); };
        start_word_lo = start(0, 64);
        start_word_mid = start(64, 64);
        start_word_hi = start(128, 59);
        last_start = StartSeen{int(start(181, 6)),       uint32_t(start(0, 10)),   uint32_t(start(10, 32)),
                               uint32_t(start(42, 32)),  uint32_t(start(74, 32)),  uint32_t(start(106, 32)),
                               uint32_t(start(138, 10)), uint32_t(start(148, 32)), start(180, 1) != 0};
        decide_chan_ = last_start.chan;
        decide_refuse_ = last_start.refuse;
        starts_taken++;
        start_wait_ = 0;
        start_done_delay_ = 5;
      }
    }
    if (dut_->stop_valid_o) {
      stops++;
      stop_chan = dut_->stop_chan_o;
    }
    if (getf(dut_->loop_o, loop_fields::kOlValid, 1)) {
      ols++;
      ol_epoch = getf(dut_->loop_o, loop_fields::kOl + 0, 16);
      ol_carr = getf(dut_->loop_o, loop_fields::kOl + 16, 32);
      ol_code = getf(dut_->loop_o, loop_fields::kOl + 48, 32);
      ol_chan = getf(dut_->loop_o, loop_fields::kOl + 80, 6);
    }
    bool start_valid = getf(dut_->loop_o, loop_fields::kStartValid, 1);
    if (dut_->s_axil_bvalid_o && (start_valid || start_done_delay_ > 0))
      check(false, "write response waits for the start decision");
    setf(dut_->acq_handoff_req_i, handoff_fields::kValid, 1, handoff_pending);
    drive_handoff();
    if (each_cycle) each_cycle();
    dut_->eval();

    // hand-off handshake against the request in progress before this edge
    if (getf(dut_->acq_handoff_req_i, handoff_fields::kValid, 1) &&
        getf(dut_->acq_handoff_rsp_o, handoff_fields::kReady, 1)) {
      handoffs_taken++;
      handoff_pending = false;
      handoff_taken_cycle = cycle_;
      if (axi_busy_) handoff_during_access = true;
    }
    if (getf(dut_->acq_handoff_rsp_o, handoff_fields::kDone, 1)) {
      handoff_dones++;
      handoff_refused = getf(dut_->acq_handoff_rsp_o, handoff_fields::kRefused, 1);
      handoff_done_cycle = cycle_;
    }
    if ((dut_->s_axil_awvalid_i && dut_->s_axil_awready_o) ||
        (dut_->s_axil_arvalid_i && dut_->s_axil_arready_o))
      axi_busy_ = true;
    if ((dut_->s_axil_bvalid_o && dut_->s_axil_bready_i) ||
        (dut_->s_axil_rvalid_o && dut_->s_axil_rready_i))
      axi_busy_ = false;
    tick();
  }

  // Observed strobes
  int starts_taken = 0;
  // CH_CFG.OPEN_LOOP as the loop engine keeps it from the host's forwarded writes
  std::array<bool, 64> open_loop_seen{};
  int starts_seen_cycles = 0;
  uint64_t start_word_lo = 0, start_word_mid = 0, start_word_hi = 0;
  int stops = 0;
  int stop_chan = -1;
  int ols = 0;
  uint64_t ol_epoch = 0, ol_carr = 0, ol_code = 0, ol_chan = 0;

  uint64_t cycle_count() { return cycle_; }
  uint64_t chan_gated_cycles = 0;
  bool sched_reads = true;
  uint64_t sched_read_count = 0;
  std::map<int, int> window_latency;
  std::map<int, int> register_latency;

 private:
  std::mt19937_64 rng_;
  std::mt19937_64 sched_rng_;
  int forced_read_ = -1;
  bool sched_read_last_ = false;
  uint64_t reset_cycle_ = 0;
  uint64_t cycle_ = 0;
  int cm_wait_ = 0;
  int start_wait_ = 0;
  int start_done_delay_ = 0;
  int decide_delay_ = 0;
  int decide_chan_ = 0;
  bool decide_refuse_ = false;
  bool refused_pulse_ = false;
  int unit_due_ = 0;
  int unit_pending_ = 0;
  std::array<int, kNumUnits> release_due_{};

  void drive_answer(int unit, const UnitAnswer& answer) {
    dut_->unit_rsp_valid_i |= 1u << unit;
    setf(dut_->unit_rsp_i, kUnitRspBits * unit, 32, answer.rdata);
    setf(dut_->unit_rsp_i, kUnitRspBits * unit + 32, 1, answer.error);
  }
  bool axi_busy_ = false;

  void tick() {
    // The channel windows' gate opens on the host's own request, as the power controller does
    dut_->chan_clk_en_i = dut_->chan_clk_req_o || !dut_->rst_ni;
    if (!dut_->chan_clk_en_i) chan_gated_cycles++;
    dut_->eval();
    if (getf(dut_->loop_o, loop_fields::kOpenLoopValid, 1)) {
      open_loop_seen.at(getf(dut_->loop_o, loop_fields::kOpenLoopChan, 6)) = getf(dut_->loop_o, loop_fields::kOpenLoop, 1);
    }
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    cycle_++;
  }
};

struct ResetValue {
  uint32_t addr;
  uint32_t value;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (std::sscanf(argv[i], "+seed=%llu", (unsigned long long*)&seed) == 1) break;
  std::printf("seed %llu\n", (unsigned long long)seed);
  std::mt19937_64 rng(seed);

  Bench tb(seed);
  tb.reset();

  // Reset values
  const ResetValue resets[] = {
      {MSL_ID, MSL_ID_RESET},
      {MSL_VERSION, MSL_VERSION_RESET},
      {MSL_FE_CFG, MSL_FE_CFG_RESET},
      {MSL_FE_BLANK, MSL_FE_BLANK_RESET},
      {MSL_FE_RATE_K, MSL_FE_RATE_K_RESET},
      {MSL_FE_STALL_LIMIT, MSL_FE_STALL_LIMIT_RESET},
      {MSL_FE_STATUS, 0},
      {MSL_AGC_WINDOW, MSL_AGC_WINDOW_RESET},
      {MSL_CODE_LFSR, MSL_CODE_LFSR_RESET},
      {MSL_CODE_LENGTH, MSL_CODE_LENGTH_RESET},
      {MSL_MEAS_CTRL, MSL_MEAS_CTRL_RESET},
      {MSL_MEAS_PERIOD_INT, MSL_MEAS_PERIOD_INT_RESET},
      {MSL_MEAS_PERIOD_FRAC, MSL_MEAS_PERIOD_FRAC_RESET},
      {MSL_MEAS_FIRST_LO, 0},
      {MSL_MEAS_FIRST_HI, 0},
      {MSL_IRQ_STATUS, 0},
      {MSL_IRQ_ENABLE, MSL_IRQ_ENABLE_RESET},
      {MSL_CH_STOPPED_LO, 0},
      {MSL_CH_STOPPED_HI, 0},
      {MSL_UNIT_TIMEOUT, MSL_UNIT_TIMEOUT_RESET},
      {MSL_RING_BASE_LO(0), 0},
      {MSL_RING_CFG(2), 0},
      {MSL_RING_READ_INDEX(1), 0},
      {MSL_CH_CFG(5), 0},
      {MSL_CH_TRACK(63), 0},
  };
  for (const ResetValue& r : resets) tb.expect_read(r.addr, r.value, "reset value");
  tb.check((MSL_CODE_LFSR_RESET & MSL_CODE_LFSR_TAPS1_MASK) == MSL_CODE_LFSR_TAPS1_RESET &&
               ((MSL_CODE_LFSR_RESET & MSL_CODE_LFSR_TAPS2_MASK) >> MSL_CODE_LFSR_TAPS2_SHIFT) ==
                   MSL_CODE_LFSR_TAPS2_RESET,
           "CODE_LFSR reset agrees with its fields");

  // Read and write of RW registers, reserved bits dropped
  struct Rw {
    uint32_t addr;
    uint32_t mask;
  };
  const Rw rws[] = {
      {MSL_FE_CFG, MSL_FE_CFG_MASK},
      {MSL_FE_BLANK, MSL_FE_BLANK_MASK},
      {MSL_FE_RATE_K, 0xFFFFFFFFu},
      {MSL_FE_STALL_LIMIT, 0xFFFFFFFFu},
      {MSL_AGC_WINDOW, MSL_AGC_WINDOW_MASK},
      {MSL_CODE_LENGTH, MSL_CODE_LENGTH_MASK},
      {MSL_MEAS_PERIOD_INT, 0xFFFFFFFFu},
      {MSL_MEAS_PERIOD_FRAC, MSL_MEAS_PERIOD_FRAC_MASK},
      {MSL_MEAS_FIRST_LO, 0xFFFFFFFFu},
      {MSL_MEAS_FIRST_HI, 0xFFFFFFFFu},
      {MSL_IRQ_ENABLE, MSL_IRQ_MASK},
      {MSL_RING_BASE_LO(1), MSL_RING_BASE_LO_MASK},
      {MSL_RING_BASE_HI(2), MSL_RING_BASE_HI_MASK},
      {MSL_RING_READ_INDEX(0), 0xFFFFFFFFu},
      {MSL_CH_TRACK(17), MSL_CH_TRACK_MASK},
      {MSL_CH_SEEDS(40), MSL_CH_SEEDS_MASK},
      {MSL_CH_CODE_FREQ(63), 0xFFFFFFFFu},
      {MSL_CH_OL_CARR_INC(9), 0xFFFFFFFFu},
  };
  for (const Rw& r : rws) {
    uint32_t value = uint32_t(rng());
    tb.check(tb.write(r.addr, value) == MSL_RESP_OKAY, "RW write answered OKAY");
    tb.expect_read(r.addr, value & r.mask, "RW read back with reserved bits zero");
  }

  // CODE_LFSR stores each STAGES field clamped to 2..10
  const auto clamp_stages = [](uint32_t stages) {
    return stages < MSL_CODE_LFSR_STAGES_MIN   ? MSL_CODE_LFSR_STAGES_MIN
           : stages > MSL_CODE_LFSR_STAGES_MAX ? MSL_CODE_LFSR_STAGES_MAX
                                               : stages;
  };
  for (uint32_t stages = 0; stages < 16; stages++) {
    const uint32_t value = (uint32_t(rng()) & ~(MSL_CODE_LFSR_STAGES1_MASK | MSL_CODE_LFSR_STAGES2_MASK)) |
                           stages << MSL_CODE_LFSR_STAGES1_SHIFT | (15 - stages) << MSL_CODE_LFSR_STAGES2_SHIFT;
    const uint32_t stored = (value & (MSL_CODE_LFSR_TAPS1_MASK | MSL_CODE_LFSR_TAPS2_MASK)) |
                            clamp_stages(stages) << MSL_CODE_LFSR_STAGES1_SHIFT |
                            clamp_stages(15 - stages) << MSL_CODE_LFSR_STAGES2_SHIFT;
    tb.check(tb.write(MSL_CODE_LFSR, value) == MSL_RESP_OKAY, "CODE_LFSR write answered OKAY");
    tb.expect_read(MSL_CODE_LFSR, stored, "CODE_LFSR read back with STAGES clamped");
  }
  tb.write(MSL_CODE_LFSR, MSL_CODE_LFSR_RESET);
  tb.write(MSL_FE_CFG, MSL_FE_CFG_FE_ENABLE_MASK | 2);
  tb.check(getf(tb.dut_->cfg_o, cfg_fields::kFeEnable, 1) == 1, "FE_ENABLE drives cfg_o.fe_enable");
  tb.write(MSL_FE_RATE_K, 0x12345678);
  tb.check(getf(tb.dut_->cfg_o, cfg_fields::kRateK, 32) == 0x12345678, "FE_RATE_K drives cfg_o.rate_k");
  tb.write(MSL_CH_TRACK(17), (3u << MSL_CH_TRACK_SPACING_SHIFT) |
                                 (9u << MSL_CH_TRACK_INT_LEN_SHIFT) |
                                 (2u << MSL_CH_TRACK_PROFILE_SHIFT));
  {
    uint64_t t = tb.settings(17) >> kSetCfgLsb;
    tb.check(((t >> 7) & 7) == 3 && ((t >> 2) & 31) == 9 && (t & 3) == 2,
             "CH_TRACK fields reach the scheduler's settings read");
  }

  // SLVERR cases
  const uint32_t unmapped[] = {0x0008, 0x004C, 0x00A0, 0x00BC, 0x0160, 0x011C, 0x01D4, 0x01FC,
                               0x0700, 0x0802, 0x0FFC, 0x3000, 0xFFFC};
  for (uint32_t addr : unmapped) {
    size_t forwarded = tb.unit_requests.size();
    tb.check(tb.write(addr, 1) == MSL_RESP_SLVERR, "unmapped write answered SLVERR");
    Access a = tb.read(addr);
    tb.check(a.resp == MSL_RESP_SLVERR && a.data == 0, "unmapped read answered SLVERR with 0");
    tb.check(tb.unit_requests.size() == forwarded, "unmapped access not forwarded");
  }
  const uint32_t read_only[] = {MSL_ID, MSL_FE_LOST, MSL_CYCLES_LO, MSL_RING_WRITE_INDEX(1),
                                MSL_CH_STATUS(3), MSL_CH_EPOCH(3), MSL_MEAS_STATUS};
  for (uint32_t addr : read_only) {
    Access before = tb.read(addr);
    tb.check(tb.write(addr, 0xFFFFFFFF) == MSL_RESP_SLVERR, "RO write answered SLVERR");
    if (addr != MSL_CYCLES_LO) tb.expect_read(addr, before.data, "RO write changes nothing");
  }
  tb.write(MSL_FE_STALL_LIMIT, 0x55);
  tb.check(tb.write(MSL_FE_STALL_LIMIT, 0xAA, 0x7) == MSL_RESP_SLVERR, "partial strobe SLVERR");
  tb.expect_read(MSL_FE_STALL_LIMIT, 0x55, "partial strobe changes nothing");
  tb.check(tb.read(MSL_CH_CMD(2)).resp == MSL_RESP_OKAY, "WO read answered OKAY");

  // Static fields of a busy channel
  tb.write(MSL_CH_START_BLOCK(7), 0x1111);
  tb.set_state(7, MSL_CH_STATE_ACTIVE);
  tb.check(tb.write(MSL_CH_START_BLOCK(7), 0x2222) == MSL_RESP_SLVERR,
           "static field of an active channel answered SLVERR");
  tb.expect_read(MSL_CH_START_BLOCK(7), 0x1111, "static field unchanged");
  tb.check(tb.write(MSL_CH_TRACK(7), 5) == MSL_RESP_OKAY, "CH_TRACK writable while active");
  tb.set_state(7, MSL_CH_STATE_STOPPING);
  tb.check(tb.write(MSL_CH_CFG(7), 1) == MSL_RESP_SLVERR, "CH_CFG of a stopping channel");
  tb.set_state(7, MSL_CH_STATE_IDLE);
  tb.check(tb.write(MSL_CH_START_BLOCK(7), 0x2222) == MSL_RESP_OKAY, "static field when idle");

  // Code memory window
  tb.check(tb.write(MSL_CODE_MEM_LO(5), 0xDEADBEEF) == MSL_RESP_OKAY, "code memory low half");
  tb.check(tb.write(MSL_CODE_MEM_HI(5), 0x01234567) == MSL_RESP_OKAY, "code memory high half");
  tb.check(tb.cm_word[5] == 0x01234567DEADBEEFull, "code memory word written whole");
  tb.expect_read(MSL_CODE_MEM_LO(5), 0xDEADBEEF, "code memory low read");
  tb.expect_read(MSL_CODE_MEM_HI(5), 0x01234567, "code memory high read");
  tb.write(MSL_CH_CFG(12), MSL_CH_CFG_CODE_SOURCE_MASK);
  tb.set_state(12, MSL_CH_STATE_ACTIVE);
  tb.check(tb.write(MSL_CODE_MEM_HI(5), 0) == MSL_RESP_SLVERR,
           "code memory write while a memory-sourced channel runs");
  tb.check(tb.read(MSL_CODE_MEM_LO(5)).resp == MSL_RESP_SLVERR,
           "code memory read while a memory-sourced channel runs");
  tb.check(tb.cm_word[5] == 0x01234567DEADBEEFull, "refused code memory write changes nothing");
  tb.set_state(12, MSL_CH_STATE_IDLE);

  // Start builds the request from the channel window
  const int chan = 33;
  tb.write(MSL_CH_START_BLOCK(chan), 0xCAFE0001);
  tb.write(MSL_CH_CODE_CHIP(chan), 0x2AB);
  tb.write(MSL_CH_CODE_FRAC(chan), 0x87654321);
  tb.write(MSL_CH_CARR_PHASE(chan), 0x0BADF00D);
  tb.write(MSL_CH_CARR_FREQ(chan), 0xFFFF1234);
  tb.write(MSL_CH_CODE_FREQ(chan), 0x00ABCDEF);
  tb.write(MSL_CH_TRACK(chan), (5u << MSL_CH_TRACK_SPACING_SHIFT) |
                                   (17u << MSL_CH_TRACK_INT_LEN_SHIFT) |
                                   (1u << MSL_CH_TRACK_PROFILE_SHIFT));
  tb.start_ready_delay = 20;
  tb.check(tb.write(MSL_CH_CMD(chan), MSL_CH_CMD_START) == MSL_RESP_OKAY, "start answered OKAY");
  tb.check(tb.starts_taken == 1, "one start request");
  tb.check(tb.starts_seen_cycles > 20, "start held until ready");
  {
    // loop_start_t from bit 0: cfg, code_freq, carr_freq, carr_phase, frac, chip, block, refuse, chan
    unsigned __int128 lo = tb.start_word_lo;
    unsigned __int128 all = lo | ((unsigned __int128)tb.start_word_mid << 64);
    auto field = [&](int lsb, int width) -> uint64_t {
      unsigned __int128 v = all >> lsb;
      if (lsb + width > 128) v |= (unsigned __int128)tb.start_word_hi << (128 - lsb);
      return uint64_t(v & ((((unsigned __int128)1) << width) - 1));
    };
    uint64_t cfg = field(0, 10);
    tb.check(((cfg >> 7) & 7) == 5 && ((cfg >> 2) & 31) == 17 && (cfg & 3) == 1, "start cfg");
    tb.check(field(10, 32) == 0x00ABCDEF, "start code frequency");
    tb.check(field(42, 32) == 0xFFFF1234, "start carrier frequency");
    tb.check(field(74, 32) == 0x0BADF00D, "start carrier phase");
    tb.check(field(106, 32) == 0x87654321, "start code fraction");
    uint64_t upper = tb.start_word_hi;
    tb.check(((upper >> (138 - 128)) & 0x3FF) == 0x2AB, "start code chip");
    tb.check(((upper >> (148 - 128)) & 0xFFFFFFFF) == 0xCAFE0001, "start block");
    tb.check(((upper >> (180 - 128)) & 1) == 0, "host start not marked refused");
    tb.check(((upper >> (181 - 128)) & 0x3F) == chan, "start channel");
  }

  // Stop and open-loop update
  tb.write(MSL_CH_CMD(chan), MSL_CH_CMD_STOP);
  tb.check(tb.stops == 1 && tb.stop_chan == chan, "stop strobe with its channel");
  tb.write(MSL_CH_CMD(chan), 3);
  tb.check(tb.stops == 1 && tb.starts_taken == 1, "command 3 does nothing");
  tb.write(MSL_CH_OL_CODE_INC(chan), 0x11112222);
  tb.write(MSL_CH_OL_CARR_INC(chan), 0x33334444);
  tb.check(tb.ols == 0, "no update before CH_OL_EPOCH");
  tb.write(MSL_CH_OL_EPOCH(chan), 0xBEEF);
  tb.check(tb.ols == 1 && tb.ol_code == 0x11112222 && tb.ol_carr == 0x33334444 &&
               tb.ol_epoch == 0xBEEF && tb.ol_chan == chan,
           "open-loop update carries the window");

  // 64-bit capture
  tb.dut_->sample_index_i = 0x0000000500000010ull;
  tb.expect_read(MSL_SAMPLE_INDEX_LO, 0x10, "sample index low");
  tb.dut_->sample_index_i = 0x0000000700000020ull;
  tb.expect_read(MSL_SAMPLE_INDEX_HI, 0x5, "sample index high captured by the low read");
  {
    Access c0 = tb.read(MSL_CYCLES_LO);
    uint64_t t0 = tb.cycle_count();
    Access c1 = tb.read(MSL_CYCLES_LO);
    uint64_t t1 = tb.cycle_count();
    tb.check(c1.data - c0.data == t1 - t0, "CYCLES counts core cycles");
  }
  tb.dut_->lane_enable_i = 1;
  for (int i = 0; i < 100; i++) tb.cycle();
  tb.dut_->lane_enable_i = 0;
  {
    Access l0 = tb.read(MSL_LANE_CYCLES_LO);
    Access l1 = tb.read(MSL_LANE_CYCLES_LO);
    tb.check(l0.data >= 100 && l1.data == l0.data, "LANE_CYCLES counts only enabled cycles");
  }

  // Interrupt status and same-cycle events
  tb.write(MSL_IRQ_ENABLE, MSL_IRQ_RING_FULL_MASK);
  setf(tb.dut_->ring_status_i, ring_fields::kFull, 1, 1);
  tb.cycle();
  setf(tb.dut_->ring_status_i, ring_fields::kFull, 1, 0);
  tb.cycle();
  tb.cycle();
  tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_RING_FULL_MASK, "event sets IRQ_STATUS");
  tb.check(tb.dut_->irq_o == 1, "irq_o follows status and enable");
  // the event stays up to the apply cycle, which is the last one before bvalid
  tb.each_cycle = [&]() { setf(tb.dut_->ring_status_i, ring_fields::kFull, 1, !tb.dut_->s_axil_bvalid_o); };
  tb.write(MSL_IRQ_STATUS, MSL_IRQ_RING_FULL_MASK);
  tb.each_cycle = nullptr;
  setf(tb.dut_->ring_status_i, ring_fields::kFull, 1, 0);
  tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_RING_FULL_MASK, "event with its clear keeps the bit");
  tb.write(MSL_IRQ_STATUS, MSL_IRQ_RING_FULL_MASK);
  tb.expect_read(MSL_IRQ_STATUS, 0, "W1C clears the bit");
  tb.cycle();
  tb.cycle();
  tb.check(tb.dut_->irq_o == 0, "irq_o drops after the clear");
  setf(tb.dut_->sched_i, sched_fields::kRefused, 1, 1);
  tb.cycle();
  setf(tb.dut_->sched_i, sched_fields::kRefused, 1, 0);
  tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_REFUSED_MASK, "refused start sets REFUSED");
  tb.check(tb.dut_->irq_o == 0, "disabled source keeps irq_o low");
  tb.write(MSL_IRQ_STATUS, MSL_IRQ_MASK);

  // Stopped channels
  setf(tb.dut_->sched_i, sched_fields::kStopped + 40, 1, 1);
  tb.cycle();
  setf(tb.dut_->sched_i, sched_fields::kStopped + 40, 1, 0);
  tb.expect_read(MSL_CH_STOPPED_HI, 1u << 8, "CH_STOPPED set by a stop");
  tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_CHAN_STOP_MASK, "stop sets CHAN_STOP");
  tb.write(MSL_CH_STOPPED_HI, 1u << 8);
  tb.expect_read(MSL_CH_STOPPED_HI, 0, "CH_STOPPED W1C");

  // Acknowledged epoch
  setf(tb.dut_->sched_i, sched_fields::kStatus + kStatusBits * 9 + 5, 2, 2);
  setf(tb.dut_->ack_i, kAckValid, 1, 1);
  setf(tb.dut_->ack_i, 0, kAckValid, (9u << 18) | (2u << 16) | 0x1234);
  tb.cycle();
  setf(tb.dut_->ack_i, 0, kAckValid, (9u << 18) | (1u << 16) | 0x5678);
  tb.cycle();
  setf(tb.dut_->ack_i, kAckValid, 1, 0);
  tb.expect_read(MSL_CH_EPOCH(9), 0x1234, "CH_EPOCH keeps the current generation's ack");

  // Ring side effects
  tb.dut_->eval();
  tb.write(MSL_RING_CFG(1), MSL_RING_CFG_ENABLE_MASK | (5u << MSL_RING_CFG_SIZE_LOG2_SHIFT));
  tb.expect_read(MSL_RING_CFG(1), MSL_RING_CFG_ENABLE_MASK | (5u << MSL_RING_CFG_SIZE_LOG2_SHIFT),
                 "RING_CFG read back");
  setf(tb.dut_->ring_status_i, ring_fields::kWriteIndex + 32, 32, 77);
  setf(tb.dut_->ring_status_i, ring_fields::kHalted + 1, 1, 1);
  setf(tb.dut_->ring_status_i, ring_fields::kResp + 2, 2, 2);
  tb.expect_read(MSL_RING_WRITE_INDEX(1), 77, "RING_WRITE_INDEX from the writer");
  tb.expect_read(MSL_RING_STATUS(1), 0x5, "RING_STATUS from the writer");
  setf(tb.dut_->ring_status_i, ring_fields::kBusy + 1, 1, 1);
  tb.expect_read(MSL_RING_STATUS(1), 0x5 | MSL_RING_STATUS_BUSY_MASK, "RING_STATUS.BUSY from the writer");
  tb.expect_read(MSL_RING_STATUS(0), 0, "RING_STATUS.BUSY of the ring read");
  setf(tb.dut_->ring_status_i, ring_fields::kBusy + 1, 1, 0);
  {
    int restarts = 0;
    tb.each_cycle = [&]() { restarts += getf(tb.dut_->ring_ctrl_o, ring_fields::kRestart + 1, 1); };
    tb.write(MSL_RING_STATUS(1), 1);
    tb.each_cycle = nullptr;
    tb.check(restarts == 1, "HALTED W1C restarts the ring once");
  }

  // Alternation of waiting write and read: the reset contest went to the write
  for (int contest = 0; contest < 2; contest++) {
    uint32_t value = 0x90 + contest;
    tb.dut_->s_axil_awaddr_i = MSL_FE_STALL_LIMIT;
    tb.dut_->s_axil_wdata_i = value;
    tb.dut_->s_axil_wstrb_i = 0xF;
    tb.dut_->s_axil_araddr_i = MSL_FE_STALL_LIMIT;
    tb.dut_->s_axil_awvalid_i = 1;
    tb.dut_->s_axil_wvalid_i = 1;
    tb.dut_->s_axil_arvalid_i = 1;
    tb.dut_->s_axil_bready_i = 1;
    tb.dut_->s_axil_rready_i = 1;
    int order = 0, write_at = -1, read_at = -1;
    uint32_t read_data = 0;
    for (int i = 0; i < 100 && (write_at < 0 || read_at < 0); i++) {
      if (tb.dut_->s_axil_bvalid_o) write_at = order++;
      if (tb.dut_->s_axil_rvalid_o) read_at = order++, read_data = tb.dut_->s_axil_rdata_o;
      bool aw = tb.dut_->s_axil_awready_o, ar = tb.dut_->s_axil_arready_o;
      tb.cycle();
      if (aw) tb.dut_->s_axil_awvalid_i = 0, tb.dut_->s_axil_wvalid_i = 0;
      if (ar) tb.dut_->s_axil_arvalid_i = 0;
    }
    tb.dut_->s_axil_bready_i = 0;
    tb.dut_->s_axil_rready_i = 0;
    if (contest == 0) {
      tb.check(read_at == 0 && write_at == 1 && read_data == 0x55,
               "second contest goes to the read");
    } else {
      tb.check(write_at == 0 && read_at == 1 && read_data == value,
               "third contest goes to the write");
    }
  }

  // Unit register forwarding against the behavioural units
  {
    const std::vector<uint32_t> regs = unit_registers();
    const uint32_t holes[] = {0x00E0, 0x00FC, 0x021C, 0x0300, 0x03FC, 0x0424,
                              0x04FC, 0x0510, 0x05FC, 0x0608, 0x06FC};
    bool latency_seen[16] = {};
    int outcomes[2][2] = {};
    for (int i = 0; i < 400; i++) {
      bool hole = rng() % 5 == 0;
      uint32_t addr = hole ? holes[rng() % std::size(holes)] : regs[rng() % regs.size()];
      bool write = rng() & 1;
      size_t before = tb.unit_requests.size();
      uint32_t held = tb.unit_regs.count(addr) ? tb.unit_regs[addr] : 0;
      uint32_t value = uint32_t(rng());
      Access a{0, -1};
      if (write) {
        a.resp = tb.write(addr, value);
      } else {
        a = tb.read(addr);
      }
      bool one = tb.unit_requests.size() == before + 1;
      tb.check(one, "one unit request per access");
      if (!one) continue;
      const UnitRequest& r = tb.unit_requests.back();
      tb.check(r.unit == unit_of(addr) && r.write == write && r.addr == addr &&
                   (!write || r.wdata == value),
               "request carries the access");
      const UnitAnswer& answer = tb.last_answer;
      latency_seen[answer.latency] = true;
      outcomes[write][answer.error]++;
      tb.check(!hole || answer.error, "hole answered with error");
      int wanted = answer.error ? MSL_RESP_SLVERR : MSL_RESP_OKAY;
      if (a.resp != wanted || (!write && a.data != (answer.error ? 0 : held)))
        std::printf("  unit access 0x%04x %s resp %d data 0x%08x, unit answered error %d\n", addr,
                    write ? "write" : "read", a.resp, a.data, answer.error);
      tb.check(a.resp == wanted, "unit answer becomes the AXI response");
      if (!write) tb.check(a.data == (answer.error ? 0 : held), "unit read data, 0 on error");
    }
    for (int l = 1; l <= 15; l++) tb.check(latency_seen[l], "every unit latency from 1 to 15 seen");
    tb.check(outcomes[0][0] && outcomes[0][1] && outcomes[1][0] && outcomes[1][1],
             "reads and writes seen with and without error");

    // A partial strobe is refused by the host itself
    tb.unit_error_percent = 0;
    tb.check(tb.write(MSL_ACQ_THRESHOLD, 0x1234) == MSL_RESP_OKAY, "unit write without error");
    size_t before = tb.unit_requests.size();
    for (uint32_t strobe : {0x0u, 0x1u, 0x7u, 0xEu})
      tb.check(tb.write(MSL_ACQ_THRESHOLD, 0x5678, strobe) == MSL_RESP_SLVERR,
               "unit write with a partial strobe answered SLVERR");
    tb.check(tb.unit_requests.size() == before, "partial strobe not forwarded");
    tb.check(tb.unit_regs[MSL_ACQ_THRESHOLD] == 0x1234, "partial strobe changes nothing");
    tb.expect_read(MSL_ACQ_THRESHOLD, 0x1234, "unit register read back");
    tb.unit_error_percent = 20;
  }

  // CH_DATA from data extraction
  {
    uint32_t data[64];
    for (int c = 0; c < 64; c++) {
      data[c] = uint32_t(rng()) & MSL_CH_DATA_MASK;
      setf(tb.dut_->chan_data_i, kChanDataBits * c, kChanDataBits, data[c]);
    }
    for (int c : {0, 1, 7, 8, 31, 32, 55, 63}) tb.expect_read(MSL_CH_DATA(c), data[c], "CH_DATA");
    tb.check(tb.write(MSL_CH_DATA(8), 0xFF) == MSL_RESP_SLVERR, "CH_DATA write answered SLVERR");
    tb.expect_read(MSL_CH_DATA(8), data[8], "CH_DATA unchanged by a write");
  }

  // Unit interrupt events
  {
    struct Event {
      uint8_t* input;
      uint32_t mask;
      const char* name;
    };
    const Event events[] = {{&tb.dut_->acq_done_i, MSL_IRQ_ACQ_DONE_MASK, "ACQ_DONE"},
                            {&tb.dut_->loss_of_lock_i, MSL_IRQ_LOSS_OF_LOCK_MASK, "LOSS_OF_LOCK"},
                            {&tb.dut_->frame_sync_i, MSL_IRQ_FRAME_SYNC_MASK, "FRAME_SYNC"},
                            {&tb.dut_->frame_loss_i, MSL_IRQ_FRAME_LOSS_MASK, "FRAME_LOSS"}};
    tb.write(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    tb.expect_read(MSL_IRQ_STATUS, 0, "IRQ_STATUS clear before the unit events");
    for (const Event& e : events) {
      tb.write(MSL_IRQ_ENABLE, e.mask);
      *e.input = 1;
      tb.cycle();
      *e.input = 0;
      tb.cycle();
      tb.cycle();
      tb.expect_read(MSL_IRQ_STATUS, e.mask, e.name);
      tb.check(tb.dut_->irq_o == 1, "unit event raises irq_o when enabled");
      tb.each_cycle = [&]() { *e.input = !tb.dut_->s_axil_bvalid_o; };
      tb.write(MSL_IRQ_STATUS, e.mask);
      tb.each_cycle = nullptr;
      *e.input = 0;
      tb.expect_read(MSL_IRQ_STATUS, e.mask, "unit event with its clear keeps the bit");
      tb.write(MSL_IRQ_STATUS, e.mask);
      tb.expect_read(MSL_IRQ_STATUS, 0, "unit event bit cleared by W1C");
    }
    tb.write(MSL_IRQ_ENABLE, 0);
  }

  // Silent units
  {
    const uint64_t limit = MSL_UNIT_TIMEOUT_CYCLES;
    auto owed = [](int unit) { return 1u << (MSL_UNIT_TIMEOUT_OWED_SHIFT + unit); };
    auto sent = [&](size_t before) { return tb.unit_requests.size() - before; };
    auto after_request = [&]() { return tb.response_cycle - tb.unit_requests.back().cycle; };
    tb.unit_error_percent = 0;
    tb.write(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    tb.write(MSL_IRQ_ENABLE, MSL_IRQ_UNIT_TIMEOUT_MASK);

    // A read of a silent loop engine ends with SLVERR and 0 one cycle after the limit
    tb.unit_silent[kUnitLoop] = true;
    size_t before = tb.unit_requests.size();
    Access a = tb.read(MSL_LOOP_PLL_K1(1));
    tb.check(sent(before) == 1, "read of a silent unit sent once");
    tb.check(a.resp == MSL_RESP_SLVERR && a.data == 0, "timed-out read answered SLVERR with 0");
    tb.check(after_request() == limit + 1, "timed-out read answered one cycle after the limit");
    tb.check(tb.response_cycle - tb.address_cycle == limit + 4, "timed-out read answered 68 cycles after ARREADY");
    tb.cycle();
    tb.check(tb.dut_->irq_o == 1, "unit timeout raises irq_o when enabled");
    tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_UNIT_TIMEOUT_MASK, "timeout sets IRQ_STATUS.UNIT_TIMEOUT");
    tb.expect_read(MSL_UNIT_TIMEOUT, 1 | owed(kUnitLoop), "timeout counted and the answer owed");
    tb.write(MSL_IRQ_STATUS, MSL_IRQ_UNIT_TIMEOUT_MASK);
    tb.check(tb.dut_->irq_o == 0, "UNIT_TIMEOUT cleared by W1C");

    // A write to a silent power controller ends the same way and touches no host state
    tb.unit_silent[kUnitPower] = true;
    tb.write(MSL_FE_STALL_LIMIT, 0x1357);
    const int stops = tb.stops, ols = tb.ols, starts = tb.starts_taken;
    const uint64_t cm = tb.cm_word[5];
    before = tb.unit_requests.size();
    tb.check(tb.write(MSL_PWR_ON_BLOCKS, 0x2468) == MSL_RESP_SLVERR,
             "timed-out write answered SLVERR");
    tb.check(sent(before) == 1, "write to a silent unit sent once");
    tb.check(after_request() == limit + 1, "timed-out write answered one cycle after the limit");
    tb.check(tb.response_cycle - tb.address_cycle == limit + 4, "timed-out write answered 68 cycles after AWREADY");
    tb.check(tb.stops == stops && tb.ols == ols && tb.starts_taken == starts && tb.cm_word[5] == cm,
             "timed-out write sends nothing else");
    tb.expect_read(MSL_FE_STALL_LIMIT, 0x1357, "timed-out write changes no global register");
    tb.expect_read(MSL_UNIT_TIMEOUT, 2 | owed(kUnitLoop) | owed(kUnitPower), "two units owe at once");
    tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_UNIT_TIMEOUT_MASK, "write timeout sets the interrupt");
    tb.write(MSL_IRQ_STATUS, MSL_IRQ_UNIT_TIMEOUT_MASK);

    // Other units and the global registers carry on
    before = tb.unit_requests.size();
    tb.check(tb.write(MSL_ACQ_CENTER_FREQ, 0x0BEEF) == MSL_RESP_OKAY, "other unit written while owed");
    tb.expect_read(MSL_ACQ_CENTER_FREQ, 0x0BEEF, "other unit read while owed");
    tb.check(sent(before) == 2, "other unit requested while owed");
    tb.check(tb.write(MSL_FE_STALL_LIMIT, 0x2468) == MSL_RESP_OKAY, "global write while owed");
    tb.expect_read(MSL_FE_STALL_LIMIT, 0x2468, "global read while owed");

    // An owing unit is refused at once and is not asked
    before = tb.unit_requests.size();
    a = tb.read(MSL_LOOP_PLL_K1(1));
    tb.check(a.resp == MSL_RESP_SLVERR && a.data == 0, "read of an owing unit answered SLVERR with 0");
    tb.check(tb.response_cycle - tb.address_cycle == 5, "owing unit refused as fast as a register");
    tb.check(tb.write(MSL_LOOP_PLL_K1(1), 5) == MSL_RESP_SLVERR, "write of an owing unit refused");
    tb.check(sent(before) == 0, "owing unit not requested");
    tb.expect_read(MSL_UNIT_TIMEOUT, 2 | owed(kUnitLoop) | owed(kUnitPower),
                   "refusals not counted as timeouts");
    tb.expect_read(MSL_IRQ_STATUS, 0, "refusals raise no interrupt");

    // The loop engine's late answer comes in the cycle of an acquisition answer and is dropped
    tb.unit_silent[kUnitLoop] = false;
    tb.release_with_next_answer = kUnitLoop;
    tb.unit_latency = 7;
    tb.expect_read(MSL_ACQ_THRESHOLD, tb.unit_regs[MSL_ACQ_THRESHOLD],
                   "other unit's read takes its own answer beside the late one");
    tb.check(tb.late_answers == 1 && tb.late_beside_answer, "late answer came with the other answer");
    tb.expect_read(MSL_UNIT_TIMEOUT, 2 | owed(kUnitPower), "late answer clears its OWED bit only");
    before = tb.unit_requests.size();
    tb.expect_read(MSL_LOOP_PLL_K1(1), tb.unit_regs[MSL_LOOP_PLL_K1(1)],
                   "unit served again after its late answer");
    tb.check(sent(before) == 1 && after_request() == 8, "unit answered by its own answer");

    // The power controller's late answer comes with the port idle
    tb.unit_silent[kUnitPower] = false;
    tb.release(kUnitPower, 3);
    for (int i = 0; i < 8; i++) tb.cycle();
    tb.check(tb.late_answers == 2 && !tb.late_beside_answer, "late answer with the port idle");
    tb.expect_read(MSL_UNIT_TIMEOUT, 2, "idle late answer clears its OWED bit");
    tb.check(tb.write(MSL_PWR_ON_BLOCKS, 77) == MSL_RESP_OKAY, "unit written again after its answer");
    tb.expect_read(MSL_PWR_ON_BLOCKS, 77, "unit read again after its answer");

    // An answer in the last cycle of the wait is taken, one a cycle later is not
    tb.unit_latency = int(limit);
    tb.expect_read(MSL_DE_BIT_SYNC, tb.unit_regs[MSL_DE_BIT_SYNC], "answer in the last cycle taken");
    tb.check(after_request() == limit + 1, "last-cycle answer passed on in the next cycle");
    tb.unit_silent[kUnitData] = true;
    tb.silent_answer_after = int(limit) + 1;
    a = tb.read(MSL_DE_CTRL);
    tb.check(a.resp == MSL_RESP_SLVERR && a.data == 0, "answer one cycle late not taken");
    tb.check(tb.late_answers == 3 && tb.last_late_cycle == tb.response_cycle,
             "late answer came with RVALID");
    tb.expect_read(MSL_UNIT_TIMEOUT, 3, "late answer beside the timeout's response dropped");
    tb.silent_answer_after = 0;
    tb.unit_silent[kUnitData] = false;
    tb.unit_latency = 0;
    tb.expect_read(MSL_DE_CTRL, tb.unit_regs[MSL_DE_CTRL], "unit served after that late answer");

    // A write of UNIT_TIMEOUT clears the count and leaves OWED
    tb.unit_silent[kUnitRateSwitch] = true;
    tb.check(tb.write(MSL_RS_RATIO, 9) == MSL_RESP_SLVERR, "silent rate switch times out");
    tb.expect_read(MSL_UNIT_TIMEOUT, 4 | owed(kUnitRateSwitch), "fourth timeout counted");
    tb.check(tb.write(MSL_UNIT_TIMEOUT, 0xFFFFFFFF) == MSL_RESP_OKAY, "UNIT_TIMEOUT write answered OKAY");
    tb.expect_read(MSL_UNIT_TIMEOUT, owed(kUnitRateSwitch), "write clears the count, not OWED");
    tb.unit_silent[kUnitRateSwitch] = false;
    tb.release(kUnitRateSwitch, 1);
    tb.cycle();
    tb.cycle();
    tb.expect_read(MSL_UNIT_TIMEOUT, 0, "rate switch's late answer clears OWED");
    tb.check(tb.late_answers == 4, "every late answer given");

    tb.write(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    tb.write(MSL_IRQ_ENABLE, 0);
    tb.unit_error_percent = 20;
  }

  // Acquisition hand-off
  auto random_handoff = [&](int chan) {
    Handoff h;
    h.chan = chan;
    h.source = int(rng() & 1);
    h.slot = int(rng() & 0xF);
    h.seed1 = uint32_t(rng() & 0x3FF);
    h.seed2 = uint32_t(rng() & 0x3FF);
    h.block = uint32_t(rng());
    h.chip = uint32_t(rng() % 1023);
    h.frac = uint32_t(rng());
    h.carr_freq = uint32_t(rng());
    h.code_freq = uint32_t(rng());
    return h;
  };
  auto wait_handoff_done = [&](int dones) {
    for (int i = 0; i < 500 && tb.handoff_dones < dones; i++) tb.cycle();
    tb.check(tb.handoff_dones == dones, "hand-off reported done");
  };
  auto handoff_window = [&](const Handoff& h, bool open_loop) {
    int c = h.chan;
    tb.expect_read(MSL_CH_CFG(c),
                   uint32_t(h.source) | (uint32_t(h.slot) << MSL_CH_CFG_CODE_SLOT_SHIFT) |
                       (open_loop ? MSL_CH_CFG_OPEN_LOOP_MASK : 0u),
                   "hand-off CH_CFG, OPEN_LOOP kept");
    tb.expect_read(MSL_CH_SEEDS(c), h.seed1 | (h.seed2 << MSL_CH_SEEDS_SEED2_SHIFT), "hand-off CH_SEEDS");
    tb.expect_read(MSL_CH_START_BLOCK(c), h.block, "hand-off CH_START_BLOCK");
    tb.expect_read(MSL_CH_CODE_CHIP(c), h.chip, "hand-off CH_CODE_CHIP");
    tb.expect_read(MSL_CH_CODE_FRAC(c), h.frac, "hand-off CH_CODE_FRAC");
    tb.expect_read(MSL_CH_CARR_PHASE(c), 0, "hand-off CH_CARR_PHASE");
    tb.expect_read(MSL_CH_CARR_FREQ(c), h.carr_freq, "hand-off CH_CARR_FREQ");
    tb.expect_read(MSL_CH_CODE_FREQ(c), h.code_freq, "hand-off CH_CODE_FREQ");
  };
  {
    // Idle channel written and started
    const int c = 21;
    const uint32_t track = (2u << MSL_CH_TRACK_SPACING_SHIFT) | (4u << MSL_CH_TRACK_INT_LEN_SHIFT) |
                           (3u << MSL_CH_TRACK_PROFILE_SHIFT);
    tb.write(MSL_CH_CFG(c), MSL_CH_CFG_OPEN_LOOP_MASK | MSL_CH_CFG_CODE_SOURCE_MASK);
    tb.write(MSL_CH_CARR_PHASE(c), 0x12345678);
    tb.write(MSL_CH_TRACK(c), track);
    tb.write(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    Handoff h = random_handoff(c);
    int starts = tb.starts_taken;
    int gen = tb.gen_of(c);
    tb.handoff = h;
    tb.handoff_pending = true;
    wait_handoff_done(1);
    tb.check(tb.handoffs_taken == 1 && !tb.handoff_during_access, "hand-off taken between requests");
    tb.check(!tb.handoff_refused, "hand-off of an idle channel not refused");
    tb.check(tb.starts_taken == starts + 1, "hand-off sends one start");
    const StartSeen& s = tb.last_start;
    tb.check(s.chan == c && s.block == h.block && s.chip == h.chip && s.frac == h.frac &&
                 s.carr_phase == 0 && s.carr_freq == h.carr_freq && s.code_freq == h.code_freq,
             "hand-off start carries its values");
    uint32_t cfg = s.cfg;
    tb.check(((cfg >> 7) & 7) == 2 && ((cfg >> 2) & 31) == 4 && (cfg & 3) == 3,
             "hand-off start keeps CH_TRACK");
    tb.check(tb.gen_of(c) == ((gen + 1) & 3) && tb.handoff_done_cycle > tb.handoff_taken_cycle,
             "done reported after the scheduler took the start");
    handoff_window(h, true);
    tb.expect_read(MSL_CH_TRACK(c), track, "hand-off keeps CH_TRACK");
    uint64_t code = tb.settings(c) & ((1ull << kCodeCfgBits) - 1);
    tb.check(code == ((uint64_t(h.source) << 24) | (uint64_t(h.slot) << 20) | (h.seed1 << 10) | h.seed2),
             "hand-off code selection reaches the scheduler's settings read");
    tb.check(tb.open_loop_seen[c], "hand-off keeps CH_CFG.OPEN_LOOP in the loop engine");
    tb.expect_read(MSL_IRQ_STATUS, 0, "accepted hand-off raises no interrupt");
  }
  {
    // Busy channel left alone and refused
    const int c = 22;
    Handoff old = random_handoff(c);
    tb.write(MSL_CH_CFG(c), uint32_t(old.source) | (uint32_t(old.slot) << MSL_CH_CFG_CODE_SLOT_SHIFT));
    tb.write(MSL_CH_SEEDS(c), old.seed1 | (old.seed2 << MSL_CH_SEEDS_SEED2_SHIFT));
    tb.write(MSL_CH_START_BLOCK(c), old.block);
    tb.write(MSL_CH_CODE_CHIP(c), old.chip);
    tb.write(MSL_CH_CODE_FRAC(c), old.frac);
    tb.write(MSL_CH_CARR_PHASE(c), 0);
    tb.write(MSL_CH_CARR_FREQ(c), old.carr_freq);
    tb.write(MSL_CH_CODE_FREQ(c), old.code_freq);
    tb.set_state(c, MSL_CH_STATE_STOPPING);
    int starts = tb.starts_taken;
    int refusals = tb.decisions_refused;
    tb.handoff = random_handoff(c);
    tb.handoff_pending = true;
    wait_handoff_done(2);
    tb.check(tb.handoffs_taken == 2 && !tb.handoff_during_access, "second hand-off taken");
    tb.check(tb.handoff_refused, "hand-off of a busy channel refused");
    tb.check(tb.starts_taken == starts + 1 && tb.decisions_refused == refusals + 1,
             "refused hand-off goes through the scheduler");
    tb.check(tb.last_start.chan == c && tb.last_start.block == old.block, "refused start carries the old window");
    handoff_window(old, false);
    tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_REFUSED_MASK, "refused hand-off sets REFUSED");
    tb.write(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    tb.set_state(c, MSL_CH_STATE_IDLE);
  }
  {
    // A channel found stopping that goes idle before the decision is still refused
    const int c = 27;
    uint32_t old_block = uint32_t(rng());
    tb.write(MSL_CH_START_BLOCK(c), old_block);
    tb.set_state(c, MSL_CH_STATE_STOPPING);
    int gen = tb.gen_of(c);
    tb.handoff = random_handoff(c);
    tb.handoff_pending = true;
    tb.each_cycle = [&]() {
      if (getf(tb.dut_->loop_o, loop_fields::kStartValid, 1)) tb.set_state(c, MSL_CH_STATE_IDLE);
    };
    wait_handoff_done(3);
    tb.each_cycle = nullptr;
    tb.check(tb.handoff_refused, "hand-off refused when the channel was busy at the check");
    tb.check(tb.last_start.refuse && tb.last_start.block == old_block, "start marked refused with the old window");
    tb.check(tb.gen_of(c) == gen, "refused hand-off not started");
    tb.expect_read(MSL_CH_START_BLOCK(c), old_block, "window not written");
  }
  {
    // Hand-off raised during a unit read
    const int c = 23;
    size_t before = tb.unit_requests.size();
    tb.handoff = random_handoff(c);
    tb.each_cycle = [&]() {
      if (tb.unit_requests.size() > before && tb.handoffs_taken == 3) tb.handoff_pending = true;
    };
    tb.unit_error_percent = 0;
    uint32_t held = tb.unit_regs[MSL_DE_CTRL];
    tb.expect_read(MSL_DE_CTRL, held, "unit read with a hand-off waiting");
    tb.check(tb.handoffs_taken == 3, "hand-off not taken during a unit read");
    tb.each_cycle = nullptr;
    wait_handoff_done(4);
    tb.check(tb.handoffs_taken == 4 && !tb.handoff_during_access, "hand-off taken after the unit read");
    handoff_window(tb.handoff, false);
    tb.unit_error_percent = 20;

    // Hand-off raised during a host start
    const int host_chan = 24;
    const int later_chan = 25;
    tb.handoff = random_handoff(later_chan);
    tb.each_cycle = [&]() {
      if (getf(tb.dut_->loop_o, loop_fields::kStartValid, 1) && tb.handoffs_taken == 4) tb.handoff_pending = true;
    };
    tb.write(MSL_CH_START_BLOCK(host_chan), 0xABC);
    int starts = tb.starts_taken;
    tb.check(tb.write(MSL_CH_CMD(host_chan), MSL_CH_CMD_START) == MSL_RESP_OKAY, "host start");
    tb.check(tb.last_start.chan == host_chan && tb.handoffs_taken == 4,
             "hand-off waits for the host start");
    tb.each_cycle = nullptr;
    wait_handoff_done(5);
    tb.check(tb.starts_taken == starts + 2 && tb.last_start.chan == later_chan && !tb.handoff_refused &&
                 !tb.handoff_during_access,
             "hand-off started after the host start");
  }
  {
    // Read waiting together with a hand-off
    const int c = 26;
    tb.handoff = random_handoff(c);
    tb.handoff_pending = true;
    tb.expect_read(MSL_CH_START_BLOCK(c), tb.handoff.block, "read waiting behind a hand-off sees its write");
    tb.check(tb.handoffs_taken == 6 && !tb.handoff_during_access, "hand-off goes ahead of a waiting read");
    wait_handoff_done(6);
  }

  {
    // Accesses that reach sleeping memories wait for mem_awake_i, others go ahead
    int wake_cycles = 0;
    bool early = false;
    tb.each_cycle = [&]() {
      if (tb.dut_->mem_wake_req_o && ++wake_cycles == 20) tb.dut_->mem_awake_i = 1;
      bool start_valid = getf(tb.dut_->loop_o, loop_fields::kStartValid, 1);
      bool cm_req = getf(tb.dut_->cm_req_o, cm_fields::kReq, 1);
      if (!tb.dut_->mem_awake_i &&
          (tb.dut_->unit_req_valid_o || cm_req || start_valid || tb.dut_->stop_valid_o))
        early = true;
    };
    tb.dut_->mem_awake_i = 0;
    tb.check(tb.write(MSL_FE_STALL_LIMIT, 0x33) == MSL_RESP_OKAY && wake_cycles == 0,
             "global write needs no wake");
    tb.expect_read(MSL_CH_START_BLOCK(9), tb.read(MSL_CH_START_BLOCK(9)).data, "channel field read needs no wake");
    tb.check(wake_cycles == 0, "channel field access raises no wake request");
    tb.unit_regs[MSL_LOOP_IF] = 0x1234;
    tb.unit_regs[MSL_DE_CTRL] = 0x1;
    const uint32_t held[] = {MSL_LOOP_IF, MSL_ACQ_CTRL, MSL_DE_CTRL, MSL_CODE_MEM_LO(3), MSL_CH_CMD(9)};
    for (uint32_t addr : held) {
      tb.dut_->mem_awake_i = 0;
      wake_cycles = 0;
      early = false;
      if (addr == MSL_CH_CMD(9)) {
        tb.write(addr, MSL_CH_CMD_STOP);
      } else {
        tb.read(addr);
      }
      tb.check(wake_cycles >= 20 && !early, "access held until the memories are awake");
    }
    tb.each_cycle = nullptr;
    tb.dut_->mem_awake_i = 1;
  }
  {
    // Starts and hand-offs are refused while a rate switch is armed
    const int c = 30;
    tb.set_state(c, MSL_CH_STATE_IDLE);
    setf(tb.dut_->rs_i, rs_fields::kArmed, 1, 1);
    int refusals = tb.decisions_refused;
    tb.check(tb.write(MSL_CH_CMD(c), MSL_CH_CMD_START) == MSL_RESP_OKAY, "start while armed answered OKAY");
    for (int i = 0; i < 20; i++) tb.cycle();
    tb.check(tb.last_start.chan == c && tb.last_start.refuse && tb.decisions_refused == refusals + 1,
             "start while armed goes out refused");
    uint32_t block = tb.read(MSL_CH_START_BLOCK(c)).data;
    tb.handoff = random_handoff(c);
    tb.handoff_pending = true;
    wait_handoff_done(tb.handoff_dones + 1);
    tb.check(tb.handoff_refused, "hand-off while armed refused");
    tb.expect_read(MSL_CH_START_BLOCK(c), block, "refused hand-off leaves the window");
    setf(tb.dut_->rs_i, rs_fields::kArmed, 1, 0);
    tb.write(MSL_IRQ_STATUS, MSL_IRQ_MASK);
  }
  {
    // A completed switch loads FE_RATE_K and MEAS_PERIOD, and both new interrupt bits latch
    setf(tb.dut_->rs_i, rs_fields::kRateK, 32, 0x0431BDE8);
    setf(tb.dut_->rs_i, rs_fields::kPeriodInt, 32, 16000000);
    setf(tb.dut_->rs_i, rs_fields::kPeriodFrac, 16, 0x8000);
    setf(tb.dut_->rs_i, rs_fields::kCommit, 1, 1);
    setf(tb.dut_->rs_i, rs_fields::kIrq, 1, 1);
    tb.cycle();
    setf(tb.dut_->rs_i, rs_fields::kCommit, 1, 0);
    setf(tb.dut_->rs_i, rs_fields::kIrq, 1, 0);
    tb.expect_read(MSL_FE_RATE_K, 0x0431BDE8, "commit loads FE_RATE_K");
    tb.expect_read(MSL_MEAS_PERIOD_INT, 16000000, "commit loads MEAS_PERIOD_INT");
    tb.expect_read(MSL_MEAS_PERIOD_FRAC, 0x8000, "commit loads MEAS_PERIOD_FRAC");
    // meas_cfg_t packs enable, period_int, period_frac, period_held and the 64-bit first sample, MSB first
    tb.check(getf(tb.dut_->cfg_o, cfg_fields::kRateK, 32) == 0x0431BDE8u, "committed FE_RATE_K reaches the front end");
    tb.check(getf(tb.dut_->meas_cfg_o, 81, 32) == 16000000u, "committed period reaches the latch");
    tb.check(getf(tb.dut_->meas_cfg_o, 65, 16) == 0x8000u, "committed fraction reaches the latch");
    tb.check(getf(tb.dut_->meas_cfg_o, 64, 1) == 0, "no hold after the commit");
    tb.write(MSL_MEAS_PERIOD_INT, 0x2468ACE1u);
    tb.check(getf(tb.dut_->meas_cfg_o, 81, 32) == 0x2468ACE1u, "written MEAS_PERIOD_INT reaches the latch");
    tb.check(getf(tb.dut_->meas_cfg_o, 64, 1) == 1, "MEAS_PERIOD_INT write holds the pair");
    tb.write(MSL_MEAS_PERIOD_FRAC, 0x8000u);
    tb.check(getf(tb.dut_->meas_cfg_o, 64, 1) == 0, "MEAS_PERIOD_FRAC write ends the hold");
    tb.write(MSL_MEAS_PERIOD_INT, 16000000u);
    setf(tb.dut_->rs_i, rs_fields::kCommit, 1, 1);
    tb.cycle();
    setf(tb.dut_->rs_i, rs_fields::kCommit, 1, 0);
    tb.check(getf(tb.dut_->meas_cfg_o, 64, 1) == 0, "commit ends the hold");
    tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_RATE_SWITCH_MASK, "rate switch sets IRQ bit 11");
    tb.dut_->wake_irq_i = 1;
    tb.cycle();
    tb.dut_->wake_irq_i = 0;
    tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_RATE_SWITCH_MASK | MSL_IRQ_WAKE_MASK, "wake sets IRQ bit 12");
    tb.write(MSL_IRQ_STATUS, MSL_IRQ_MASK);
    tb.expect_read(MSL_IRQ_STATUS, 0, "both bits clear");
    // CH_TRACK with AT_EPOCH: pending until an acknowledgement reaches its epoch
    const int c = 21;
    const uint32_t at_epoch = 1u << 15;
    auto word = [](uint32_t spacing, uint32_t int_len, uint32_t profile) {
      return (spacing << MSL_CH_TRACK_SPACING_SHIFT) | (int_len << MSL_CH_TRACK_INT_LEN_SHIFT) |
             (profile << MSL_CH_TRACK_PROFILE_SHIFT);
    };
    auto packed = [](uint32_t w) {
      return uint64_t(((w & 7) << 7) | (((w >> 3) & 31) << 2) | ((w >> 8) & 3));
    };
    auto in_force = [&]() { return (tb.settings(c) >> kSetCfgLsb) & ((1u << kTrackBits) - 1); };
    auto pending = [&]() { return ((tb.settings(c) >> (kSetPendLsb + 26)) & 1) != 0; };
    auto pend_epoch = [&]() { return (tb.settings(c) >> (kSetPendLsb + 10)) & 0xFFFF; };
    auto pend_cfg = [&]() { return (tb.settings(c) >> kSetPendLsb) & ((1u << kTrackBits) - 1); };
    auto ack = [&](int chan, int gen, uint32_t epoch) {
      setf(tb.dut_->ack_i, kAckValid, 1, 1);
      setf(tb.dut_->ack_i, 0, kAckValid, (uint32_t(chan) << 18) | (uint32_t(gen & 3) << 16) | (epoch & 0xFFFF));
      tb.cycle();
      setf(tb.dut_->ack_i, kAckValid, 1, 0);
      tb.cycle();
    };
    const uint32_t a = word(1, 4, 2), b = word(3, 19, 1), d = word(6, 0, 3), e = word(2, 9, 0);
    tb.write(MSL_CH_TRACK(c), a);
    tb.check(in_force() == packed(a) && !pending(), "plain CH_TRACK write in force at once");
    tb.write(MSL_CH_TRACK(c), b | at_epoch | (0xFFF0u << 16));
    tb.check(in_force() == packed(a), "AT_EPOCH write leaves the setting in force");
    tb.check(pending() && pend_epoch() == 0xFFF0 && pend_cfg() == packed(b),
             "AT_EPOCH write held as pending with its epoch");
    tb.expect_read(MSL_CH_TRACK(c), b, "CH_TRACK reads the latest setting written");
    const int gen = tb.gen_of(c);
    ack(c, gen, 0xFFEF);
    ack(c, gen + 1, 0xFFF0);
    ack(c + 1, gen, 0xFFF0);
    ack(c, gen, 0x7FF0);
    tb.check(pending() && in_force() == packed(a),
             "earlier epoch, other generation or channel, or half a cycle on, commits nothing");
    ack(c, gen, 0x0003);
    tb.check(!pending() && in_force() == packed(b), "acknowledgement past the epoch commits");
    tb.write(MSL_CH_TRACK(c), d | at_epoch | (0x0010u << 16));
    tb.write(MSL_CH_TRACK(c), e);
    tb.check(!pending() && in_force() == packed(e), "plain write replaces a pending setting");
    tb.write(MSL_CH_TRACK(c), d | at_epoch | (0x0020u << 16));
    tb.write(MSL_CH_TRACK(c), a | at_epoch | (0x0030u << 16));
    ack(c, gen, 0x0020);
    tb.check(pending() && pend_epoch() == 0x0030 && in_force() == packed(e),
             "AT_EPOCH write replaces a pending setting");
    setf(tb.dut_->sched_i, sched_fields::kStatus + kStatusBits * c + 5, 2, (gen + 1) & 3);
    tb.cycle();
    tb.cycle();
    tb.check(!pending() && in_force() == packed(a), "start puts the latest setting in force");
  }

  // Read latency: five cycles, and six for a window read behind a scheduler read
  for (auto [cycles, count] : tb.register_latency) {
    std::printf("register reads answered after %d cycles: %d\n", cycles, count);
    tb.check(cycles == 5, "register read answered five cycles after its address");
  }
  for (auto [cycles, count] : tb.window_latency) {
    std::printf("window reads answered after %d cycles: %d\n", cycles, count);
    tb.check(cycles == 5 || cycles == 6, "window read answered five or six cycles after its address");
  }
  tb.check(tb.window_latency.count(5) && tb.window_latency.count(6), "both window read latencies seen");

  // Window accesses must have met scheduler reads of the RAM port throughout
  tb.check(tb.sched_read_count * 5 > tb.cycle_count(), "too few scheduler settings reads");

  // The channel windows must have run with their clock stopped for a good part of the run
  tb.check(tb.chan_gated_cycles * 10 > tb.cycle_count(), "channel windows gated on too few cycles");
  std::printf("channel windows gated on %llu of %llu cycles\n", (unsigned long long)tb.chan_gated_cycles,
              (unsigned long long)tb.cycle_count());
  std::printf("%d passed, %d failed\n", tb.passed, tb.failed);
  return tb.failed ? 1 : 0;
}
