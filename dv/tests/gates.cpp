// Gated units: register access, events and a stalled sample clock with every gate closed
#include <algorithm>
#include <array>
#include <functional>
#include <string>
#include <vector>

#include "acq.h"
#include "gates.h"
#include "track.h"

namespace {

using tests::kEveryGate;
using tests::gate_bit;
using tb::hex;

constexpr uint32_t kSlverr = MSL_RESP_SLVERR;
constexpr uint32_t kNoReset = 0xDEADD0D0u;  // no reset value in the specification

enum class Access { kRo, kRw, kW1c, kWo };

struct Register {
  uint32_t address;
  std::string name;
  Access access;
  uint32_t reset;
  std::vector<std::pair<uint32_t, uint32_t>> writes;  // value written, value read back
  bool moving = false;                                // counts on its own, value not compared
};

struct Block {
  std::string name;
  uint32_t gate_units;  // gates its accesses open, for the closure check before the block
  std::vector<Register> registers;
};

Register rw(uint32_t address, const std::string& name, uint32_t reset, uint32_t mask,
            std::vector<uint32_t> patterns = {0xFFFFFFFFu, 0xA5A5A5A5u, 0x5A5A5A5Au}) {
  Register entry{address, name, Access::kRw, reset, {}};
  for (uint32_t pattern : patterns) entry.writes.push_back({pattern, pattern & mask});
  if (reset != kNoReset) entry.writes.push_back({reset, reset});
  return entry;
}

// CODE_LFSR stores its STAGES fields clamped, as the model reads them back
Register code_lfsr_register() {
  Register entry{MSL_CODE_LFSR, "CODE_LFSR", Access::kRw, MSL_CODE_LFSR_RESET, {}};
  for (uint32_t pattern : {0xFFFFFFFFu, 0xA5A5A5A5u, 0x5A5A5A5Au, 0x00000000u})
    entry.writes.push_back({pattern, msl::model::code_lfsr_stored(pattern)});
  entry.writes.push_back({MSL_CODE_LFSR_RESET, MSL_CODE_LFSR_RESET});
  return entry;
}


Register ro(uint32_t address, const std::string& name, uint32_t reset, bool moving = false) {
  Register entry{address, name, Access::kRo, reset, {}};
  entry.moving = moving;
  return entry;
}

Register w1c(uint32_t address, const std::string& name) { return Register{address, name, Access::kW1c, 0, {}}; }

std::vector<Block> register_blocks() {
  std::vector<Block> blocks;

  // Global registers in the host
  Block global{"global", 0, {}};
  global.registers = {
      ro(MSL_ID, "ID", MSL_ID_RESET),
      ro(MSL_VERSION, "VERSION", MSL_VERSION_RESET),
      rw(MSL_FE_CFG, "FE_CFG", 0, MSL_FE_CFG_MASK, {0xFFFFFFFFu, 0x2Au}),
      rw(MSL_FE_BLANK, "FE_BLANK", 0, MSL_FE_BLANK_MASK),
      rw(MSL_FE_RATE_K, "FE_RATE_K", MSL_FE_RATE_K_RESET, 0xFFFFFFFFu),
      rw(MSL_FE_STALL_LIMIT, "FE_STALL_LIMIT", 0, 0xFFFFFFFFu),
      w1c(MSL_FE_STATUS, "FE_STATUS"),
      ro(MSL_FE_LOST, "FE_LOST", 0),
      ro(MSL_SAMPLE_INDEX_LO, "SAMPLE_INDEX_LO", 0),
      ro(MSL_SAMPLE_INDEX_HI, "SAMPLE_INDEX_HI", 0),
      rw(MSL_AGC_WINDOW, "AGC_WINDOW", 0, MSL_AGC_WINDOW_MASK),
      ro(MSL_AGC_SEQ, "AGC_SEQ", 0),
      ro(MSL_AGC_I_MAG, "AGC_I_MAG", 0),
      ro(MSL_AGC_Q_MAG, "AGC_Q_MAG", 0),
      ro(MSL_AGC_I_NEG, "AGC_I_NEG", 0),
      ro(MSL_AGC_Q_NEG, "AGC_Q_NEG", 0),
      ro(MSL_AGC_BLANKED, "AGC_BLANKED", 0),
      code_lfsr_register(),
      rw(MSL_CODE_LENGTH, "CODE_LENGTH", MSL_CODE_LENGTH_RESET, MSL_CODE_LENGTH_MASK, {0xFFFFFFFFu, 0x155u, 0x2AAu}),
      rw(MSL_MEAS_PERIOD_INT, "MEAS_PERIOD_INT", MSL_MEAS_PERIOD_INT_RESET, 0xFFFFFFFFu),
      rw(MSL_MEAS_PERIOD_FRAC, "MEAS_PERIOD_FRAC", 0, MSL_MEAS_PERIOD_FRAC_MASK),
      rw(MSL_MEAS_FIRST_LO, "MEAS_FIRST_LO", 0, 0xFFFFFFFFu),
      rw(MSL_MEAS_FIRST_HI, "MEAS_FIRST_HI", 0, 0xFFFFFFFFu),
      rw(MSL_MEAS_CTRL, "MEAS_CTRL", 0, MSL_MEAS_CTRL_ENABLE_MASK, {0xFFFFFFFFu}),
      ro(MSL_MEAS_STATUS, "MEAS_STATUS", 0),
      ro(MSL_MEAS_NEXT_LO, "MEAS_NEXT_LO", 0),
      ro(MSL_MEAS_NEXT_HI, "MEAS_NEXT_HI", 0),
  };
  for (unsigned ring = 0; ring < MSL_NUM_RINGS; ring++) {
    std::string suffix = "(" + std::to_string(ring) + ")";
    global.registers.push_back(rw(MSL_RING_BASE_LO(ring), "RING_BASE_LO" + suffix, 0, MSL_RING_BASE_LO_MASK));
    global.registers.push_back(rw(MSL_RING_BASE_HI(ring), "RING_BASE_HI" + suffix, 0, MSL_RING_BASE_HI_MASK));
    global.registers.push_back(rw(MSL_RING_CFG(ring), "RING_CFG" + suffix, 0, 0xFFFFFFFFu, {0x0800u, 0x1001u, 0x0C00u}));
    global.registers.push_back(ro(MSL_RING_WRITE_INDEX(ring), "RING_WRITE_INDEX" + suffix, 0));
    global.registers.push_back(rw(MSL_RING_READ_INDEX(ring), "RING_READ_INDEX" + suffix, 0, 0xFFFFFFFFu, {0x12345u, 7u}));
    global.registers.push_back(w1c(MSL_RING_DROPS(ring), "RING_DROPS" + suffix));
    global.registers.push_back(w1c(MSL_RING_STATUS(ring), "RING_STATUS" + suffix));
  }
  global.registers.push_back(w1c(MSL_IRQ_STATUS, "IRQ_STATUS"));
  global.registers.push_back(rw(MSL_IRQ_ENABLE, "IRQ_ENABLE", 0, MSL_IRQ_MASK));
  global.registers.push_back(ro(MSL_CYCLES_LO, "CYCLES_LO", 0, true));
  global.registers.push_back(ro(MSL_CYCLES_HI, "CYCLES_HI", 0, true));
  global.registers.push_back(ro(MSL_LANE_CYCLES_LO, "LANE_CYCLES_LO", 0, true));
  global.registers.push_back(ro(MSL_LANE_CYCLES_HI, "LANE_CYCLES_HI", 0, true));
  global.registers.push_back(ro(MSL_CH_ACTIVE_LO, "CH_ACTIVE_LO", 0));
  global.registers.push_back(ro(MSL_CH_ACTIVE_HI, "CH_ACTIVE_HI", 0));
  global.registers.push_back(w1c(MSL_CH_STOPPED_LO, "CH_STOPPED_LO"));
  global.registers.push_back(w1c(MSL_CH_STOPPED_HI, "CH_STOPPED_HI"));
  global.registers.push_back(w1c(MSL_UNIT_TIMEOUT, "UNIT_TIMEOUT"));
  blocks.push_back(global);

  // Power control; FORCE_CLOCKS stays clear
  Block power{"power", 0, {}};
  power.registers = {
      rw(MSL_PWR_CTRL, "PWR_CTRL", 0, MSL_PWR_CTRL_DUTY_ENABLE_MASK, {MSL_PWR_CTRL_DUTY_ENABLE_MASK, MSL_PWR_CTRL_STATS_CLEAR_MASK}),
      rw(MSL_PWR_ON_BLOCKS, "PWR_ON_BLOCKS", MSL_PWR_ON_BLOCKS_RESET, 0x1FFFFFu, {0x5A5A5u, 1u << 20, 1u}),
      rw(MSL_PWR_OFF_BLOCKS, "PWR_OFF_BLOCKS", MSL_PWR_OFF_BLOCKS_RESET, 0x1FFFFFu, {0xA5A5Au, 1u << 20}),
      ro(MSL_PWR_STATUS, "PWR_STATUS", 0),
      rw(MSL_PWR_WAKE_BLOCKS, "PWR_WAKE_BLOCKS", MSL_PWR_WAKE_BLOCKS_RESET, MSL_PWR_WAKE_BLOCKS_MASK, {255u, 1u, 0x5Au}),
      rw(MSL_PWR_LATCH_GUARD, "PWR_LATCH_GUARD", 67584u, 0xFFFFFFFFu, {0x0001ABCDu, 18432u}),
      ro(MSL_PWR_OFF_BLOCK, "PWR_OFF_BLOCK", 0),
      ro(MSL_PWR_WAKE_BLOCK, "PWR_WAKE_BLOCK", 0),
      ro(MSL_PWR_ON_COUNT, "PWR_ON_COUNT", 0),
      ro(MSL_PWR_OFF_COUNT, "PWR_OFF_COUNT", 0),
  };
  for (unsigned unit = 0; unit < MSL_NUM_PWR_COUNTS; unit++) {
    power.registers.push_back(ro(MSL_PWR_COUNT_LO(unit), "PWR_COUNT_LO(" + std::to_string(unit) + ")", 0, true));
    power.registers.push_back(ro(MSL_PWR_COUNT_HI(unit), "PWR_COUNT_HI(" + std::to_string(unit) + ")", 0, true));
  }
  blocks.push_back(power);

  // Rate switch; ARM is never written here
  Block rate{"rate switch", 0, {}};
  rate.registers = {
      rw(MSL_RS_CTRL, "RS_CTRL", 0, 0, {MSL_RS_CTRL_DONE_MASK | MSL_RS_CTRL_CANCELLED_MASK}),
      rw(MSL_RS_RATE_K, "RS_RATE_K", 0, 0xFFFFFFFFu),
      rw(MSL_RS_RATIO, "RS_RATIO", 0, 0xFFFFFFFFu),
      rw(MSL_RS_PERIOD_INT, "RS_PERIOD_INT", 0, 0xFFFFFFFFu),
      rw(MSL_RS_PERIOD_FRAC, "RS_PERIOD_FRAC", 0, MSL_RS_PERIOD_FRAC_MASK),
      rw(MSL_RS_CORE_RATIO, "RS_CORE_RATIO", 0, 0xFFFFFFFFu),
      ro(MSL_RS_BLOCK, "RS_BLOCK", 0),
      ro(MSL_RS_DEAD, "RS_DEAD", 0),
      rw(MSL_RS_INC_SCALE, "RS_INC_SCALE", 0, 0xFFFFFFFFu),
      ro(MSL_RS_CYCLES, "RS_CYCLES", 0),
  };
  blocks.push_back(rate);

  // Acquisition; START and ABORT are never written here
  Block acq{"acquisition", gate_bit(MSL_PWR_COUNT_ACQ), {}};
  acq.registers = {
      rw(MSL_ACQ_CTRL, "ACQ_CTRL", 0, MSL_ACQ_CTRL_HANDOFF_MASK, {MSL_ACQ_CTRL_HANDOFF_MASK | 0xFFFFFF00u}),
      rw(MSL_ACQ_CODE, "ACQ_CODE", 0, 0x01FFFFFFu),
      rw(MSL_ACQ_CENTER_FREQ, "ACQ_CENTER_FREQ", 0, 0xFFFFFFFFu),
      rw(MSL_ACQ_BIN_STEP, "ACQ_BIN_STEP", MSL_ACQ_BIN_STEP_RESET, 0xFFFFFFFFu),
      rw(MSL_ACQ_SEARCH, "ACQ_SEARCH", MSL_ACQ_SEARCH_RESET, 0x001F1F7Fu, {0x00020A10u, 0xFFFFFFFFu}),
      rw(MSL_ACQ_SNAPSHOT_LO, "ACQ_SNAPSHOT_LO", 0, 0xFFFFFFF0u),
      rw(MSL_ACQ_SNAPSHOT_HI, "ACQ_SNAPSHOT_HI", 0, 0xFFFFFFFFu, {0x5Au, 0x3u}),
      rw(MSL_ACQ_THRESHOLD, "ACQ_THRESHOLD", MSL_ACQ_THRESHOLD_RESET, MSL_ACQ_THRESHOLD_MASK),
      rw(MSL_ACQ_HANDOFF_CHAN, "ACQ_HANDOFF_CHAN", 0, MSL_ACQ_HANDOFF_CHAN_MASK),
      rw(MSL_ACQ_CODE_FREQ, "ACQ_CODE_FREQ", MSL_ACQ_CODE_FREQ_RESET, 0xFFFFFFFFu),
      rw(MSL_ACQ_REQUANT, "ACQ_REQUANT", MSL_ACQ_REQUANT_RESET, MSL_ACQ_REQUANT_MASK),
      ro(MSL_ACQ_HANDOFF_BLOCK, "ACQ_HANDOFF_BLOCK", 0),
      ro(MSL_ACQ_PEAK_LO, "ACQ_PEAK_LO", 0),
      ro(MSL_ACQ_PEAK_HI, "ACQ_PEAK_HI", 0),
      ro(MSL_ACQ_PEAK_PHASE, "ACQ_PEAK_PHASE", 0),
      ro(MSL_ACQ_PEAK_BIN, "ACQ_PEAK_BIN", 0),
      ro(MSL_ACQ_SECOND_LO, "ACQ_SECOND_LO", 0),
      ro(MSL_ACQ_SECOND_HI, "ACQ_SECOND_HI", 0),
      ro(MSL_ACQ_STATUS, "ACQ_STATUS", 0),
      ro(MSL_ACQ_CYCLES, "ACQ_CYCLES", 0),
      ro(MSL_ACQ_START_LO, "ACQ_START_LO", 0),
      ro(MSL_ACQ_START_HI, "ACQ_START_HI", 0),
  };
  blocks.push_back(acq);

  // Loop engine, four profiles and the shared registers
  Block loop{"loop", gate_bit(MSL_PWR_COUNT_LOOP), {}};
  for (unsigned p = 0; p < 4; p++) {
    std::string suffix = "(" + std::to_string(p) + ")";
    loop.registers.push_back(rw(MSL_LOOP_DLL_GAIN(p), "LOOP_DLL_GAIN" + suffix, MSL_LOOP_DLL_GAIN_RESET, MSL_LOOP_GAIN_MASK));
    loop.registers.push_back(rw(MSL_LOOP_PLL_K1(p), "LOOP_PLL_K1" + suffix, MSL_LOOP_PLL_K1_RESET, MSL_LOOP_GAIN_MASK));
    loop.registers.push_back(rw(MSL_LOOP_PLL_K2(p), "LOOP_PLL_K2" + suffix, MSL_LOOP_PLL_K2_RESET, MSL_LOOP_GAIN_MASK));
    loop.registers.push_back(rw(MSL_LOOP_FLL_GAIN(p), "LOOP_FLL_GAIN" + suffix, MSL_LOOP_FLL_GAIN_RESET,
                                MSL_LOOP_GAIN_MASK | MSL_LOOP_FLL_ASSIST_MASK));
    loop.registers.push_back(rw(MSL_LOOP_HANDOFF_MS(p), "LOOP_HANDOFF_MS" + suffix, MSL_LOOP_HANDOFF_MS_RESET, 0xFFFFFFFFu));
    loop.registers.push_back(rw(MSL_LOOP_LOCK(p), "LOOP_LOCK" + suffix, MSL_LOOP_LOCK_RESET,
                                MSL_LOOP_LOCK_PLL_THRESHOLD_MASK | MSL_LOOP_LOCK_FLL_THRESHOLD_MASK | MSL_LOOP_LOCK_COUNT_MASK));
    loop.registers.push_back(rw(MSL_LOOP_CN0(p), "LOOP_CN0" + suffix, MSL_LOOP_CN0_RESET, MSL_LOOP_CN0_SHIFT_MASK));
  }
  loop.registers.push_back(rw(MSL_LOOP_IF, "LOOP_IF", MSL_LOOP_IF_RESET, 0xFFFFFFFFu));
  loop.registers.push_back(rw(MSL_LOOP_CODE_FREQ, "LOOP_CODE_FREQ", MSL_LOOP_CODE_FREQ_RESET, 0xFFFFFFFFu));
  loop.registers.push_back(w1c(MSL_LOOP_LOL_LO, "LOOP_LOL_LO"));
  loop.registers.push_back(w1c(MSL_LOOP_LOL_HI, "LOOP_LOL_HI"));
  blocks.push_back(loop);

  // Data extraction; the bit-sync settings change only while ENABLE is clear
  Block data{"data extraction", gate_bit(MSL_PWR_COUNT_DATA), {}};
  data.registers = {
      rw(MSL_DE_BIT_SYNC, "DE_BIT_SYNC", MSL_DE_BIT_SYNC_RESET, 0x0000FFFFu),
      rw(MSL_DE_CTRL, "DE_CTRL", MSL_DE_CTRL_RESET, MSL_DE_CTRL_ENABLE_MASK | MSL_DE_CTRL_MON_CHAN_MASK),
      ro(MSL_DE_MON, "DE_MON", 0),
      ro(MSL_DE_NAV_COUNT, "DE_NAV_COUNT", 0),
  };
  blocks.push_back(data);

  // Channel windows of every channel; the specification gives reset values only for status and data
  Block windows{"channel windows", gate_bit(MSL_PWR_COUNT_HOST_CHAN) | gate_bit(MSL_PWR_COUNT_SCHED), {}};
  for (unsigned channel = 0; channel < MSL_NUM_CHANNELS; channel++) {
    std::string suffix = "(" + std::to_string(channel) + ")";
    uint32_t salt = 0x01010101u * channel;
    Register command{MSL_CH_CMD(channel), "CH_CMD" + suffix, Access::kWo, 0, {{0u, 0u}, {3u, 0u}}};
    windows.registers.push_back(command);
    windows.registers.push_back(ro(MSL_CH_STATUS(channel), "CH_STATUS" + suffix, 0));
    windows.registers.push_back(rw(MSL_CH_CFG(channel), "CH_CFG" + suffix, kNoReset, MSL_CH_CFG_MASK, {0xFFFFFFFFu, salt, 0}));
    windows.registers.push_back(rw(MSL_CH_TRACK(channel), "CH_TRACK" + suffix, kNoReset, MSL_CH_TRACK_MASK,
                                   {0xFFFFFFFFu, 0x2AAu ^ salt, 0}));
    windows.registers.push_back(rw(MSL_CH_SEEDS(channel), "CH_SEEDS" + suffix, kNoReset, MSL_CH_SEEDS_MASK, {0xFFFFFFFFu, 0xA5A5A5A5u ^ salt}));
    windows.registers.push_back(rw(MSL_CH_START_BLOCK(channel), "CH_START_BLOCK" + suffix, kNoReset, 0xFFFFFFFFu, {0xA5A5A5A5u ^ salt}));
    windows.registers.push_back(rw(MSL_CH_CODE_CHIP(channel), "CH_CODE_CHIP" + suffix, kNoReset, MSL_CH_CODE_CHIP_MASK, {0xFFFFFFFFu, salt}));
    windows.registers.push_back(rw(MSL_CH_CODE_FRAC(channel), "CH_CODE_FRAC" + suffix, kNoReset, 0xFFFFFFFFu, {0x5A5A5A5Au ^ salt}));
    windows.registers.push_back(rw(MSL_CH_CARR_PHASE(channel), "CH_CARR_PHASE" + suffix, kNoReset, 0xFFFFFFFFu, {0xC3C3C3C3u ^ salt}));
    windows.registers.push_back(rw(MSL_CH_CARR_FREQ(channel), "CH_CARR_FREQ" + suffix, kNoReset, 0xFFFFFFFFu, {0x3C3C3C3Cu ^ salt}));
    windows.registers.push_back(rw(MSL_CH_CODE_FREQ(channel), "CH_CODE_FREQ" + suffix, kNoReset, 0xFFFFFFFFu, {0x96969696u ^ salt}));
    windows.registers.push_back(rw(MSL_CH_OL_CODE_INC(channel), "CH_OL_CODE_INC" + suffix, kNoReset, 0xFFFFFFFFu, {0x69696969u ^ salt}));
    windows.registers.push_back(rw(MSL_CH_OL_CARR_INC(channel), "CH_OL_CARR_INC" + suffix, kNoReset, 0xFFFFFFFFu, {0x0F0F0F0Fu ^ salt}));
    windows.registers.push_back(rw(MSL_CH_OL_EPOCH(channel), "CH_OL_EPOCH" + suffix, kNoReset, MSL_CH_OL_EPOCH_MASK, {0xFFFFFFFFu, salt}));
    windows.registers.push_back(ro(MSL_CH_EPOCH(channel), "CH_EPOCH" + suffix, kNoReset));
    windows.registers.push_back(ro(MSL_CH_DATA(channel), "CH_DATA" + suffix, 0));
  }
  blocks.push_back(windows);

  return blocks;
}

// Idle time before an access, so that some accesses meet a gate that has just closed and others one still open
void random_gap(tb::Env& env) { env.tb.run_core_cycles(env.tb.rng().below(48)); }

// Reset value, SLVERR for a write to a read-only register, written values read back
int sweep_register(tb::Env& env, const Register& entry, bool check_reset, const std::string& where) {
  tb::Tb& tb = env.tb;
  int accesses = 0;
  std::string name = where + ": " + entry.name;
  auto read = [&](uint32_t* response) {
    random_gap(env);
    accesses++;
    return env.axil.read32(entry.address, response);
  };
  auto write = [&](uint32_t value) {
    random_gap(env);
    accesses++;
    return env.axil.write32(entry.address, value);
  };

  uint32_t response = 0;
  uint32_t value = read(&response);
  tb.check(response == MSL_RESP_OKAY, name + " read answered " + std::to_string(response));
  bool known = entry.reset != kNoReset && !entry.moving;
  uint32_t expected_reset = entry.access == Access::kWo ? 0 : entry.reset;
  if (check_reset && known)
    tb.check(value == expected_reset, name + " reads " + hex(value) + ", reset value " + hex(expected_reset));

  switch (entry.access) {
    case Access::kRo: {
      uint32_t before = value;
      response = write(0x5A5A5A5Au);
      tb.check(response == kSlverr, name + " write answered " + std::to_string(response) + ", read only");
      value = read(&response);
      if (!entry.moving)
        tb.check(response == MSL_RESP_OKAY && value == before, name + " changed to " + hex(value) + " by a refused write");
      break;
    }
    case Access::kW1c: {
      response = write(0xFFFFFFFFu);
      tb.check(response == MSL_RESP_OKAY, name + " W1C write answered " + std::to_string(response));
      value = read(&response);
      tb.check(response == MSL_RESP_OKAY && value == 0, name + " reads " + hex(value) + " after clearing nothing");
      break;
    }
    case Access::kRw:
    case Access::kWo:
      for (const auto& [written, wanted] : entry.writes) {
        response = write(written);
        tb.check(response == MSL_RESP_OKAY, name + " write of " + hex(written) + " answered " + std::to_string(response));
        value = read(&response);
        tb.check(response == MSL_RESP_OKAY && value == wanted,
                 name + " wrote " + hex(written) + " read " + hex(value) + ", expected " + hex(wanted));
      }
      break;
  }
  return accesses;
}

// Every code word: a low half is staged until its high half is written, so the low half reads the old word until then
int sweep_code_memory(tb::Env& env, uint32_t salt, const std::string& where) {
  tb::Tb& tb = env.tb;
  int accesses = 0;
  for (unsigned word = 0; word < MSL_CODE_MEM_WORDS; word++) {
    uint32_t low = 0x9E3779B9u * (word + 1) ^ salt;
    uint32_t high = 0x7F4A7C15u ^ (0x01000193u * word) ^ salt;
    std::string name = where + ": code word " + std::to_string(word);
    random_gap(env);
    uint32_t old_low = env.axil.read_ok(MSL_CODE_MEM_LO(word));
    random_gap(env);
    env.axil.write_ok(MSL_CODE_MEM_LO(word), low);
    random_gap(env);
    uint32_t staged = env.axil.read_ok(MSL_CODE_MEM_LO(word));
    tb.check(staged == old_low, name + " low half reads " + hex(staged) + " with only the low half written, was " + hex(old_low));
    random_gap(env);
    env.axil.write_ok(MSL_CODE_MEM_HI(word), high);
    random_gap(env);
    uint32_t seen_low = env.axil.read_ok(MSL_CODE_MEM_LO(word));
    random_gap(env);
    uint32_t seen_high = env.axil.read_ok(MSL_CODE_MEM_HI(word));
    tb.check(seen_low == low && seen_high == high, name + " reads " + hex(seen_high) + hex(seen_low) + ", wrote " +
                                                       hex(high) + hex(low));
    accesses += 6;
  }
  return accesses;
}

void sweep_blocks(tb::Env& env, bool check_reset, const std::string& where) {
  int accesses = 0;
  for (const Block& block : register_blocks()) {
    tests::wait_gates_closed(env, kEveryGate, where + ", before the " + block.name + " registers");
    for (const Register& entry : block.registers) accesses += sweep_register(env, entry, check_reset, where);
    std::printf("%s: %s registers, %zu checked\n", where.c_str(), block.name.c_str(), block.registers.size());
  }
  tests::wait_gates_closed(env, kEveryGate, where + ", before the code memory");
  accesses += sweep_code_memory(env, static_cast<uint32_t>(where.size()) * 0x01010101u, where);
  tests::wait_gates_closed(env, kEveryGate, where + ", after the sweep");
  std::printf("%s: %d accesses\n", where.c_str(), accesses);
}

// One register of each block, accessed in the first core cycle after a reset ends
struct FirstAccess {
  uint32_t address;
  const char* name;
  uint32_t reset;
  uint32_t value;           // written after a core reset
  uint32_t front_end_value; // written after a front-end reset
};

const FirstAccess kFirstAccesses[] = {
    {MSL_FE_RATE_K, "FE_RATE_K", MSL_FE_RATE_K_RESET, 0x01234567u, 0x01234577u},
    {MSL_IRQ_ENABLE, "IRQ_ENABLE", 0, 0x0ABCu, 0x1543u},
    {MSL_PWR_ON_BLOCKS, "PWR_ON_BLOCKS", MSL_PWR_ON_BLOCKS_RESET, 0x1234u, 0x4321u},
    {MSL_PWR_LATCH_GUARD, "PWR_LATCH_GUARD", 67584u, 0x20000u, 0x30000u},
    {MSL_RS_RATE_K, "RS_RATE_K", 0, 0x0A0B0C0Du, 0x0D0C0B0Au},
    {MSL_RS_INC_SCALE, "RS_INC_SCALE", 0, 0x00800000u, 0x02000000u},
    {MSL_ACQ_BIN_STEP, "ACQ_BIN_STEP", MSL_ACQ_BIN_STEP_RESET, 64000u, 96000u},
    {MSL_ACQ_THRESHOLD, "ACQ_THRESHOLD", MSL_ACQ_THRESHOLD_RESET, 0x0200u, 0x0140u},
    {MSL_LOOP_DLL_GAIN(2), "LOOP_DLL_GAIN(2)", MSL_LOOP_DLL_GAIN_RESET, 0x1234u, 0x2345u},
    {MSL_LOOP_CODE_FREQ, "LOOP_CODE_FREQ", MSL_LOOP_CODE_FREQ_RESET, 261800000u, 261900000u},
    {MSL_DE_BIT_SYNC, "DE_BIT_SYNC", MSL_DE_BIT_SYNC_RESET, 0x0C20u, 0x0A18u},
    {MSL_DE_CTRL, "DE_CTRL", MSL_DE_CTRL_RESET, 0x0500u, 0x3E00u},
    {MSL_CH_STATUS(9), "CH_STATUS(9)", 0, 0, 0},
    {MSL_CH_CODE_FREQ(9), "CH_CODE_FREQ(9)", kNoReset, 0x0F9C1234u, 0x0F9C4321u},
    {MSL_CH_TRACK(40), "CH_TRACK(40)", kNoReset, 0x1FFu, 0x2C5u},
    {MSL_CODE_MEM_HI(77), "CODE_MEM_HI(77)", kNoReset, 0x13572468u, 0x24681357u},
};

bool read_only(const FirstAccess& access) { return access.address == MSL_CH_STATUS(9); }

enum class ResetKind { kCore, kFrontEnd };

// Pulses one reset with the access issued at the release, so that it is seen at the first core edge after it
const tb::AxilAccess pulse_with_access(tb::Env& env, ResetKind kind, bool write, uint32_t address, uint32_t value) {
  tb::Tb& tb = env.tb;
  uint64_t first_cycles = env.reset_monitor.first_cycles_checked();
  bool released = false;
  uint64_t start = tb.now_ps() + 1 + tb.rng().below(tb.core_clock().period_ps);
  uint64_t length = kind == ResetKind::kCore ? 5 * tb.core_clock().period_ps : 4 * tb.fe_clock().period_ps;
  length += tb.rng().below(tb.core_clock().period_ps);
  tb.at(start, [&] { kind == ResetKind::kCore ? tb.set_core_reset(true) : tb.set_fe_reset(true); });
  tb.at(start + length, [&] {
    kind == ResetKind::kCore ? tb.set_core_reset(false) : tb.set_fe_reset(false);
    write ? env.axil.issue_write(address, value) : env.axil.issue_read(address);
    released = true;
  });
  uint64_t end = tb.core_cycles() + 20000;
  while (!released) {
    if (tb.core_cycles() > end) tb.fail("reset release never came");
    tb.step();
  }
  tb::AxilAccess access = env.axil.wait();
  if (kind == ResetKind::kCore)
    tb.check(env.reset_monitor.first_cycles_checked() == first_cycles + 1, "first cycle after the core reset not seen");
  env.wait_fifo_ready();
  return access;
}

void first_cycle_accesses(tb::Env& env, ResetKind kind) {
  tb::Tb& tb = env.tb;
  const char* reset_name = kind == ResetKind::kCore ? "core reset" : "front-end reset";
  for (const FirstAccess& entry : kFirstAccesses) {
    std::string where = std::string("first cycle after the ") + reset_name + ": " + entry.name;

    // Read: the reset value after a core reset, the value held before a front-end reset
    tests::wait_gates_closed(env, kEveryGate, where);
    uint32_t held = kind == ResetKind::kFrontEnd && entry.reset != kNoReset && !read_only(entry) ? env.axil.read_ok(entry.address) : 0;
    tb::AxilAccess access = pulse_with_access(env, kind, false, entry.address, 0);
    tb.check(!access.aborted && access.response == MSL_RESP_OKAY, where + " read answered " + std::to_string(access.response));
    if (entry.reset != kNoReset) {
      uint32_t expected = kind == ResetKind::kCore || read_only(entry) ? entry.reset : held;
      tb.check(access.read_data == expected, where + " read " + hex(access.read_data) + ", expected " + hex(expected));
    }
    if (read_only(entry)) continue;

    // Write, then read back
    tests::wait_gates_closed(env, kEveryGate, where);
    uint32_t value = kind == ResetKind::kFrontEnd ? entry.front_end_value : entry.value;
    access = pulse_with_access(env, kind, true, entry.address, value);
    tb.check(!access.aborted && access.response == MSL_RESP_OKAY, where + " write answered " + std::to_string(access.response));
    uint32_t seen = env.axil.read_ok(entry.address);
    tb.check(seen == value, where + " wrote " + hex(value) + " read " + hex(seen));
  }

  // A code word whose low half is written in the first cycle; it is stored with the next high half
  tests::wait_gates_closed(env, kEveryGate, std::string("code word before the ") + reset_name);
  uint32_t low = kind == ResetKind::kCore ? 0x0BADCAFEu : 0x600DF00Du;
  tb::AxilAccess access = pulse_with_access(env, kind, true, MSL_CODE_MEM_LO(78), low);
  tb.check(!access.aborted && access.response == MSL_RESP_OKAY,
           std::string("code word 78 low half in the first cycle after the ") + reset_name + " answered " +
               std::to_string(access.response));
  env.axil.write_ok(MSL_CODE_MEM_HI(78), ~low);
  uint32_t seen_low = env.axil.read_ok(MSL_CODE_MEM_LO(78));
  uint32_t seen_high = env.axil.read_ok(MSL_CODE_MEM_HI(78));
  tb.check(seen_low == low && seen_high == ~low, std::string("code word 78 after the ") + reset_name + " reads " +
                                                     hex(seen_high) + hex(seen_low));

  // Every front-end reset raised a stream break and nothing else
  uint32_t status = env.axil.read_ok(MSL_FE_STATUS);
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  if (kind == ResetKind::kFrontEnd) {
    tb.check(status == MSL_FE_STATUS_STREAM_BREAK_MASK, std::string("FE_STATUS after front-end resets ") + hex(status));
    tb.check(irq == MSL_IRQ_STREAM_BREAK_MASK, std::string("IRQ_STATUS after front-end resets ") + hex(irq));
    env.clear_status();
  } else {
    tb.check(status == 0 && irq == 0, "FE_STATUS " + hex(status) + " IRQ_STATUS " + hex(irq) + " after a core reset");
  }
}

}  // namespace

