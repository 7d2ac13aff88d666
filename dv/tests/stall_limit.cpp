// Stall limit written while a gap is already running
#include <cstdio>
#include <string>

#include "track.h"

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

// A gap that has already lasted longer than a newly written FE_STALL_LIMIT is a stall at once,
// since no ring word has arrived for that many core cycles.
MSL_TEST(stall_limit_lowered, 125000, 15625) {
  tb::Tb& tb = env.tb;
  constexpr uint32_t kFirstLimit = 200000;
  constexpr uint32_t kLowLimit = 5000;
  constexpr uint64_t kGapBeforeWrite = 20000;
  msl::synth::Config synth;
  synth.format = msl::synth::Format::kComplex2;
  synth.sample_rate_hz = 8e6;
  synth.seed = tb.options().seed + 41;

  env.bring_up();
  env.clear_status();
  env.axil.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(synth.sample_rate_hz));
  env.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  env.axil.write_ok(MSL_IRQ_ENABLE, MSL_IRQ_STREAM_BREAK_MASK);
  env.axil.write_ok(MSL_FE_STALL_LIMIT, kFirstLimit);

  // Four blocks of samples, then the samples stop with the sample clock running
  uint64_t samples = 4 * msl::model::kSamplesPerBlock;
  env.fe.load(tb::pins_from(msl::synth::synthesize(synth, samples + 1024)));
  env.fe.set_gap_probability(0.0);
  env.fe.run_to(samples);
  while (env.fe.taken() < samples) tb.run_core_cycles(16);
  uint64_t paused = tb.core_cycles();

  // Well inside the first limit, nothing is seen
  tb.run_core_cycles(kGapBeforeWrite);
  uint32_t fe_status = env.axil.read_ok(MSL_FE_STATUS);
  tb.check(fe_status == 0, "stream break inside the first stall limit, FE_STATUS " + hex(fe_status));

  // The lower limit is already exceeded, so the break follows the write within a few cycles
  env.axil.write_ok(MSL_FE_STALL_LIMIT, kLowLimit);
  uint64_t written = tb.core_cycles();
  uint64_t raised = 0;
  while (tb.core_cycles() < written + 2000) {
    if (env.axil.read_ok(MSL_FE_STATUS) & MSL_FE_STATUS_STREAM_BREAK_MASK) {
      raised = tb.core_cycles();
      break;
    }
  }
  tb.check(raised != 0, "no stream break within 2000 cycles of lowering FE_STALL_LIMIT to " +
                            std::to_string(kLowLimit) + " after a gap of " + std::to_string(written - paused) +
                            " cycles");
  std::printf("gap of %llu cycles, limit lowered, stream break seen %llu cycles after the write\n",
              static_cast<unsigned long long>(written - paused),
              static_cast<unsigned long long>(raised ? raised - written : 0));

  uint32_t irq = env.axil.read_ok(MSL_IRQ_STATUS);
  tb.check((irq & MSL_IRQ_STREAM_BREAK_MASK) != 0, "IRQ_STATUS after the stall " + hex(irq));
  tb.check(tb.top()->irq_o == 1, "irq_o low with STREAM_BREAK enabled");
}
