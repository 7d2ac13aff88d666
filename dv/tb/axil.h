// AXI4-Lite host driver with blocking accesses and a response checker
#pragma once

#include <cstdint>
#include <string>

#include "tb.h"

namespace tb {

struct AxilAccess {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t strobe = 0xF;
  bool active = false;
  bool address_done = false;
  bool data_done = false;
  bool done = false;
  bool aborted = false;
  uint32_t response = 0;
  uint32_t read_data = 0;
};

class AxilDriver : public Agent {
 public:
  static constexpr uint32_t kAborted = 0xFFFFFFFFu;

  explicit AxilDriver(Tb& tb) : tb_(tb) { tb.add_core_agent(this); }

  void set_ready_probability(double probability) { ready_probability_ = probability; }
  void set_timeout(uint64_t cycles) { timeout_ = cycles; }

  // Starts an access now, so it is seen at the next rising edge (also the first one after a reset)
  void issue_write(uint32_t address, uint32_t data, uint32_t strobe = 0xF);
  void issue_read(uint32_t address);
  bool busy() const { return access_.active; }
  const AxilAccess& wait();

  uint32_t write32(uint32_t address, uint32_t data, uint32_t strobe = 0xF);
  uint32_t read32(uint32_t address, uint32_t* response = nullptr);

  // Checked forms: any response other than OKAY is an error
  void write_ok(uint32_t address, uint32_t data);
  uint32_t read_ok(uint32_t address);
  uint64_t read64_ok(uint32_t low_address);

  uint64_t accesses() const { return accesses_; }

  // Leaves the slave port to another agent, which then drives every s_axil input
  void set_detached(bool detached) { detached_ = detached; }
  bool detached() const { return detached_; }

  void before_edge(Tb& tb) override;
  void after_edge(Tb& tb) override;

 private:
  void drive();

  Tb& tb_;
  AxilAccess access_;
  double ready_probability_ = 0.7;
  uint64_t timeout_ = 20000;
  uint64_t accesses_ = 0;
  bool detached_ = false;
  bool bready_ = false;
  bool rready_ = false;

