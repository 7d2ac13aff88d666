// Register port, reset values, error responses and interrupt plumbing without samples
#include "host.h"

namespace {

constexpr uint32_t kSlverr = MSL_RESP_SLVERR;

void expect_read(tb::Env& env, uint32_t address, uint32_t value, const char* name) {
  uint32_t data = env.axil.read_ok(address);
  env.tb.check(data == value, std::string(name) + " reads " + tb::hex(data) + ", expected " + tb::hex(value));
}

void expect_response(tb::Env& env, uint32_t response, uint32_t wanted, const std::string& what) {
  env.tb.check(response == wanted, what + " answered " + std::to_string(response) + ", expected " + std::to_string(wanted));
}

void wait_state(tb::Env& env, int channel, uint32_t state) {
  uint64_t end = env.tb.core_cycles() + 20000;
  while ((env.channel_status(channel) & MSL_CH_STATUS_STATE_MASK) != state) {
    if (env.tb.core_cycles() > end) env.tb.fail("channel " + std::to_string(channel) + " never reached state " + std::to_string(state));
    env.tb.run_core_cycles(16);
  }
}

}  // namespace

MSL_TEST(smoke, 31250, 2222) {
  tb::Tb& tb = env.tb;
  tb::AxilDriver& axil = env.axil;

  // Reset with a read waiting in the first cycle after the core release
  tb.set_core_reset(true);
  tb.set_fe_reset(true);
  tb.run_core_cycles(4);
  tb.set_fe_reset(false);
  tb.run_fe_cycles(4);
  tb.set_core_reset(false);
  axil.issue_read(MSL_ID);
  const tb::AxilAccess& first = axil.wait();
  tb.check(first.response == 0 && first.read_data == MSL_ID_RESET,
           "ID read right after reset gave " + tb::hex(first.read_data) + " resp " + std::to_string(first.response));
  tb.check(env.reset_monitor.first_cycles_checked() == 1, "first cycle after reset was not observed");
  env.wait_fifo_ready();

  // Identification and reset values
  expect_read(env, MSL_ID, MSL_ID_RESET, "ID");
  expect_read(env, MSL_VERSION, MSL_VERSION_RESET, "VERSION");
  expect_read(env, MSL_FE_CFG, 0, "FE_CFG");
  expect_read(env, MSL_FE_BLANK, 0, "FE_BLANK");
  expect_read(env, MSL_FE_RATE_K, MSL_FE_RATE_K_RESET, "FE_RATE_K");
  expect_read(env, MSL_FE_STALL_LIMIT, 0, "FE_STALL_LIMIT");
  expect_read(env, MSL_FE_STATUS, 0, "FE_STATUS");
  expect_read(env, MSL_FE_LOST, 0, "FE_LOST");
  expect_read(env, MSL_AGC_WINDOW, 0, "AGC_WINDOW");
  expect_read(env, MSL_AGC_SEQ, 0, "AGC_SEQ");
  expect_read(env, MSL_CODE_LFSR, MSL_CODE_LFSR_RESET, "CODE_LFSR");
  expect_read(env, MSL_CODE_LENGTH, MSL_CODE_LENGTH_RESET, "CODE_LENGTH");
  expect_read(env, MSL_MEAS_CTRL, 0, "MEAS_CTRL");
  expect_read(env, MSL_MEAS_PERIOD_INT, MSL_MEAS_PERIOD_INT_RESET, "MEAS_PERIOD_INT");
  expect_read(env, MSL_MEAS_PERIOD_FRAC, 0, "MEAS_PERIOD_FRAC");
  expect_read(env, MSL_MEAS_STATUS, 0, "MEAS_STATUS");
  expect_read(env, MSL_IRQ_STATUS, 0, "IRQ_STATUS");
  expect_read(env, MSL_IRQ_ENABLE, 0, "IRQ_ENABLE");
  expect_read(env, MSL_CH_ACTIVE_LO, 0, "CH_ACTIVE_LO");
  expect_read(env, MSL_CH_ACTIVE_HI, 0, "CH_ACTIVE_HI");
  expect_read(env, MSL_CH_STOPPED_LO, 0, "CH_STOPPED_LO");
  expect_read(env, MSL_CH_STOPPED_HI, 0, "CH_STOPPED_HI");
  expect_read(env, MSL_UNIT_TIMEOUT, MSL_UNIT_TIMEOUT_RESET, "UNIT_TIMEOUT");
  for (unsigned ring = 0; ring < MSL_NUM_RINGS; ring++) {
    expect_read(env, MSL_RING_CFG(ring), 0, "RING_CFG");
    expect_read(env, MSL_RING_WRITE_INDEX(ring), 0, "RING_WRITE_INDEX");
    expect_read(env, MSL_RING_READ_INDEX(ring), 0, "RING_READ_INDEX");
    expect_read(env, MSL_RING_STATUS(ring), 0, "RING_STATUS");
  }
  for (int channel : {0, 1, 31, 32, 63}) expect_read(env, MSL_CH_STATUS(channel), 0, "CH_STATUS");
  tb.check(tb.top()->irq_o == 0, "irq_o high after reset");
  tb.check(tb.top()->fe_enable_o == 0, "fe_enable_o high after reset");

  // Unmapped addresses and reserved unit blocks
  for (uint32_t address : {0x0008u, 0x000Cu, 0x004Cu, 0x0068u, 0x00A0u, 0x0160u, 0x0188u, 0x01D4u, 0x021Cu, 0x02FCu,
                           0x04FCu, 0x0580u, 0x0610u, 0x06FCu, 0x0800u, 0x2800u, 0x3000u, 0xFFFCu}) {
    uint32_t response = 0;
    uint32_t data = axil.read32(address, &response);
    expect_response(env, response, kSlverr, "read of unmapped " + tb::hex(address, 4));
    tb.check(data == 0, "read of unmapped " + tb::hex(address, 4) + " returned " + tb::hex(data));
    expect_response(env, axil.write32(address, 0xFFFFFFFF), kSlverr, "write of unmapped " + tb::hex(address, 4));
  }

  // Read-only registers refuse writes and keep their value
  for (uint32_t address : {MSL_ID, MSL_VERSION, MSL_FE_LOST, MSL_SAMPLE_INDEX_LO, MSL_AGC_SEQ, MSL_AGC_I_MAG,
                           MSL_MEAS_STATUS, MSL_MEAS_NEXT_LO, MSL_CYCLES_LO, MSL_LANE_CYCLES_LO, MSL_CH_ACTIVE_LO,
                           static_cast<uint32_t>(MSL_RING_WRITE_INDEX(0)), static_cast<uint32_t>(MSL_CH_STATUS(7)),
                           static_cast<uint32_t>(MSL_CH_EPOCH(7))})
    expect_response(env, axil.write32(address, 0x5A5A5A5A), kSlverr, "write of RO " + tb::hex(address, 4));
  expect_read(env, MSL_ID, MSL_ID_RESET, "ID after write");
  expect_read(env, MSL_ID + 2, MSL_ID_RESET, "ID read with address bits 1:0 set");
  expect_read(env, 0x0513u, 10, "PWR_WAKE_BLOCKS read with address bits 1:0 set");
  expect_read(env, MSL_VERSION, MSL_VERSION_RESET, "VERSION after write");

  // Partial strobes are refused and change nothing
  for (uint32_t strobe : {0x0u, 0x1u, 0x7u, 0xEu, 0x8u})
    expect_response(env, axil.write32(MSL_FE_STALL_LIMIT, 0x12345678, strobe), kSlverr,
                    "FE_STALL_LIMIT write with strobe " + tb::hex(strobe, 1));
  expect_read(env, MSL_FE_STALL_LIMIT, 0, "FE_STALL_LIMIT after partial writes");

  // Read-write registers keep only their fields
  axil.write_ok(MSL_FE_STALL_LIMIT, 0xA5A5A5A5);
  expect_read(env, MSL_FE_STALL_LIMIT, 0xA5A5A5A5, "FE_STALL_LIMIT");
  axil.write_ok(MSL_FE_STALL_LIMIT, 0);
  axil.write_ok(MSL_FE_BLANK, 0xFFFFFFFF);
  expect_read(env, MSL_FE_BLANK, MSL_FE_BLANK_MASK, "FE_BLANK");
  axil.write_ok(MSL_FE_BLANK, 0);
  axil.write_ok(MSL_IRQ_ENABLE, 0xFFFFFFFF);
  expect_read(env, MSL_IRQ_ENABLE, MSL_IRQ_MASK, "IRQ_ENABLE");
  axil.write_ok(MSL_IRQ_ENABLE, 0);
  axil.write_ok(MSL_MEAS_PERIOD_FRAC, 0xFFFFFFFF);
  expect_read(env, MSL_MEAS_PERIOD_FRAC, MSL_MEAS_PERIOD_FRAC_MASK, "MEAS_PERIOD_FRAC");
  axil.write_ok(MSL_RING_BASE_LO(1), 0xFFFFFFFF);
  axil.write_ok(MSL_RING_BASE_HI(1), 0xFFFFFFFF);
  expect_read(env, MSL_RING_BASE_HI(1), MSL_RING_BASE_HI_MASK, "RING_BASE_HI");
  axil.write_ok(MSL_CH_TRACK(9), 0xFFFFFFFF);
  expect_read(env, MSL_CH_TRACK(9), MSL_CH_TRACK_MASK, "CH_TRACK");
  axil.write_ok(MSL_CH_SEEDS(9), 0xFFFFFFFF);
  expect_read(env, MSL_CH_SEEDS(9), MSL_CH_SEEDS_MASK, "CH_SEEDS");
  axil.write_ok(MSL_CH_CFG(9), 0xFFFFFFFF);
  expect_read(env, MSL_CH_CFG(9), MSL_CH_CFG_MASK, "CH_CFG");
  axil.write_ok(MSL_CH_CFG(9), 0);

  // Write-only command reads as zero
  axil.write_ok(MSL_CH_CMD(9), 0);
  expect_read(env, MSL_CH_CMD(9), 0, "CH_CMD");

  // Code memory: the low half is staged until the high half is written
  axil.write_ok(MSL_CODE_MEM_LO(5), 0x11223344);
  axil.write_ok(MSL_CODE_MEM_HI(5), 0x55667788);
  expect_read(env, MSL_CODE_MEM_LO(5), 0x11223344, "code word 5 low");
  expect_read(env, MSL_CODE_MEM_HI(5), 0x55667788, "code word 5 high");
  axil.write_ok(MSL_CODE_MEM_LO(5), 0xDEADBEEF);
  expect_read(env, MSL_CODE_MEM_LO(5), 0x11223344, "code word 5 low with only the low half staged");
  axil.write_ok(MSL_CODE_MEM_HI(5), 0x0BADF00D);
  expect_read(env, MSL_CODE_MEM_LO(5), 0xDEADBEEF, "code word 5 low after the high write");

  // Cycle counter and the 64-bit capture
  uint64_t cycles_a = axil.read64_ok(MSL_CYCLES_LO);
  tb.run_core_cycles(100);
  uint64_t cycles_b = axil.read64_ok(MSL_CYCLES_LO);
  tb.check(cycles_b > cycles_a + 100 && cycles_b < cycles_a + 200,
           "CYCLES moved from " + std::to_string(cycles_a) + " to " + std::to_string(cycles_b) + " over about 110 cycles");
  tb.check(cycles_b <= tb.core_cycles(), "CYCLES ahead of the core clock count");

  // A channel waiting for a future block is active and its static fields are locked
  tb::ChannelSetup setup;
  setup.channel = 3;
  setup.start_block = 100000;
  setup.seeds = msl::model::ca_seeds(7);
  uint32_t status = env.start_channel(setup);
  tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE, "start gave CH_STATUS " + tb::hex(status));
  tb.check((status & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT == 1, "first start gave generation " + tb::hex(status));
  expect_read(env, MSL_CH_ACTIVE_LO, 1u << 3, "CH_ACTIVE_LO with channel 3 active");
  expect_response(env, axil.write32(MSL_CH_SEEDS(3), 0), kSlverr, "static CH_SEEDS write while active");
  expect_read(env, MSL_CH_SEEDS(3), setup.seeds, "CH_SEEDS after refused write");
  expect_response(env, axil.write32(MSL_CH_TRACK(3), 1), 0, "CH_TRACK write while active");

  // A second start is refused and keeps the channel running
  axil.write_ok(MSL_CH_CMD(3), MSL_CH_CMD_START);
  status = env.channel_status(3);
  tb.check(status & MSL_CH_STATUS_REFUSED_MASK, "start of an active channel not refused: " + tb::hex(status));
  tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE, "refused start changed state: " + tb::hex(status));
  uint32_t irq = axil.read_ok(MSL_IRQ_STATUS);
  tb.check(irq == MSL_IRQ_REFUSED_MASK, "IRQ_STATUS after a refused start " + tb::hex(irq));

  // Interrupt line follows status and enable, W1C clears, writing zero keeps
  tb.check(tb.top()->irq_o == 0, "irq_o high with IRQ_ENABLE clear");
  axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_REFUSED_MASK);
  tb.run_core_cycles(2);
  tb.check(tb.top()->irq_o == 1, "irq_o low with REFUSED pending and enabled");
  axil.write_ok(MSL_IRQ_STATUS, ~MSL_IRQ_REFUSED_MASK);
  expect_read(env, MSL_IRQ_STATUS, MSL_IRQ_REFUSED_MASK, "IRQ_STATUS after writing zero to REFUSED");
  axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_REFUSED_MASK);
  expect_read(env, MSL_IRQ_STATUS, 0, "IRQ_STATUS after W1C");
  tb.run_core_cycles(2);
  tb.check(tb.top()->irq_o == 0, "irq_o still high after W1C");

  // Host stop goes to idle with cause HOST and no CH_STOPPED bit
  env.stop_channel(3);
  wait_state(env, 3, MSL_CH_STATE_IDLE);
  status = env.channel_status(3);
  tb.check((status & MSL_CH_STATUS_CAUSE_MASK) >> MSL_CH_STATUS_CAUSE_SHIFT == MSL_CH_CAUSE_HOST,
           "host stop cause in CH_STATUS " + tb::hex(status));
  expect_read(env, MSL_CH_STOPPED_LO, 0, "CH_STOPPED_LO after a host stop");
  expect_read(env, MSL_IRQ_STATUS, 0, "IRQ_STATUS after a host stop");

  // Stall detection raises a stream break that stops an active channel
  status = env.start_channel(setup);
  tb.check((status & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT == 2, "second start gave generation " + tb::hex(status));
  tb.check(!(status & MSL_CH_STATUS_REFUSED_MASK), "REFUSED not cleared by an accepted start " + tb::hex(status));
  axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_CHAN_STOP_MASK);
  axil.write_ok(MSL_FE_STALL_LIMIT, 200);
  axil.write_ok(MSL_FE_CFG, MSL_FE_CFG_FE_ENABLE_MASK);
  tb.run_core_cycles(4);
  tb.check(tb.top()->fe_enable_o == 1, "fe_enable_o does not follow FE_CFG.FE_ENABLE");
  tb.run_core_cycles(400);
  axil.write_ok(MSL_FE_STALL_LIMIT, 0);
  expect_read(env, MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK, "FE_STATUS after a stall");
  wait_state(env, 3, MSL_CH_STATE_IDLE);
  status = env.channel_status(3);
  tb.check((status & MSL_CH_STATUS_CAUSE_MASK) >> MSL_CH_STATUS_CAUSE_SHIFT == MSL_CH_CAUSE_STREAM_BREAK,
           "stream break cause in CH_STATUS " + tb::hex(status));
  expect_read(env, MSL_CH_STOPPED_LO, 1u << 3, "CH_STOPPED_LO after a stream break");
  expect_read(env, MSL_IRQ_STATUS, MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_CHAN_STOP_MASK, "IRQ_STATUS after a stream break");
  tb.check(tb.top()->irq_o == 1, "irq_o low with a stream break enabled");

  // Starts are refused while the break flag is set
  axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
  axil.write_ok(MSL_CH_CMD(3), MSL_CH_CMD_START);
  status = env.channel_status(3);
  tb.check((status & MSL_CH_STATUS_REFUSED_MASK) && (status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_IDLE,
           "start during a stream break gave CH_STATUS " + tb::hex(status));
  expect_read(env, MSL_IRQ_STATUS, MSL_IRQ_REFUSED_MASK, "IRQ_STATUS after a start during a break");

  // Clearing the status bits
  axil.write_ok(MSL_CH_STOPPED_LO, 1u << 3);
  expect_read(env, MSL_CH_STOPPED_LO, 0, "CH_STOPPED_LO after W1C");
  axil.write_ok(MSL_FE_STATUS, MSL_FE_STATUS_STREAM_BREAK_MASK);
  expect_read(env, MSL_FE_STATUS, 0, "FE_STATUS after W1C");
  axil.write_ok(MSL_IRQ_STATUS, MSL_IRQ_MASK);
  tb.run_core_cycles(2);
  tb.check(tb.top()->irq_o == 0, "irq_o high after clearing everything");
  status = env.start_channel(setup);
  tb.check((status & MSL_CH_STATUS_STATE_MASK) == MSL_CH_STATE_ACTIVE && !(status & MSL_CH_STATUS_REFUSED_MASK),
           "start after clearing the break gave " + tb::hex(status));
  env.stop_channel(3);
  wait_state(env, 3, MSL_CH_STATE_IDLE);
}