// Every register block with every gate closed, then accesses in the first cycle after each reset
MSL_TEST(gates_regs, 125000, 15625) {
  tb::Tb& tb = env.tb;
  env.bring_up();
  env.clear_status();
  uint32_t control = env.axil.read_ok(MSL_PWR_CTRL);
  tb.check(control == 0, "PWR_CTRL after reset " + hex(control));

  sweep_blocks(env, true, "after bring-up");

  // The same sweep after a core reset, which must bring back every reset value
  tb.set_core_reset(true);
  tb.run_core_cycles(8);
  tb.set_core_reset(false);
  tb.run_core_cycles(2);
  env.wait_fifo_ready();
  sweep_blocks(env, true, "after a core reset");

  first_cycle_accesses(env, ResetKind::kCore);
  first_cycle_accesses(env, ResetKind::kFrontEnd);
  tests::wait_gates_closed(env, kEveryGate, "end");
}

// Samples paused until every gate has closed, then the sample clock stops: the stall limit must still raise a
// stream break, which stops a tracking channel and one waiting for a far start block
MSL_TEST(gates_stall, 125000, 15625) {
  tb::Tb& tb = env.tb;
  constexpr uint32_t kStallLimit = 30000;
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = 8e6;
  synth.seed = tb.options().seed + 19;
  msl::synth::Satellite satellite;
  satellite.prn = 12;
  satellite.code_phase_chips = 411.5;
  satellite.doppler_hz = 1700.0;
  satellite.cn0_dbhz = 48.0;
  synth.satellites = {satellite};

  env.bring_up();
  env.clear_status();
  env.axil.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(synth.sample_rate_hz));
  env.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_CHAN_STOP_MASK);
  tb::RingReader ring(tb, env.axil, env.memory, MSL_RING_EPOCH);
  ring.configure(0x12'3456'0000ull, 6);
  uint64_t records = 0;
  ring.on_record = [&](const msl::model::RecordImage&) { records++; };

  tb::ChannelSetup tracking = tests::channel_for(4, synth, satellite, 1);
  tb::ChannelSetup waiting = tests::channel_for(37, synth, satellite, 100000);
  for (const tb::ChannelSetup& setup : {tracking, waiting}) {
    uint32_t status = env.start_channel(setup);
    tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE, "start gave CH_STATUS " + hex(status));
  }
  env.axil.write_ok(MSL_FE_STALL_LIMIT, kStallLimit);

  // Forty blocks of samples, then the pause
  uint64_t samples = 40 * msl::model::kSamplesPerBlock + 300;
  env.fe.load(tb::pins_from(msl::synth::synthesize(synth, samples + 4096)));
  env.fe.set_gap_probability(0.0);
  env.fe.run_to(samples);
  while (env.fe.taken() + 2048 < samples) env.run_polling(1000, {&ring});
  while (env.fe.taken() < samples) tb.run_core_cycles(1);
  uint64_t paused = tb.core_cycles();
  tb.check(records >= 3, "only " + std::to_string(records) + " records before the pause");

  // Every gate closes well inside the stall limit, and the clock stops
  tests::wait_gates_closed(env, kEveryGate, "samples paused", 300, kStallLimit / 2);
  uint32_t fe_status = env.axil.read_ok(MSL_FE_STATUS);
  tb.check(fe_status == 0, "stream break before the stall limit, FE_STATUS " + hex(fe_status));
  tests::GateCounts closed = tests::read_gate_counts(env, kEveryGate);
  bool stopped = false;
  tb.at(tb.now_ps() + 1 + tb.rng().below(tb.fe_clock().period_ps), [&] {
    tb.stop_fe_clock();
    stopped = true;
  });
  while (!stopped) tb.step();
  uint64_t stop = tb.core_cycles();
  std::printf("gates closed %llu cycles after the pause, clock stopped at cycle %llu\n",
              static_cast<unsigned long long>(stop - paused), static_cast<unsigned long long>(stop));

  // The break comes one stall limit after the last whole word, which left the pins up to 15 samples before the
  // pause and reaches the core within the ring latency
  uint64_t fe_cycles = tb.fe_clock().period_ps / tb.core_clock().period_ps + 1;
  uint64_t earliest = paused + kStallLimit - 16 * fe_cycles - 50;
  uint64_t latest = paused + kStallLimit + 50 * fe_cycles + 200;
  tb.run_core_cycles(earliest - 500 - std::min(earliest - 500, tb.core_cycles()));
  tests::expect_gates_still(env, closed, kEveryGate, "sample clock stopped");
  uint64_t raised = 0;
  while (tb.core_cycles() < latest + 2000) {
    if (env.axil.read_ok(MSL_FE_STATUS) & MSL_FE_STATUS_STREAM_BREAK_MASK) {
      raised = tb.core_cycles();
      break;
    }
    tb.run_core_cycles(40);
  }
  tb.check(raised != 0, "no stream break " + std::to_string(tb.core_cycles() - paused) +
                            " cycles after the pause with the stall limit at " + std::to_string(kStallLimit));
  if (raised)
    tb.check(raised >= earliest && raised <= latest + 60,
             "stream break " + std::to_string(raised - paused) + " cycles after the pause, stall limit " +
                 std::to_string(kStallLimit));
  std::printf("stream break seen %llu cycles after the pause\n", static_cast<unsigned long long>(raised - paused));

  // Interrupt, status and both channels stopped by the break
  tb.run_core_cycles(2000);
  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check(irq == (MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_CHAN_STOP_MASK), "IRQ_STATUS after the stall " + hex(irq));
  tb.check(tb.top()->irq_o == 1, "irq_o low with STREAM_BREAK enabled");
  for (const tb::ChannelSetup& setup : {tracking, waiting}) {
    uint32_t status = env.channel_status(setup.channel);
    tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE &&
                 (status & MSL_CH_STATUS_CAUSE_MASK) >> MSL_CH_STATUS_CAUSE_SHIFT == MSL_CH_CAUSE_STREAM_BREAK,
             "channel " + std::to_string(setup.channel) + " CH_STATUS " + hex(status) + " after the stall");
  }
  uint32_t stopped_lo = env.axil.read_ok(MSL_CH_STOPPED_LO);
  uint32_t stopped_hi = env.axil.read_ok(MSL_CH_STOPPED_HI);
  tb.check(stopped_lo == 1u << tracking.channel && stopped_hi == 1u << (waiting.channel - 32),
           "CH_STOPPED " + hex(stopped_hi) + hex(stopped_lo));

  // The stream resumes where it stopped, without loss and without a FIFO clear
  tb.start_fe_clock();
  env.axil.write_ok(MSL_FE_STALL_LIMIT, 0);
  env.fe.run();
  tb.run_fe_cycles(2048);
  env.fe.pause();
  tb.run_core_cycles(2000);
  uint64_t index = env.sample_index();
  uint64_t taken = env.fe.taken();
  tb.check(index == taken / 16 * 16 || index + 32 == taken / 16 * 16,
           "SAMPLE_INDEX " + std::to_string(index) + " after " + std::to_string(taken) + " samples");
  uint32_t lost = env.axil.read_ok(MSL_FE_LOST);
  tb.check(lost == 0, "FE_LOST " + std::to_string(lost) + " after the stall");
  env.clear_status();
  env.axil.write_ok(MSL_CH_STOPPED_LO, 0xFFFFFFFFu);
  env.axil.write_ok(MSL_CH_STOPPED_HI, 0xFFFFFFFFu);
  tb::ChannelSetup restart = tracking;
  restart.start_block = index / msl::model::kSamplesPerBlock + 2;
  uint32_t status = env.start_channel(restart);
  tb.check((status & (MSL_CH_STATUS_STATE_MASK | MSL_CH_STATUS_REFUSED_MASK)) == MSL_CH_STATE_ACTIVE,
           "restart after the stall gave CH_STATUS " + hex(status));
  env.stop_channel(restart.channel);
  tb.run_core_cycles(4000);
}

