// Marker and measurement record pairing over the whole test
#include "marker_check.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <tuple>

#include "host.h"

namespace tb {

namespace {

// A record and its partner reach the bus within this many core cycles of each other, however the rings are held up.
// The same margin places a record against a core reset or a restart of its channel.
constexpr uint64_t kInFlightCycles = 20000;
constexpr uint64_t kDrainStep = 2000;
constexpr uint64_t kDrainLimit = 60000;
constexpr size_t kListed = 8;

}  // namespace

void LatchMarkerCheck::before_edge(Tb& tb) {
  Vmsl_top* top = tb.pins();

  // Core reset ends a segment: generations, counters and bursts in flight start over
  if (tb.core_in_reset()) {
    if (!in_reset_) {
      segments_.back().end_cycle = tb.core_cycles();
      segments_.emplace_back();
      for (auto& changes : enables_) changes.push_back({tb.core_cycles(), false});
    }
    in_reset_ = true;
    write_addresses_.clear();
    write_data_.clear();
    read_addresses_.clear();
    return;
  }
  in_reset_ = false;

  // Register port, whoever drives it
  if (top->s_axil_bvalid_o && top->s_axil_bready_i && !write_addresses_.empty() && !write_data_.empty()) {
    if (top->s_axil_bresp_o == 0) snoop_write(write_addresses_.front(), write_data_.front(), tb.core_cycles());
    write_addresses_.pop_front();
    write_data_.pop_front();
  }
  if (top->s_axil_rvalid_o && top->s_axil_rready_i && !read_addresses_.empty()) {
    if (top->s_axil_rresp_o == 0) snoop_read(read_addresses_.front(), top->s_axil_rdata_o);
    read_addresses_.pop_front();
  }
  if (top->s_axil_awvalid_i && top->s_axil_awready_o) write_addresses_.push_back(top->s_axil_awaddr_i);
  if (top->s_axil_wvalid_i && top->s_axil_wready_o) write_data_.push_back(top->s_axil_wdata_i);
  if (top->s_axil_arvalid_i && top->s_axil_arready_o) read_addresses_.push_back(top->s_axil_araddr_i);
}

void LatchMarkerCheck::snoop_write(uint32_t address, uint32_t data, uint64_t cycle) {
  for (unsigned ring = 0; ring < 2; ring++) {
    if (address == MSL_RING_CFG(ring)) enables_[ring].push_back({cycle, (data & MSL_RING_CFG_ENABLE_MASK) != 0});
    if (address != MSL_RING_DROPS(ring)) continue;
    Drops& drops = segments_.back().drops[ring];
    if (drops.read) drops.cleared += drops.last_read;
    drops.read = false;
    drops.last_read = 0;
    drops.clears = true;
  }
  bool channel_window = address >= MSL_CH_WINDOW && address < MSL_CH_BASE(MSL_NUM_CHANNELS);
  if (channel_window && (address - MSL_CH_WINDOW) % MSL_CH_STRIDE == MSL_CH_CMD_OFFSET &&
      (data & MSL_CH_CMD_MASK) == MSL_CH_CMD_START)
    starts_.push_back({static_cast<int>((address - MSL_CH_WINDOW) / MSL_CH_STRIDE), cycle});
}

void LatchMarkerCheck::snoop_read(uint32_t address, uint32_t data) {
  for (unsigned ring = 0; ring < 2; ring++) {
    if (address != MSL_RING_DROPS(ring)) continue;
    segments_.back().drops[ring].last_read = data;
    segments_.back().drops[ring].read = true;
  }
}

size_t LatchMarkerCheck::segment_of(uint64_t cycle) const {
  size_t segment = 0;
  while (segment + 1 < segments_.size() && segments_[segment].end_cycle <= cycle) segment++;
  return segment;
}

std::string LatchMarkerCheck::name(const Record& record) {
  return "channel " + std::to_string(record.channel) + " generation " + std::to_string(record.generation) +
         " epoch " + std::to_string(record.epoch);
}

// Epoch records of ring 0 and measurement records of ring 1, failed responses included, since the record was
// still made
void LatchMarkerCheck::collect(const Env& env, std::vector<Record>& records) const {
  records.clear();
  for (const AxiBurst& burst : env.memory.log()) {
    const RecordImage image = image_from_beats(burst.data);
    uint64_t type = record_bits(image, 0, 0, 8);
    bool epoch = burst.id == MSL_RING_EPOCH && type == MSL_REC_TYPE_EPOCH;
    bool measurement = burst.id == MSL_RING_MEAS && type == MSL_REC_TYPE_MEAS;
    if (!epoch && !measurement) continue;
    Record record;
    record.measurement = measurement;
    record.channel = static_cast<int>(record_bits(image, 0, 8, 6));
    record.generation = static_cast<int>(record_bits(image, 0, 16, 2));
    record.cycle = burst.b_cycle;
    record.segment = segment_of(burst.b_cycle);
    if (measurement) {
      record.seq = static_cast<uint32_t>(record_bits(image, 0, 32, 16));
      record.sample = record_bits(image, 1, 0, 64);
      record.epoch = static_cast<uint32_t>(record_bits(image, 3, 32, 16));
    } else {
      record.marker = record_bits(image, 0, 19, 1) != 0;
      record.epoch = static_cast<uint32_t>(record_bits(image, 0, 32, 16));
    }
    records.push_back(record);
  }
  pair(records);
}

// Within one key the nearest marker in time takes the measurement record, which only matters when a channel
// restarted often enough to bring its generation round to an epoch number it had before
void LatchMarkerCheck::pair(std::vector<Record>& records) const {
  std::map<std::tuple<size_t, int, int, uint32_t>, std::vector<size_t>> markers;
  for (size_t index = 0; index < records.size(); index++) {
    const Record& record = records[index];
    if (record.marker) markers[{record.segment, record.channel, record.generation, record.epoch}].push_back(index);
  }
  for (size_t index = 0; index < records.size(); index++) {
    Record& record = records[index];
    if (!record.measurement) continue;
    auto found = markers.find({record.segment, record.channel, record.generation, record.epoch});
    if (found == markers.end()) continue;
    long best = -1;
    uint64_t best_distance = UINT64_MAX;
    for (size_t candidate : found->second) {
      if (records[candidate].partner >= 0) continue;
      uint64_t a = records[candidate].cycle;
      uint64_t distance = a > record.cycle ? a - record.cycle : record.cycle - a;
      if (distance < best_distance) {
        best = static_cast<long>(candidate);
        best_distance = distance;
      }
    }
    if (best < 0) continue;
    record.partner = best;
    records[best].partner = static_cast<long>(index);
  }
}

// A restart changes the generation, and the interface drops records and slots of the old one still in flight.
// The start must end the record's generation, so the channel wrote records of it before the start and none well
// after the unpaired one.
bool LatchMarkerCheck::restarted_after(const std::vector<Record>& records, const Record& record) const {
  uint64_t first = UINT64_MAX;
  for (const Record& other : records) {
    if (other.segment != record.segment || other.channel != record.channel || other.generation != record.generation)
      continue;
    if (!other.measurement && other.cycle > record.cycle + kInFlightCycles) return false;
    first = std::min(first, other.cycle);
  }
  for (const Start& start : starts_)
    if (start.channel == record.channel && segment_of(start.cycle) == record.segment && start.cycle > first &&
        start.cycle + kInFlightCycles >= record.cycle && start.cycle <= record.cycle + kInFlightCycles)
      return true;
  return false;
}

// A disabled ring drops every record, so a ring that was off at any time near the record explains its partner
bool LatchMarkerCheck::disabled_near(unsigned ring, uint64_t cycle) const {
  uint64_t from = cycle > kInFlightCycles ? cycle - kInFlightCycles : 0;
  bool enabled = false;
  for (const auto& [at, on] : enables_[ring]) {
    if (at > cycle + kInFlightCycles) break;
    if (at > from && !enabled) return true;
    enabled = on;
  }
  return !enabled;
}

void LatchMarkerCheck::finish(Env& env) {
  Tb& tb = env.tb;
  uint64_t end = tb.core_cycles();
  size_t last = segments_.size() - 1;
  std::vector<Record> records;
  collect(env, records);

  auto open_in_last = [&]() {
    for (const Record& record : records)
      if (record.partner < 0 && record.cycle <= end && record.segment == last && (record.marker || record.measurement))
        return true;
    return false;
  };
  bool port_free = !tb.core_in_reset() && !env.axil.busy() && !env.axil.detached();

  // Let records still in buffers or on the bus land
  if (open_in_last() && port_free) {
    tb.progress();
    size_t bursts = env.memory.log().size();
    for (uint64_t ran = 0; ran < kDrainLimit; ran += kDrainStep) {
      tb.run_core_cycles(kDrainStep);
      bool quiet = env.memory.log().size() == bursts && env.memory.outstanding() == 0;
      bursts = env.memory.log().size();
      if (quiet) break;
    }
    collect(env, records);
  }

  size_t markers = 0, measurements = 0, pairs = 0;
  for (const Record& record : records) {
    if (record.cycle > end) continue;
    markers += record.marker;
    measurements += record.measurement;
    pairs += record.marker && record.partner >= 0;
  }
  if (!markers && !measurements) {
    std::printf("latch markers: no marked epoch record on ring 0 and no measurement record on ring 1\n");
    return;
  }
  std::printf("latch markers: %zu marked epoch records on ring 0, %zu measurement records on ring 1, %zu pairs\n",
              markers, measurements, pairs);

  // Keys of epoch records without the marker, to tell a missing marker from a missing record
  std::set<std::tuple<size_t, int, int, uint32_t>> plain;
  for (const Record& record : records)
    if (!record.measurement && !record.marker)
      plain.insert({record.segment, record.channel, record.generation, record.epoch});

  auto describe = [](const std::vector<const Record*>& group) {
    std::string text;
    for (size_t item = 0; item < group.size() && item < kListed; item++)
      text += (item ? ", " : "") + std::string("channel ") + std::to_string(group[item]->channel) + " epoch " +
              std::to_string(group[item]->epoch);
    return group.size() > kListed ? text + ", ..." : text;
  };
  auto missing = [](bool measurement) {
    return measurement ? "measurement records without a marked epoch record"
                       : "marked epoch records without a measurement record";
  };

  // Unpaired records that the interface accounts for by name, the rest by the drop count of the partner's ring
  std::map<std::pair<std::string, bool>, std::vector<const Record*>> explained;
  std::vector<std::array<std::vector<const Record*>, 2>> counted(segments_.size());
  for (const Record& record : records) {
    if (record.partner >= 0 || record.cycle > end || !(record.marker || record.measurement)) continue;
    std::string where = "latch marker: " + name(record) + ": ";
    if (record.measurement) {
      where += "measurement record of latch " + std::to_string(record.seq) + " (sample " +
               std::to_string(record.sample) + ")";
      if (plain.count({record.segment, record.channel, record.generation, record.epoch})) {
        tb.error(where + " names an epoch record that carries no LATCH_MARKER");
        continue;
      }
      bool taken = false;
      for (const Record& other : records)
        taken |= other.marker && other.partner >= 0 && other.segment == record.segment &&
                 other.channel == record.channel && other.generation == record.generation &&
                 other.epoch == record.epoch;
      if (taken) {
        tb.error(where + " is a second measurement record for one marked epoch record");
        continue;
      }
    }

    const Segment& segment = segments_[record.segment];
    unsigned partner_ring = record.measurement ? MSL_RING_EPOCH : MSL_RING_MEAS;
    std::string reason;
    if (segment.end_cycle != UINT64_MAX && record.cycle + kInFlightCycles >= segment.end_cycle)
      reason = "in flight at the core reset in cycle " + std::to_string(segment.end_cycle);
    else if (disabled_near(partner_ring, record.cycle))
      reason = "while ring " + std::to_string(partner_ring) + " was disabled";
    else if (restarted_after(records, record))
      reason = "dropped with their generation at a restart of the channel";
    if (!reason.empty()) {
      explained[{reason, record.measurement}].push_back(&record);
      continue;
    }
    counted[record.segment][partner_ring].push_back(&record);
  }
  for (const auto& [key, group] : explained)
    std::printf("latch markers: %zu %s, %s (%s)\n", group.size(), missing(key.second), key.first.c_str(),
                describe(group).c_str());

  // Drops that can hide the partner: ring 1 for a marker, ring 0 for a measurement record
  for (size_t index = 0; index < segments_.size(); index++) {
    for (unsigned ring = 0; ring < 2; ring++) {
      const std::vector<const Record*>& open = counted[index][ring];
      if (open.empty()) continue;
      const Drops& drops = segments_[index].drops[ring];
      uint64_t dropped = drops.cleared;
      std::string unknown = drops.clears ? "the test cleared the count" : "";
      if (index == last && port_free) {
        dropped += env.axil.read_ok(MSL_RING_DROPS(ring));
      } else {
        dropped += drops.read ? drops.last_read : 0;
        unknown = index == last ? "the register port was not free at the end" : "the core reset cleared the count";
      }
      bool exact = unknown.empty();

      std::string segment =
          index == last ? "" : " before the core reset in cycle " + std::to_string(segments_[index].end_cycle);
      std::string drop_text =
          "RING_DROPS(" + std::to_string(ring) + ") " + (exact ? "= " : ">= ") + std::to_string(dropped);
      bool measurement = ring == MSL_RING_EPOCH;
      if (open.size() <= dropped) {
        std::printf("latch markers: %zu %s%s, within %s (%s)\n", open.size(), missing(measurement), segment.c_str(),
                    drop_text.c_str(), describe(open).c_str());
      } else if (exact) {
        for (const Record* record : open)
          tb.error("latch marker: " + name(*record) + ": " +
                   (measurement ? "measurement record of latch " + std::to_string(record->seq) +
                                      " without a marked epoch record on ring 0"
                                : std::string("LATCH_MARKER without a measurement record on ring 1")) +
                   segment + ", " + drop_text + " for " + std::to_string(open.size()) + " unpaired");
      } else {
        std::printf("latch markers undecided: %zu %s%s, against %s, because %s (%s)\n", open.size(),
                    missing(measurement), segment.c_str(), drop_text.c_str(), unknown.c_str(), describe(open).c_str());
      }
    }
  }
}

}  // namespace tb
