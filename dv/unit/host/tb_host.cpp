// Register access testbench of msl_host
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>

#include "Vmsl_host.h"
#include "msl_regs.h"
#include "tb_bits.h"
#include "verilated.h"

namespace {

// Bit positions of the packed payloads
constexpr int kStatusBits = 9;
constexpr int kCodeCfgBits = 25;
constexpr int kTrackBits = 10;

struct Access {
  uint32_t data;
  int resp;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) { dut_ = new Vmsl_host; }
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
    dut_->s_axil_awvalid_i = 1;
    dut_->s_axil_wvalid_i = 1;
    dut_->s_axil_arvalid_i = 1;
    dut_->eval();
    for (int i = 0; i < 3; i++) tick();
    check(!dut_->s_axil_awready_o && !dut_->s_axil_arready_o, "no ready in reset");
    dut_->rst_ni = 1;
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
    setf(dut_->chan_status_i, kStatusBits * chan + 7, 2, state);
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
      cycle();
    }
    dut_->s_axil_awvalid_i = 0;
    dut_->s_axil_wvalid_i = 0;
    dut_->s_axil_bready_i = 1;
    int resp = -1;
    for (int i = 0; i < 400 && resp < 0; i++) {
      if (dut_->s_axil_bvalid_o) resp = dut_->s_axil_bresp_o;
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
      cycle();
    }
    dut_->s_axil_arvalid_i = 0;
    dut_->s_axil_rready_i = 1;
    Access result{0, -1};
    for (int i = 0; i < 400 && result.resp < 0; i++) {
      if (dut_->s_axil_rvalid_o) result = Access{dut_->s_axil_rdata_o, dut_->s_axil_rresp_o};
      cycle();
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

  void cycle() {
    // code memory responder
    dut_->cm_ack_i = 0;
    if (dut_->cm_req_o) {
      if (++cm_wait_ > cm_ack_delay) {
        dut_->cm_ack_i = 1;
        uint32_t w = dut_->cm_addr_o;
        if (dut_->cm_we_o) {
          cm_word[w] = dut_->cm_wdata_o;
        } else {
          dut_->cm_rdata_i = cm_word[w];
        }
        cm_wait_ = 0;
      }
    }
    // start acceptance, then the scheduler's decision a few cycles later
    dut_->start_ready_i = 0;
    dut_->start_done_i = 0;
    if (start_done_delay_ > 0 && --start_done_delay_ == 0) dut_->start_done_i = 1;
    if (dut_->start_valid_o) {
      starts_seen_cycles++;
      if (++start_wait_ > start_ready_delay) {
        dut_->start_ready_i = 1;
        start_word_lo = getf(dut_->start_o, 0, 64);
        start_word_mid = getf(dut_->start_o, 64, 64);
        start_word_hi = getf(dut_->start_o, 128, 58);
        starts_taken++;
        start_wait_ = 0;
        start_done_delay_ = 5;
      }
    }
    if (dut_->stop_valid_o) {
      stops++;
      stop_chan = dut_->stop_chan_o;
    }
    if (dut_->ol_valid_o) {
      ols++;
      ol_epoch = getf(dut_->ol_o, 0, 16);
      ol_carr = getf(dut_->ol_o, 16, 32);
      ol_code = getf(dut_->ol_o, 48, 32);
      ol_chan = getf(dut_->ol_o, 80, 6);
    }
    if (dut_->s_axil_bvalid_o && (dut_->start_valid_o || start_done_delay_ > 0))
      check(false, "write response waits for the start decision");
    if (each_cycle) each_cycle();
    dut_->eval();
    tick();
  }

  // Observed strobes
  int starts_taken = 0;
  int starts_seen_cycles = 0;
  uint64_t start_word_lo = 0, start_word_mid = 0, start_word_hi = 0;
  int stops = 0;
  int stop_chan = -1;
  int ols = 0;
  uint64_t ol_epoch = 0, ol_carr = 0, ol_code = 0, ol_chan = 0;

  uint64_t cycle_count() { return cycle_; }

 private:
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int cm_wait_ = 0;
  int start_wait_ = 0;
  int start_done_delay_ = 0;

  void tick() {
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
      {MSL_CODE_LFSR, MSL_CODE_LFSR_MASK},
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
  tb.write(MSL_FE_CFG, MSL_FE_CFG_FE_ENABLE_MASK | 2);
  tb.check(tb.dut_->fe_enable_o == 1, "FE_ENABLE drives fe_enable_o");
  tb.write(MSL_FE_RATE_K, 0x12345678);
  tb.check(tb.dut_->rate_k_o == 0x12345678, "FE_RATE_K drives rate_k_o");
  tb.write(MSL_CH_TRACK(17), (3u << MSL_CH_TRACK_SPACING_SHIFT) |
                                 (9u << MSL_CH_TRACK_INT_LEN_SHIFT) |
                                 (2u << MSL_CH_TRACK_PROFILE_SHIFT));
  {
    uint64_t t = getf(tb.dut_->track_cfg_o, kTrackBits * 17, kTrackBits);
    tb.check(((t >> 7) & 7) == 3 && ((t >> 2) & 31) == 9 && (t & 3) == 2,
             "CH_TRACK fields reach track_cfg_o");
  }

  // SLVERR cases
  const uint32_t unmapped[] = {0x0008, 0x004C, 0x0200, 0x02FC, 0x0400, 0x0500, 0x0600,
                               0x0160, 0x011C, 0x103C, 0x0802, 0x3000, 0x01D0};
  for (uint32_t addr : unmapped) {
    tb.check(tb.write(addr, 1) == MSL_RESP_SLVERR, "unmapped write answered SLVERR");
    Access a = tb.read(addr);
    tb.check(a.resp == MSL_RESP_SLVERR && a.data == 0, "unmapped read answered SLVERR with 0");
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
    // loop_start_t from bit 0: cfg, code_freq, carr_freq, carr_phase, frac, chip, block, chan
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
    tb.check(((upper >> (180 - 128)) & 0x3F) == chan, "start channel");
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
  tb.dut_->ring_full_i = 1;
  tb.cycle();
  tb.dut_->ring_full_i = 0;
  tb.cycle();
  tb.cycle();
  tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_RING_FULL_MASK, "event sets IRQ_STATUS");
  tb.check(tb.dut_->irq_o == 1, "irq_o follows status and enable");
  // the event stays up to the apply cycle, which is the last one before bvalid
  tb.each_cycle = [&]() { tb.dut_->ring_full_i = !tb.dut_->s_axil_bvalid_o; };
  tb.write(MSL_IRQ_STATUS, MSL_IRQ_RING_FULL_MASK);
  tb.each_cycle = nullptr;
  tb.dut_->ring_full_i = 0;
  tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_RING_FULL_MASK, "event with its clear keeps the bit");
  tb.write(MSL_IRQ_STATUS, MSL_IRQ_RING_FULL_MASK);
  tb.expect_read(MSL_IRQ_STATUS, 0, "W1C clears the bit");
  tb.cycle();
  tb.cycle();
  tb.check(tb.dut_->irq_o == 0, "irq_o drops after the clear");
  tb.dut_->refused_i = 1;
  tb.cycle();
  tb.dut_->refused_i = 0;
  tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_REFUSED_MASK, "refused start sets REFUSED");
  tb.check(tb.dut_->irq_o == 0, "disabled source keeps irq_o low");
  tb.write(MSL_IRQ_STATUS, MSL_IRQ_MASK);

  // Stopped channels
  setf(tb.dut_->chan_stopped_i, 40, 1, 1);
  tb.cycle();
  setf(tb.dut_->chan_stopped_i, 40, 1, 0);
  tb.expect_read(MSL_CH_STOPPED_HI, 1u << 8, "CH_STOPPED set by a stop");
  tb.expect_read(MSL_IRQ_STATUS, MSL_IRQ_CHAN_STOP_MASK, "stop sets CHAN_STOP");
  tb.write(MSL_CH_STOPPED_HI, 1u << 8);
  tb.expect_read(MSL_CH_STOPPED_HI, 0, "CH_STOPPED W1C");

  // Acknowledged epoch
  setf(tb.dut_->chan_status_i, kStatusBits * 9 + 5, 2, 2);
  tb.dut_->ack_valid_i = 1;
  tb.dut_->ack_i = (9u << 18) | (2u << 16) | 0x1234;
  tb.cycle();
  tb.dut_->ack_i = (9u << 18) | (1u << 16) | 0x5678;
  tb.cycle();
  tb.dut_->ack_valid_i = 0;
  tb.expect_read(MSL_CH_EPOCH(9), 0x1234, "CH_EPOCH keeps the current generation's ack");

  // Ring side effects
  tb.dut_->eval();
  tb.write(MSL_RING_CFG(1), MSL_RING_CFG_ENABLE_MASK | (5u << MSL_RING_CFG_SIZE_LOG2_SHIFT));
  tb.expect_read(MSL_RING_CFG(1), MSL_RING_CFG_ENABLE_MASK | (5u << MSL_RING_CFG_SIZE_LOG2_SHIFT),
                 "RING_CFG read back");
  setf(tb.dut_->ring_write_index_i, 32, 32, 77);
  setf(tb.dut_->ring_halted_i, 1, 1, 1);
  setf(tb.dut_->ring_resp_i, 2, 2, 2);
  tb.expect_read(MSL_RING_WRITE_INDEX(1), 77, "RING_WRITE_INDEX from the writer");
  tb.expect_read(MSL_RING_STATUS(1), 0x5, "RING_STATUS from the writer");
  {
    int restarts = 0;
    tb.each_cycle = [&]() { restarts += getf(tb.dut_->ring_restart_o, 1, 1); };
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

  std::printf("%d passed, %d failed\n", tb.passed, tb.failed);
  return tb.failed ? 1 : 0;
}
