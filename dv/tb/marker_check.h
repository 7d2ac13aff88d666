// LATCH_MARKER of ring-0 epoch records against ring-1 measurement records, as written on the bus
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "tb.h"

namespace tb {

class Env;

class LatchMarkerCheck : public Agent {
 public:
  explicit LatchMarkerCheck(Tb& tb) { tb.add_core_agent(this); }

  void before_edge(Tb& tb) override;

  // Pairs every record the test left on the bus. Records still in flight may need the core to run on, and
  // unpaired records need the drop counts, so this may run the core and read registers.
  void finish(Env& env);

 private:
  struct Record {
    bool measurement = false;
    bool marker = false;
    int channel = 0;
    int generation = 0;
    uint32_t epoch = 0;  // the marked epoch of a measurement record
    uint32_t seq = 0;
    uint64_t sample = 0;
    uint64_t cycle = 0;  // write response on the bus
    size_t segment = 0;
    long partner = -1;
  };

  // Drops of one ring between two core resets
  struct Drops {
    uint64_t cleared = 0;  // last values read before each clear
    uint32_t last_read = 0;
    bool read = false;
    bool clears = false;
  };
  struct Segment {
    std::array<Drops, 2> drops;
    uint64_t end_cycle = UINT64_MAX;  // core reset that ended it
  };
  struct Start {
    int channel;
    uint64_t cycle;
  };

  void collect(const Env& env, std::vector<Record>& records) const;
  void pair(std::vector<Record>& records) const;
  size_t segment_of(uint64_t cycle) const;
  bool restarted_after(const std::vector<Record>& records, const Record& record) const;
  bool disabled_near(unsigned ring, uint64_t cycle) const;
  void snoop_write(uint32_t address, uint32_t data, uint64_t cycle);
  void snoop_read(uint32_t address, uint32_t data);
  static std::string name(const Record& record);

  std::vector<Segment> segments_{1};
  std::vector<Start> starts_;
  std::array<std::vector<std::pair<uint64_t, bool>>, 2> enables_;  // RING_CFG.ENABLE from the cycle on
  bool in_reset_ = true;
  std::deque<uint32_t> write_addresses_;
  std::deque<uint32_t> write_data_;
  std::deque<uint32_t> read_addresses_;
};

}  // namespace tb