namespace {

// Per-pause bookkeeping of gates_events
struct EventBench {
  tb::Env& env;
  tests::TrackPlan& plan;
  msl::model::GlobalConfig global;
  std::vector<uint64_t> latches;
  uint32_t agc_seen = 0;
  size_t meas_done_seen = 0;
  uint32_t generation = 0;

  // The measurement unit keeps its clock on while the writer is near a latch, by its own enable rule
  uint32_t units() {
    uint64_t index = env.sample_index();
    bool near = false;
    for (uint64_t latch : latches) near |= index + 67584 + 1024 >= latch && index < latch + 67584 + 2048;
    return near ? kEveryGate & ~gate_bit(MSL_PWR_COUNT_MEAS) : kEveryGate;
  }

  void wait_closed(const std::string& where) { tests::wait_gates_closed(env, units(), where); }

  // Ring interrupts the measurement ring may raise before the pause that checks them
  uint32_t ring_bits = MSL_IRQ_RING_FULL_MASK | MSL_IRQ_RING_ERROR_MASK;

  void check_interrupts(uint32_t expected, const std::string& where) {
    uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS) & ~(MSL_IRQ_AGC_MASK | MSL_IRQ_MEAS_DONE_MASK | ring_bits);
    env.tb.check(irq == expected, where + ": IRQ_STATUS " + hex(irq) + ", expected " + hex(expected));
  }

