// Sparse system memory behind the AXI4 write master, with protocol checks
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb.h"

namespace tb {

struct AxiBurst {
  uint32_t id = 0;
  uint64_t address = 0;
  std::array<uint64_t, 8> data{};
  uint32_t response = 0;
  uint64_t number = 0;       // order of AW acceptance over all IDs
  uint64_t ring_number = 0;  // order of AW acceptance within the ID
  uint64_t aw_cycle = 0;
  uint64_t b_cycle = 0;
};

class AxiMemory : public Agent {
 public:
  static constexpr unsigned kBeats = 8;
  static constexpr unsigned kMaxOutstanding = 4;

  explicit AxiMemory(Tb& tb) : tb_(tb) { tb.add_core_agent(this); }

  // Probabilities that awready, wready or bvalid are offered in a cycle
  void set_backpressure(double aw, double w, double b) {
    aw_probability_ = aw;
    w_probability_ = w;
    b_probability_ = b;
  }
  void set_reorder_ids(bool reorder) { reorder_ids_ = reorder; }
  // A write response is offered no earlier than this many cycles after the AW handshake of its burst
  void set_response_delay(uint64_t cycles) { response_delay_ = cycles; }
  // Responses of an ID wait from its n-th burst on (counted from 0) until the hold moves; UINT64_MAX holds none
  void hold_responses(uint32_t id, uint64_t ring_number) { held_from_[id] = ring_number; }

  // Answers the n-th burst of an ID (counted from 0) with the given response
  void inject(uint32_t id, uint64_t ring_number, uint32_t response) { injections_.push_back({id, ring_number, response}); }

  uint64_t read64(uint64_t address) const;
  void write64(uint64_t address, uint64_t value) { memory_[address >> 3] = value; }
  const std::vector<AxiBurst>& log() const { return log_; }
  unsigned outstanding() const { return outstanding_; }
  std::function<void(const AxiBurst&)> on_complete;

  void before_edge(Tb& tb) override;
  void after_edge(Tb& tb) override;

 private:
  struct Injection {
    uint32_t id;
    uint64_t ring_number;
    uint32_t response;
  };
  struct Address {
    uint32_t id;
    uint64_t address;
    uint64_t number;
    uint64_t ring_number;
    uint64_t cycle;
  };

  void check_address(Tb& tb);
  void reset();

  Tb& tb_;
  std::unordered_map<uint64_t, uint64_t> memory_;
  double aw_probability_ = 1.0;
  double w_probability_ = 1.0;
  double b_probability_ = 1.0;
  bool reorder_ids_ = true;
  uint64_t response_delay_ = 0;
  std::array<uint64_t, 4> held_from_{UINT64_MAX, UINT64_MAX, UINT64_MAX, UINT64_MAX};
  std::vector<Injection> injections_;

  std::deque<Address> addresses_;             // accepted AW waiting for data
  std::vector<uint64_t> beats_;               // W beats of the burst being collected
  std::deque<std::array<uint64_t, kBeats>> data_bursts_;
  std::array<std::deque<AxiBurst>, 4> responses_;  // per ID, in order
  std::vector<AxiBurst> log_;
  uint64_t bursts_ = 0;
  std::array<uint64_t, 4> id_bursts_{};
  unsigned outstanding_ = 0;
  int b_presented_ = -1;  // ID whose response is on the B channel

