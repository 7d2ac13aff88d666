// AXI outputs must be low in core reset and no transfer may happen in the first cycle after it
#pragma once

#include "tb.h"

namespace tb {

class ResetMonitor : public Agent {
 public:
  explicit ResetMonitor(Tb& tb) { tb.add_core_agent(this); }

  void before_edge(Tb& tb) override {
    Vmsl_top* top = tb.pins();
    bool in_reset = tb.core_in_reset();

    // Verilator models an asynchronous reset only at its edge, so a flop whose random initial
    // reset net already reads 0 holds its random value until the first clock edge in reset.
    // Silicon holds it reset at once; we start checking after that first edge of power-on.
    if (in_reset && !power_on_edge_seen_) {
      power_on_edge_seen_ = true;
      was_in_reset_ = true;
      return;
    }

    if (in_reset) {
      if (top->s_axil_awready_o || top->s_axil_wready_o || top->s_axil_bvalid_o || top->s_axil_arready_o ||
          top->s_axil_rvalid_o || top->m_axi_awvalid_o || top->m_axi_wvalid_o || top->m_axi_bready_o)
        tb.error("AXI handshake output high during core reset");
      if (top->irq_o) tb.error("irq_o high during core reset");
    } else if (was_in_reset_) {
      // First rising edge after the release
      if ((top->s_axil_awvalid_i && top->s_axil_awready_o) || (top->s_axil_wvalid_i && top->s_axil_wready_o) ||
          (top->s_axil_arvalid_i && top->s_axil_arready_o) || top->m_axi_awvalid_o || top->m_axi_wvalid_o)
        tb.error("AXI transfer in the first cycle after core reset");
      first_cycles_checked_++;
    }
    was_in_reset_ = in_reset;
  }

  uint64_t first_cycles_checked() const { return first_cycles_checked_; }

 private:
  bool was_in_reset_ = true;
  bool power_on_edge_seen_ = false;
  uint64_t first_cycles_checked_ = 0;
};

}  // namespace tb