  // An event raised once sets its bit once: cleared, it stays clear while the units go idle again
  void expect_once(uint32_t mask, const std::string& where) {
    uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
    env.tb.check(irq & mask, where + ": IRQ_STATUS " + hex(irq) + " lacks " + hex(mask));
    env.axil.write_ok(MSL_IRQ_STATUS, mask);
    wait_closed(where + ", after the event");
    irq = env.axil.read_ok(MSL_IRQ_STATUS);
    env.tb.check(!(irq & mask), where + ": IRQ_STATUS " + hex(irq) + " set again after its clear");
  }

  // Samples in whole words, records on the ring, AGC windows and the latch against the model
  void check_stream(const std::string& where) {
    tb::Tb& tb = env.tb;
    uint64_t index = env.sample_index();
    uint64_t whole = env.fe.taken() / 16 * 16;
    tb.check(index == whole || index + 32 == whole,
             where + ": SAMPLE_INDEX " + std::to_string(index) + " after " + std::to_string(env.fe.taken()) + " samples");
    env.epoch_ring->poll();
    uint32_t written = env.axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_EPOCH));
    tb.check(written == env.epoch_ring->read_index(),
             where + ": RING_WRITE_INDEX " + std::to_string(written) + ", records read " +
                 std::to_string(env.epoch_ring->read_index()));

    // AGC windows closed by the words written so far
    uint32_t windows = 0;
    for (const msl::model::AgcWindow& window : plan.result->agc) windows += window.last_word < index / 16;
    uint32_t seq = env.axil.read_ok(MSL_AGC_SEQ);
    tb.check(seq == windows, where + ": AGC_SEQ " + std::to_string(seq) + ", the model closed " + std::to_string(windows));
    uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
    tb.check(((irq & MSL_IRQ_AGC_MASK) != 0) == (seq != agc_seen),
             where + ": IRQ_STATUS.AGC " + std::to_string((irq >> MSL_IRQ_AGC_SHIFT) & 1) + " with AGC_SEQ moved from " +
                 std::to_string(agc_seen) + " to " + std::to_string(seq));
    env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_AGC_MASK);
    agc_seen = seq;

    // Each latch completes once, some time after the writer is 67,584 samples past it
    size_t advanced = 0;
    for (uint64_t latch : latches) advanced += index >= latch + 67584;
    if (irq & MSL_IRQ_MEAS_DONE_MASK) {
      meas_done_seen++;
      env.axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MEAS_DONE_MASK);
    }
    tb.check(meas_done_seen == advanced, where + ": MEAS_DONE seen " + std::to_string(meas_done_seen) +
                                             " times with " + std::to_string(advanced) + " latches advanced");
  }
};

