// Power controller
//
// The sequencer switches the front end off between on intervals and puts the ring and tracking
// memories to sleep while it is off, and the register block holds the settings and the
// statistics. Clock enables leave here as each unit's request, opened by FORCE_CLOCKS and
// during the core reset. The sequencer, the registers and every counter run on gated clocks of
// their own, and only the core-cycle prescaler sees every edge.
`include "msl_assert.svh"

module msl_pwr
  import msl_pkg::*;
  import msl_pwr_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             test_mode_i,
    // Unit register port
    input  logic                             reg_req_valid_i,
    input  unit_reg_req_t                    reg_req_i,
    output logic                             reg_rsp_valid_o,
    output unit_reg_rsp_t                    reg_rsp_o,
    // Writer, front end and measurement latch
    input  block_t                           write_block_i,
    input  logic                             fe_enable_cfg_i,
    output logic                             fe_enable_o,
    input  logic                             meas_enable_i,
    input  sample_index_t                    latch_sample_i,
    input  sample_index_t                    latch_after_i,
    // Acquisition and rate switch
    input  logic                             acq_busy_i,
    input  logic                             acq_access_i,
    input  logic                             rs_armed_i,
    // Scheduler
    output pwr_sched_t                       sched_o,
    input  logic                             sched_asleep_i,
    input  logic                             units_idle_i,
    input  logic                             sched_prop_done_i,
    input  logic                             sched_ring_wake_i,
    // Clock enables
    input  logic          [NumPwrCounts-1:1] clk_req_i,
    output logic          [NumPwrCounts-1:1] clk_en_o,
    output logic                             clk_force_o,
    output logic                             force_clocks_o,
    // Memories and host wake
    output mem_sleep_t                       mem_sleep_o,
    output mem_awake_t                       mem_settled_o,
    input  logic                             mem_wake_req_i,
    output logic                             mem_awake_o,
    output logic                             ring_write_hold_o,
    // Status
    output logic                             wake_irq_o,
    output logic                             on_o
);

  pwr_cfg_t   cfg;
  logic       duty_set;
  pwr_state_e state;
  block_t     off_block;
  block_t     wake_block;

  msl_pwr_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_mode_i  (test_mode_i),
      .req_valid_i  (reg_req_valid_i),
      .req_i        (reg_req_i),
      .rsp_valid_o  (reg_rsp_valid_o),
      .rsp_o        (reg_rsp_o),
      .cfg_o        (cfg),
      .duty_set_o   (duty_set),
      .state_i      (state),
      .off_block_i  (off_block),
      .wake_block_i (wake_block),
      .clk_en_i     (clk_en_o),
      .fe_enable_i  (fe_enable_o),
      .write_block_i(write_block_i)
  );

  msl_pwr_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_mode_i      (test_mode_i),
      .cfg_i            (cfg),
      .duty_set_i       (duty_set),
      .write_block_i    (write_block_i),
      .fe_enable_cfg_i  (fe_enable_cfg_i),
      .meas_enable_i    (meas_enable_i),
      .latch_sample_i   (latch_sample_i),
      .latch_after_i    (latch_after_i),
      .acq_busy_i       (acq_busy_i),
      .acq_access_i     (acq_access_i),
      .rs_armed_i       (rs_armed_i),
      .sched_asleep_i   (sched_asleep_i),
      .units_idle_i     (units_idle_i),
      .sched_prop_done_i(sched_prop_done_i),
      .sched_ring_wake_i(sched_ring_wake_i),
      .mem_wake_req_i   (mem_wake_req_i),
      .state_o          (state),
      .off_block_o      (off_block),
      .wake_block_o     (wake_block),
      .fe_enable_o      (fe_enable_o),
      .sched_o          (sched_o),
      .mem_sleep_o      (mem_sleep_o),
      .mem_settled_o    (mem_settled_o),
      .mem_awake_o      (mem_awake_o),
      .ring_write_hold_o(ring_write_hold_o),
      .wake_irq_o       (wake_irq_o),
      .on_o             (on_o)
  );

  // Clock enables stay open in reset so that every unit's checkers see the reset at an edge. Units
  // that form their own enable and have no counter take the same level.
  assign clk_force_o    = cfg.force_clocks || !rst_ni;
  assign clk_en_o       = clk_req_i | {(NumPwrCounts - 1) {clk_force_o}};
  assign force_clocks_o = cfg.force_clocks;

`ifndef SYNTHESIS
  // No wake grant, and no propagation, before MemWakeCycles have passed
  `MSL_ASSERT(HostWakeAfterTrackSettles, mem_awake_o |-> mem_settled_o.track, clk_i, rst_ni)
  `MSL_ASSERT(HostWakeAfterAcqSettles, mem_awake_o && (state != PwrOn) |-> mem_settled_o.acq,
              clk_i, rst_ni)
  `MSL_ASSERT(PropagateAfterMemoriesSettle,
              sched_o.propagate |-> mem_settled_o.track && mem_settled_o.ring, clk_i, rst_ni)

  // The front end is held off only in SLEEP and OFF
  `MSL_ASSERT(FrontEndOffOnlyAsleep, !fe_enable_o && $past(fe_enable_cfg_i) && $past(rst_ni)
                                     |-> state inside {PwrSleep, PwrOff}, clk_i, rst_ni)
  `MSL_ASSERT(FrontEndOffAtSleep, state == PwrSleep && $past(state) == PwrOn |-> !fe_enable_o,
              clk_i, rst_ni)

  // Legal transitions
  `MSL_ASSERT(FromOn, state == PwrOn |=> state inside {PwrOn, PwrSleep}, clk_i, rst_ni)
  `MSL_ASSERT(FromSleep, state == PwrSleep |=> state inside {PwrSleep, PwrOff}, clk_i, rst_ni)
  `MSL_ASSERT(FromOff, state == PwrOff |=> state inside {PwrOff, PwrWake}, clk_i, rst_ni)
  `MSL_ASSERT(FromWake, state == PwrWake |=> state inside {PwrWake, PwrOn}, clk_i, rst_ni)

  `MSL_ASSERT(SchedSleepOutsideOn, sched_o.sleep == (state != PwrOn), clk_i, rst_ni)
  `MSL_ASSERT(SchedPropagateInWake, sched_o.propagate == (state == PwrWake), clk_i, rst_ni)
  `MSL_ASSERT(WakeIrqLeavesWake, wake_irq_o |-> $past(state) == PwrWake && state == PwrOn, clk_i,
              rst_ni)
  `MSL_ASSERT_KNOWN(RequestKnown, reg_req_valid_i, clk_i, rst_ni)
`endif

endmodule
