// Seeded random source for the power-controller testbench
#include <cstdint>
#include <random>

namespace {
std::mt19937_64 engine(1);
}

extern "C" void tb_rng_seed(unsigned seed) { engine.seed(seed); }

extern "C" unsigned tb_rng_below(unsigned bound) {
  return bound ? static_cast<unsigned>(engine() % bound) : 0;
}

extern "C" unsigned tb_rng_word() { return static_cast<unsigned>(engine()); }