msl::synth::Satellite sky(int prn, double chips, double doppler_hz) {
  msl::synth::Satellite result;
  result.prn = prn;
  result.code_phase_chips = chips;
  result.doppler_hz = doppler_hz;
  result.cn0_dbhz = 49.0;
  result.data_seed = static_cast<uint64_t>(prn);
  return result;
}

}  // namespace

// Two tracking channels with the stream paused every 2 ms until every gate has closed. Each pause sends one more
// kind of event at closed gates, and the next block of samples brings a FIFO word to the ring, a job to the lane,
// records to the loop engine and bursts to the DMA writer, whose write responses come slowly.
MSL_TEST(gates_events, 125000, 15625) {
  tb::Tb& tb = env.tb;
  constexpr uint64_t kMs = 8000;
  tests::TrackPlan plan;
  plan.synth.format = msl::synth::Format::kComplex2;
  plan.synth.sample_rate_hz = 8e6;
  plan.synth.seed = tb.options().seed + 77;
  plan.synth.satellites = {sky(9, 120.5, 2150.0), sky(22, 840.25, -950.0)};
  plan.samples = 38 * kMs;
  plan.gap = 0.05;
  plan.b_valid = 0.03;
  plan.agc_window = 700;
  plan.ring_size_log2 = 5;
  plan.channels = {tests::channel_for(3, plan.synth, plan.synth.satellites[0], 2, 5),
                   tests::channel_for(44, plan.synth, plan.synth.satellites[1], 3, 2 | 1 << 3)};
  plan.min_records_per_channel = 25;

  // Two latches at the shortest period; the measurement ring holds one record and is not read before the first
  // latch completes, so its second record is dropped as the ring is full. The first record after it is answered
  // with SLVERR.
  EventBench bench{env, plan, {}};
  msl::model::MeasConfig meas;
  meas.enable = true;
  meas.first = 9 * kMs + 333;
  meas.period_int = MSL_MEAS_PERIOD_MIN;
  for (uint64_t k = 0; k < 4; k++) bench.latches.push_back(msl::model::latch_sample(meas, k));
  constexpr uint64_t kMeasBase = 0x44'0000'0000ull;
  plan.setup = [&](tb::Env& env) {
    env.axil.write_ok(MSL_MEAS_PERIOD_INT, meas.period_int);
    env.axil.write_ok(MSL_MEAS_FIRST_LO, static_cast<uint32_t>(meas.first));
    env.axil.write_ok(MSL_MEAS_FIRST_HI, 0);
    env.axil.write_ok(MSL_MEAS_CTRL, MSL_MEAS_CTRL_ENABLE_MASK);
    env.axil.write_ok(MSL_RING_BASE_LO(MSL_RING_MEAS), static_cast<uint32_t>(kMeasBase));
    env.axil.write_ok(MSL_RING_BASE_HI(MSL_RING_MEAS), static_cast<uint32_t>(kMeasBase >> 32));
    env.axil.write_ok(MSL_RING_CFG(MSL_RING_MEAS), MSL_RING_CFG_ENABLE_MASK);
    env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_MASK);
  };

  // Events, one per pause, each sent once every gate has been seen closed
  using Event = std::function<void(const std::string&)>;
  std::vector<Event> events(17);
  size_t next_event = 0;
  auto add_event = [&](Event event) { events[next_event++] = std::move(event); };

  // Refused start of an active channel: the scheduler answers it once
  add_event([&](const std::string& where) {
    env.axil.write_ok(MSL_CH_CMD(3), MSL_CH_CMD_START);
    uint32_t status = env.channel_status(3);
    tb.check((status & MSL_CH_STATUS_REFUSED_MASK) && (status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE,
             where + ": refused start gave CH_STATUS " + hex(status));
    bench.expect_once(MSL_IRQ_REFUSED_MASK, where + ", refused start");
  });

  // Starts and stops of an idle channel: each request is taken once, so the generation moves by one per start
  add_event([&](const std::string& where) {
    tb::ChannelSetup far = tests::channel_for(50, plan.synth, plan.synth.satellites[0], 1000000);
    for (int round = 0; round < 3; round++) {
      bench.wait_closed(where + ", start " + std::to_string(round));
      uint32_t status = env.start_channel(far);
      uint32_t generation = (status & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT;
      tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE && generation == ((bench.generation + 1) & 3),
               where + ": start " + std::to_string(round) + " gave CH_STATUS " + hex(status));
      bench.generation = generation;
      bench.wait_closed(where + ", stop " + std::to_string(round));
      env.stop_channel(far.channel);
      tb.run_core_cycles(2000);
      status = env.channel_status(far.channel);
      tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE &&
                   (status & MSL_CH_STATUS_CAUSE_MASK) >> MSL_CH_STATUS_CAUSE_SHIFT == MSL_CH_CAUSE_HOST,
               where + ": stop " + std::to_string(round) + " gave CH_STATUS " + hex(status));
    }
    bench.check_interrupts(0, where + ", starts and stops");
  });

  // Writes to every gated unit, each after its gate closed, read back once
  add_event([&](const std::string& where) {
    const std::pair<uint32_t, uint32_t> writes[] = {
        {MSL_ACQ_THRESHOLD, 0x01A0}, {MSL_DE_BIT_SYNC, 0x0A10}, {MSL_LOOP_DLL_GAIN(3), 0x0345},
        {MSL_PWR_ON_BLOCKS, 77},     {MSL_RS_RATE_K, 0x1234567}, {MSL_CH_CODE_FREQ(50), 0x0FA0FA0},
        {MSL_CODE_MEM_LO(200), 0x0F0F0F0F}, {MSL_CODE_MEM_HI(200), 0x70707070}};
    for (const auto& [address, value] : writes) {
      bench.wait_closed(where + ", write " + hex(address, 4));
      env.axil.write_ok(address, value);
    }
    for (const auto& [address, value] : writes) {
      bench.wait_closed(where + ", read " + hex(address, 4));
      uint32_t seen = env.axil.read_ok(address);
      tb.check(seen == value, where + ": " + hex(address, 4) + " reads " + hex(seen) + " after writing " + hex(value));
    }
  });

  // Channel started 70 blocks behind the writer: overrun at once, one CHAN_STOP
  add_event([&](const std::string& where) {
    uint64_t block = env.sample_index() / msl::model::kSamplesPerBlock;
    tb::ChannelSetup late = tests::channel_for(61, plan.synth, plan.synth.satellites[1], block - 70);
    env.start_channel(late);
    tb.run_core_cycles(2000);
    uint32_t status = env.channel_status(late.channel);
    tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE &&
                 (status & MSL_CH_STATUS_CAUSE_MASK) >> MSL_CH_STATUS_CAUSE_SHIFT == MSL_CH_CAUSE_OVERRUN,
             where + ": late start gave CH_STATUS " + hex(status));
    uint32_t stopped = env.axil.read_ok(MSL_CH_STOPPED_HI);
    tb.check(stopped == 1u << (late.channel - 32), where + ": CH_STOPPED_HI " + hex(stopped));
    env.axil.write_ok(MSL_CH_STOPPED_HI, stopped);
    bench.expect_once(MSL_IRQ_CHAN_STOP_MASK, where + ", overrun");
  });

  // Search of a snapshot already in the ring: one ACQ_DONE and the model's results
  add_event([&](const std::string& where) {
    msl::model::AcqSettings settings;
    settings.code = msl::model::AcqSettings::code_word(msl::model::ca_seeds(9), 0, 0);
    settings.center_freq = msl::synth::carr_freq_word(plan.synth.if_hz, 2100.0);
    settings.bins = 6;
    settings.coherent_ms = 1;
    settings.dwells = 2;
    settings.snapshot = (env.sample_index() - 40000) / 16 * 16;
    tests::AcqHost acq(env);
    acq.program(settings);
    bench.wait_closed(where + ", search start");
    tb.check(acq.start(settings) == MSL_RESP_OKAY, where + ": search start refused");
    acq.wait_done(4000000, {}, 2000);
    msl::model::SampleStore store(plan.result->words);
    msl::model::AcqOutcome expected = msl::model::run_acquisition(bench.global, settings, store, settings.snapshot);
    tb.check(expected.found, where + ": the model does not find the satellite");
    acq.check_results(expected, where + ", search");
    bench.expect_once(MSL_IRQ_ACQ_DONE_MASK, where + ", search");
  });

  // The first latch: one record written and compared with the model, one dropped as the ring was full. The ring is
  // then acknowledged, and the next burst on its ID is answered with SLVERR.
  std::vector<msl::model::RecordImage> first_latch;
  events[8] = [&](const std::string& where) {
    uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
    tb.check((irq & bench.ring_bits) == MSL_IRQ_RING_FULL_MASK, where + ": IRQ_STATUS " + hex(irq) + " after the first latch");
    uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_MEAS));
    uint32_t written = env.axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_MEAS));
    tb.check(drops == 1 && written == 1, where + ": RING_DROPS(1) " + std::to_string(drops) + ", RING_WRITE_INDEX(1) " +
                                             std::to_string(written));
    std::array<uint64_t, 8> beats{};
    for (int beat = 0; beat < 8; beat++) beats[beat] = env.memory.read64(kMeasBase + 8 * beat);
    msl::model::RecordImage image = tb::image_from_beats(beats);
    bool found = false;
    for (const msl::model::ChannelResult& channel : plan.result->channels)
      for (const msl::model::MeasRecord& record : channel.meas_records)
        found |= record.latch_seq == 0 && msl::model::encode_meas_record(record) == image;
    tb.check(found, where + ": the measurement record on the ring is none of the model's for the first latch");
    env.axil.write_ok(MSL_RING_DROPS(MSL_RING_MEAS), 1);
    env.axil.write_ok(MSL_RING_READ_INDEX(MSL_RING_MEAS), 1);
    env.memory.inject(MSL_RING_MEAS, 1, MSL_RESP_SLVERR);
    bench.ring_bits = 0;
    bench.expect_once(MSL_IRQ_RING_FULL_MASK, where + ", ring full");
    bench.ring_bits = MSL_IRQ_RING_FULL_MASK | MSL_IRQ_RING_ERROR_MASK;
  };
  for (size_t index = 9; index < 16; index++)
    events[index] = [&](const std::string& where) {
      uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
      tb.check(!(irq & MSL_IRQ_RING_FULL_MASK), where + ": RING_FULL set again, IRQ_STATUS " + hex(irq));
    };

  // The second latch: its first record halts the ring on SLVERR and the second is dropped, so both are counted,
  // the failed one because it was in flight at the error
  events[16] = [&](const std::string& where) {
    uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
    tb.check((irq & (MSL_IRQ_RING_FULL_MASK | MSL_IRQ_RING_ERROR_MASK)) == MSL_IRQ_RING_ERROR_MASK,
             where + ": IRQ_STATUS " + hex(irq) + " after the second latch");
    uint32_t status = env.axil.read_ok(MSL_RING_STATUS(MSL_RING_MEAS)) & ~MSL_RING_STATUS_BUSY_MASK;
    uint32_t wanted = MSL_RING_STATUS_HALTED_MASK | MSL_RESP_SLVERR << MSL_RING_STATUS_RESP_SHIFT;
    tb.check(status == wanted, where + ": RING_STATUS(1) " + hex(status) + ", expected " + hex(wanted));
    uint32_t drops = env.axil.read_ok(MSL_RING_DROPS(MSL_RING_MEAS));
    uint32_t written = env.axil.read_ok(MSL_RING_WRITE_INDEX(MSL_RING_MEAS));
    tb.check(drops == 2 && written == 1, where + ": RING_DROPS(1) " + std::to_string(drops) + ", RING_WRITE_INDEX(1) " +
                                             std::to_string(written));
    bench.ring_bits = 0;
    bench.expect_once(MSL_IRQ_RING_ERROR_MASK, where + ", ring error");
  };

  size_t pauses = events.size();
  for (size_t index = 0; index < pauses; index++) {
    uint64_t sample = (2 + 2 * index) * kMs + 211 * index;
    plan.actions.push_back({sample, [&, index](tb::Env& env) {
      std::string where = "pause " + std::to_string(index) + " at sample " + std::to_string(env.fe.taken());
      bench.wait_closed(where);
      bench.check_stream(where);
      if (events[index]) {
        bench.wait_closed(where + ", before the event");
        events[index](where);
      }
      bench.check_interrupts(0, where);
      bench.wait_closed(where + ", before the samples resume");
    }});
  }

  plan.check_model = [&](const msl::model::Scenario&, const msl::model::Result& result) {
    size_t latched = 0;
    for (const msl::model::ChannelResult& channel : result.channels) latched += channel.meas_records.size();
    if (latched != 4) tb.fail("the model gives " + std::to_string(latched) + " measurement records for two latches");
  };
  tests::run_track(env, plan, [&](msl::model::Scenario& scenario) {
    scenario.meas = meas;
    bench.global = scenario.global;
  });

  // The specification does not say whether a dropped record counts as written for the latch, so one or two is taken
  tb.check(bench.meas_done_seen == 2, "MEAS_DONE seen " + std::to_string(bench.meas_done_seen) + " times for two latches");
  uint32_t meas_status = env.axil.read_ok(MSL_MEAS_STATUS);
  uint32_t count = (meas_status & MSL_MEAS_STATUS_COUNT_MASK) >> MSL_MEAS_STATUS_COUNT_SHIFT;
  tb.check((meas_status & MSL_MEAS_STATUS_SEQ_MASK) == 1 && count <= 2,
           "MEAS_STATUS " + hex(meas_status) + " after the second latch");
}