  // Response stability
  bool b_pending_ = false;
  uint32_t b_seen_ = 0;
  bool r_pending_ = false;
  uint32_t r_seen_resp_ = 0;
  uint32_t r_seen_data_ = 0;
};

inline void AxilDriver::issue_write(uint32_t address, uint32_t data, uint32_t strobe) {
  if (access_.active) tb_.fail("AXI-Lite access issued while another is active");
  access_ = AxilAccess{};
  access_.write = true;
  access_.address = address;
  access_.data = data;
  access_.strobe = strobe;
  access_.active = true;
  drive();
  tb_.eval();
}

inline void AxilDriver::issue_read(uint32_t address) {
  if (access_.active) tb_.fail("AXI-Lite access issued while another is active");
  access_ = AxilAccess{};
  access_.address = address;
  access_.active = true;
  drive();
  tb_.eval();
}

inline const AxilAccess& AxilDriver::wait() {
  uint64_t end = tb_.core_cycles() + timeout_;
  while (access_.active) {
    if (tb_.core_cycles() >= end)
      tb_.fail(std::string("AXI-Lite ") + (access_.write ? "write " : "read ") + hex(access_.address, 4) +
               " got no response");
    tb_.step();
  }
  return access_;
}

inline uint32_t AxilDriver::write32(uint32_t address, uint32_t data, uint32_t strobe) {
  issue_write(address, data, strobe);
  const AxilAccess& done = wait();
  return done.aborted ? kAborted : done.response;
}

inline uint32_t AxilDriver::read32(uint32_t address, uint32_t* response) {
  issue_read(address);
  const AxilAccess& done = wait();
  if (response) *response = done.aborted ? kAborted : done.response;
  return done.read_data;
}

inline void AxilDriver::write_ok(uint32_t address, uint32_t data) {
  uint32_t response = write32(address, data);
  if (response != 0) tb_.fail("write " + hex(address, 4) + " = " + hex(data) + " answered " + std::to_string(response));
}

inline uint32_t AxilDriver::read_ok(uint32_t address) {
  uint32_t response = 0;
  uint32_t data = read32(address, &response);
  if (response != 0) tb_.fail("read " + hex(address, 4) + " answered " + std::to_string(response));
  return data;
}

inline uint64_t AxilDriver::read64_ok(uint32_t low_address) {
  uint64_t low = read_ok(low_address);
  uint64_t high = read_ok(low_address + 4);
  return high << 32 | low;
}

inline void AxilDriver::before_edge(Tb& tb) {
  if (detached_) return;
  Vmsl_top* top = tb.pins();

  // A core reset abandons the access in flight
  if (tb.core_in_reset()) {
    if (access_.active) {
      access_.active = false;
      access_.aborted = true;
    }
    b_pending_ = false;
    r_pending_ = false;
    return;
  }

  // Response payload must hold while valid waits for ready
  if (b_pending_ && top->s_axil_bvalid_o && top->s_axil_bresp_o != b_seen_)
    tb.error("s_axil_bresp_o changed while bvalid waited for bready");
  if (r_pending_ && top->s_axil_rvalid_o && (top->s_axil_rresp_o != r_seen_resp_ || top->s_axil_rdata_o != r_seen_data_))
    tb.error("s_axil_rdata_o/rresp changed while rvalid waited for rready");
  if (b_pending_ && !top->s_axil_bvalid_o) tb.error("s_axil_bvalid_o dropped before bready");
  if (r_pending_ && !top->s_axil_rvalid_o) tb.error("s_axil_rvalid_o dropped before rready");
  b_pending_ = top->s_axil_bvalid_o && !top->s_axil_bready_i;
  r_pending_ = top->s_axil_rvalid_o && !top->s_axil_rready_i;
  b_seen_ = top->s_axil_bresp_o;
  r_seen_resp_ = top->s_axil_rresp_o;
  r_seen_data_ = top->s_axil_rdata_o;

  // Handshakes at this edge
  bool expect_b = access_.active && access_.write && access_.address_done && access_.data_done;
  bool expect_r = access_.active && !access_.write && access_.address_done;
  if (top->s_axil_bvalid_o && !expect_b) tb.error("s_axil_bvalid_o without an accepted write");
  if (top->s_axil_rvalid_o && !expect_r) tb.error("s_axil_rvalid_o without an accepted read");
  if (!access_.active) return;
  if (access_.write) {
    if (top->s_axil_bvalid_o && top->s_axil_bready_i && expect_b) {
      access_.response = top->s_axil_bresp_o;
      access_.done = true;
    }
    if (top->s_axil_awvalid_i && top->s_axil_awready_o) access_.address_done = true;
    if (top->s_axil_wvalid_i && top->s_axil_wready_o) access_.data_done = true;
  } else {
    if (top->s_axil_rvalid_o && top->s_axil_rready_i && expect_r) {
      access_.response = top->s_axil_rresp_o;
      access_.read_data = top->s_axil_rdata_o;
      access_.done = true;
    }
    if (top->s_axil_arvalid_i && top->s_axil_arready_o) access_.address_done = true;
  }
  if (access_.done) {
    access_.active = false;
    accesses_++;
  }
}

inline void AxilDriver::after_edge(Tb& tb) {
  if (detached_) return;
  bready_ = tb.rng().chance(ready_probability_);
  rready_ = tb.rng().chance(ready_probability_);
  drive();
}

inline void AxilDriver::drive() {
  Vmsl_top* top = tb_.pins();
  bool write = access_.active && access_.write;
  bool read = access_.active && !access_.write;
  top->s_axil_awvalid_i = write && !access_.address_done;
  top->s_axil_awaddr_i = access_.address;
  top->s_axil_awprot_i = 0;
  top->s_axil_wvalid_i = write && !access_.data_done;
  top->s_axil_wdata_i = access_.data;
  top->s_axil_wstrb_i = access_.strobe;
  top->s_axil_bready_i = bready_;
  top->s_axil_arvalid_i = read && !access_.address_done;
  top->s_axil_araddr_i = access_.address;
  top->s_axil_arprot_i = 0;
  top->s_axil_rready_i = rready_;
}

}  // namespace tb