  // Stability of the master's payload
  bool aw_waiting_ = false;
  bool w_waiting_ = false;
  uint64_t aw_payload_[3] = {};
  uint64_t w_payload_[3] = {};
};

inline uint64_t AxiMemory::read64(uint64_t address) const {
  auto found = memory_.find(address >> 3);
  return found == memory_.end() ? 0 : found->second;
}

inline void AxiMemory::reset() {
  addresses_.clear();
  beats_.clear();
  data_bursts_.clear();
  for (auto& queue : responses_) queue.clear();
  outstanding_ = 0;
  b_presented_ = -1;
  aw_waiting_ = false;
  w_waiting_ = false;
  id_bursts_ = {};
}

inline void AxiMemory::check_address(Tb& tb) {
  Vmsl_top* top = tb.pins();
  uint64_t address = top->m_axi_awaddr_o;
  std::string where = "AW " + hex(address, 10) + " id " + std::to_string(top->m_axi_awid_o) + ": ";
  if (top->m_axi_awlen_o != kBeats - 1) tb.error(where + "awlen " + std::to_string(top->m_axi_awlen_o));
  if (top->m_axi_awsize_o != 3) tb.error(where + "awsize " + std::to_string(top->m_axi_awsize_o));
  if (top->m_axi_awburst_o != 1) tb.error(where + "awburst " + std::to_string(top->m_axi_awburst_o));
  if (top->m_axi_awcache_o != 3) tb.error(where + "awcache " + std::to_string(top->m_axi_awcache_o));
  if (top->m_axi_awprot_o != 0) tb.error(where + "awprot " + std::to_string(top->m_axi_awprot_o));
  if (top->m_axi_awlock_o != 0) tb.error(where + "awlock set");
  if (address % 64 != 0) tb.error(where + "not 64-byte aligned");
  if ((address & 0xFFF) + kBeats * 8 > 0x1000) tb.error(where + "crosses 4 KB");
  if (top->m_axi_awid_o > 2) tb.error(where + "awid of a ring that never writes");
  if (outstanding_ >= kMaxOutstanding) tb.error(where + "more than four bursts outstanding");
}

inline void AxiMemory::before_edge(Tb& tb) {
  Vmsl_top* top = tb.pins();
  if (tb.core_in_reset()) {
    reset();
    return;
  }

  // Payload stability while waiting
  if (aw_waiting_) {
    if (!top->m_axi_awvalid_o) tb.error("m_axi_awvalid_o dropped before awready");
    else if (top->m_axi_awaddr_o != aw_payload_[0] || top->m_axi_awid_o != aw_payload_[1] ||
             top->m_axi_awlen_o != aw_payload_[2])
      tb.error("m_axi AW payload changed while waiting for awready");
  }
  if (w_waiting_) {
    if (!top->m_axi_wvalid_o) tb.error("m_axi_wvalid_o dropped before wready");
    else if (top->m_axi_wdata_o != w_payload_[0] || top->m_axi_wstrb_o != w_payload_[1] || top->m_axi_wlast_o != w_payload_[2])
      tb.error("m_axi W payload changed while waiting for wready");
  }
  aw_waiting_ = top->m_axi_awvalid_o && !top->m_axi_awready_i;
  w_waiting_ = top->m_axi_wvalid_o && !top->m_axi_wready_i;
  aw_payload_[0] = top->m_axi_awaddr_o;
  aw_payload_[1] = top->m_axi_awid_o;
  aw_payload_[2] = top->m_axi_awlen_o;
  w_payload_[0] = top->m_axi_wdata_o;
  w_payload_[1] = top->m_axi_wstrb_o;
  w_payload_[2] = top->m_axi_wlast_o;

  // Write response
  if (top->m_axi_bvalid_i && top->m_axi_bready_o && b_presented_ >= 0) {
    AxiBurst burst = responses_[b_presented_].front();
    responses_[b_presented_].pop_front();
    burst.b_cycle = tb.core_cycles();
    log_.push_back(burst);
    outstanding_--;
    b_presented_ = -1;
    tb.progress();
    if (on_complete) on_complete(log_.back());
  }

  // Write address
  if (top->m_axi_awvalid_o && top->m_axi_awready_i) {
    check_address(tb);
    uint32_t id = top->m_axi_awid_o & 3;
    addresses_.push_back({id, top->m_axi_awaddr_o, bursts_++, id_bursts_[id]++, tb.core_cycles()});
    outstanding_++;
  }

  // Write data, matched to addresses in order
  if (top->m_axi_wvalid_o && top->m_axi_wready_i) {
    if (top->m_axi_wstrb_o != 0xFF) tb.error("m_axi_wstrb_o " + hex(top->m_axi_wstrb_o, 2) + " is not all ones");
    beats_.push_back(top->m_axi_wdata_o);
    bool last = beats_.size() == kBeats;
    if (top->m_axi_wlast_o != last)
      tb.error("m_axi_wlast_o " + std::to_string(top->m_axi_wlast_o) + " on beat " + std::to_string(beats_.size() - 1));
    if (last) {
      std::array<uint64_t, kBeats> data{};
      for (unsigned beat = 0; beat < kBeats; beat++) data[beat] = beats_[beat];
      data_bursts_.push_back(data);
      beats_.clear();
    }
  }

  // Data may arrive ahead of its address, so bursts are paired in order
  while (!addresses_.empty() && !data_bursts_.empty()) {
    Address head = addresses_.front();
    addresses_.pop_front();
    AxiBurst burst;
    burst.id = head.id;
    burst.address = head.address;
    burst.number = head.number;
    burst.ring_number = head.ring_number;
    burst.aw_cycle = head.cycle;
    burst.data = data_bursts_.front();
    data_bursts_.pop_front();
    for (const Injection& injection : injections_)
      if (injection.id == head.id && injection.ring_number == head.ring_number) burst.response = injection.response;
    if (burst.response == 0)
      for (unsigned beat = 0; beat < kBeats; beat++) write64(head.address + 8 * beat, burst.data[beat]);
    responses_[head.id].push_back(burst);
  }
  if (data_bursts_.size() > kMaxOutstanding) tb.error("more W bursts than accepted or pending addresses allow");
}

inline void AxiMemory::after_edge(Tb& tb) {
  Vmsl_top* top = tb.pins();
  if (tb.core_in_reset()) {
    top->m_axi_awready_i = 0;
    top->m_axi_wready_i = 0;
    top->m_axi_bvalid_i = 0;
    return;
  }
  top->m_axi_awready_i = tb.rng().chance(aw_probability_);
  top->m_axi_wready_i = tb.rng().chance(w_probability_);

  // A presented response stays until taken
  if (b_presented_ < 0 && tb.rng().chance(b_probability_)) {
    std::vector<int> ready;
    for (int id = 0; id < 4; id++) {
      if (responses_[id].empty()) continue;
      const AxiBurst& head = responses_[id].front();
      if (head.ring_number < held_from_[id] && tb.core_cycles() >= head.aw_cycle + response_delay_) ready.push_back(id);
    }
    if (!ready.empty()) b_presented_ = reorder_ids_ ? ready[tb.rng().below(ready.size())] : -1;
    if (!ready.empty() && b_presented_ < 0) {
      uint64_t oldest = UINT64_MAX;
      for (int id : ready)
        if (responses_[id].front().number < oldest) {
          oldest = responses_[id].front().number;
          b_presented_ = id;
        }
    }
  }
  top->m_axi_bvalid_i = b_presented_ >= 0;
  top->m_axi_bid_i = b_presented_ >= 0 ? b_presented_ : 0;
  top->m_axi_bresp_i = b_presented_ >= 0 ? responses_[b_presented_].front().response : 0;
}

}  // namespace tb
