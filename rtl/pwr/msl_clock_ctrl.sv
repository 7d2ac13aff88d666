// Core clocks and reset
//
// We synchronize the core reset and hold the clock gates of the units that msl_top clocks from
// outside. Each unit's request is formed here from the events that reach it in the same cycle,
// handed to the power controller, and the enable that comes back opens the unit's gate. The
// other small pieces of logic between units (the idle level for the sequencer, the ring write
// enable, the end of a channel start) sit here as well, so msl_top holds only connections.
`include "msl_assert.svh"

module msl_clock_ctrl
  import msl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             test_mode_i,
    output logic                             rst_no,
    // Requests the units form themselves
    input  logic                             ring_req_i,
    input  logic                             fe_stats_req_i,
    input  logic                             sched_req_i,
    input  logic                             acq_req_i,
    input  logic                             host_chan_req_i,
    // Events and busy levels behind the gates
    input  logic                             job_valid_i,
    input  logic                             lane_busy_i,
    input  logic                             lane_cm_req_i,
    input  logic                             rec_valid_i,
    input  logic                             start_valid_i,
    input  logic                             ol_valid_i,
    input  logic                             open_loop_valid_i,
    input  logic                             rescale_valid_i,
    input  logic                             rs_commit_i,
    input  logic                             loop_busy_i,
    input  logic                             loop_out_valid_i,
    input  logic                             bit_sync_valid_i,
    input  logic                             data_busy_i,
    input  logic                             data_valid_i,
    input  logic                             nav_valid_i,
    input  logic                             word_strobe_i,
    input  sample_index_t                    sample_index_i,
    input  logic                             slot_valid_i,
    input  logic                             meas_enable_set_i,
    input  logic                             rs_meas_go_i,
    input  logic                             meas_near_i,
    input  logic                             meas_wake_busy_i,
    input  logic                             meas_busy_i,
    input  logic                             meas_rec_valid_i,
    input  logic                             dma_busy_i,
    input  logic                             loop_reg_req_i,
    input  logic                             data_reg_req_i,
    // Power controller
    output logic          [NumPwrCounts-1:1] clk_req_o,
    input  logic          [NumPwrCounts-1:1] clk_en_i,
    input  logic                             clk_force_i,
    input  mem_sleep_t                       mem_sleep_i,
    input  mem_awake_t                       mem_settled_i,
    input  logic                             ring_write_hold_i,
    output logic                             ring_write_enable_o,
    output logic                             units_idle_o,
    // Gated clocks
    output logic                             ring_clk_o,
    output logic                             fe_stats_clk_o,
    output logic                             sched_clk_o,
    output logic                             lane_clk_o,
    output logic                             loop_clk_o,
    output logic                             data_clk_o,
    output logic                             meas_clk_o,
    output logic                             dma_clk_o,
    // Channel start
    input  logic                             sched_cmd_valid_i,
    input  logic                             sched_cmd_ready_i,
    output logic                             start_done_o
);

  // Core reset
  msl_sync_reset u_core_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_no)
  );

  // Memory wake windows
  // A unit whose memories wake is clocked until the power controller reports its group
  // settled, so that the wake counters in the RAM wrappers run down in step with the core.
  logic track_waking;
  logic acq_waking;

  assign track_waking = !mem_sleep_i.track && !mem_settled_i.track;
  assign acq_waking   = !mem_sleep_i.acq && !mem_settled_i.acq;

  // Measurement wake at every block start
  // The latch watch runs behind the measurement gate, so the gate opens at the first word of
  // every block to let it see the writer move.
  logic block_first_word;

  assign block_first_word = word_strobe_i && (sample_index_i[SampleInWordW+:WordInBlockW] == '0);

  // Clock requests
  assign clk_req_o[PwrLane] = job_valid_i | lane_busy_i | lane_cm_req_i | track_waking;
  assign clk_req_o[PwrAcq] = acq_req_i | acq_waking;
  assign clk_req_o[PwrLoop] = loop_busy_i | rec_valid_i | start_valid_i | ol_valid_i
      | open_loop_valid_i | bit_sync_valid_i | loop_reg_req_i | rescale_valid_i
      | rs_commit_i | track_waking;
  assign clk_req_o[PwrData] = data_busy_i | loop_out_valid_i | data_reg_req_i | track_waking;
  assign clk_req_o[PwrMeas] = meas_busy_i | meas_near_i | meas_wake_busy_i | block_first_word
      | slot_valid_i | data_valid_i | meas_enable_set_i | rs_meas_go_i | track_waking;
  assign clk_req_o[PwrDma] = dma_busy_i | data_valid_i | meas_rec_valid_i | nav_valid_i;
  assign clk_req_o[PwrSched] = sched_req_i;
  assign clk_req_o[PwrRing] = ring_req_i;
  assign clk_req_o[PwrFeCore] = fe_stats_req_i;
  assign clk_req_o[PwrHostChan] = host_chan_req_i;

  // Work still inside the tracking path, for the sequencer's entry to OFF
  assign units_idle_o = !(job_valid_i | lane_busy_i | loop_busy_i | data_busy_i | meas_busy_i
      | dma_busy_i);

  assign ring_write_enable_o = !ring_write_hold_i;

  // A start is done when the scheduler takes or refuses its Init command
  assign start_done_o = sched_cmd_valid_i && sched_cmd_ready_i;

  // The writer's block position and the ring group's wake are read elsewhere
  logic unused_inputs;

  assign unused_inputs = ^{
          sample_index_i[SampleIndexW-1:SampleInWordW+WordInBlockW],
          sample_index_i[SampleInWordW-1:0],
          mem_sleep_i.ring,
          mem_settled_i.ring
      };

  // Clock gates
  // The power controller opens every gate while the core is in reset, so that the checkers see
  // the reset at a clock edge. Verilator does not abort a pending |=> attempt at a disable that
  // comes and goes between two edges of a stopped clock.
  msl_clock_gate u_ring_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en_i[PwrRing]),
      .test_mode_i(test_mode_i),
      .clk_o      (ring_clk_o)
  );

  msl_clock_gate u_fe_stats_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en_i[PwrFeCore]),
      .test_mode_i(test_mode_i),
      .clk_o      (fe_stats_clk_o)
  );

  msl_clock_gate u_sched_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en_i[PwrSched]),
      .test_mode_i(test_mode_i),
      .clk_o      (sched_clk_o)
  );

  msl_clock_gate u_lane_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en_i[PwrLane]),
      .test_mode_i(test_mode_i),
      .clk_o      (lane_clk_o)
  );

  msl_clock_gate u_loop_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en_i[PwrLoop]),
      .test_mode_i(test_mode_i),
      .clk_o      (loop_clk_o)
  );

  msl_clock_gate u_data_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en_i[PwrData]),
      .test_mode_i(test_mode_i),
      .clk_o      (data_clk_o)
  );

  msl_clock_gate u_meas_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en_i[PwrMeas]),
      .test_mode_i(test_mode_i),
      .clk_o      (meas_clk_o)
  );

  msl_clock_gate u_dma_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en_i[PwrDma]),
      .test_mode_i(test_mode_i),
      .clk_o      (dma_clk_o)
  );

  // Gate enables
  `MSL_ASSERT(GateOpenOnRequest, (clk_req_o & ~clk_en_i) == '0, clk_i, rst_no)
  `MSL_ASSERT(GateShutWithoutRequest, (clk_en_i & ~clk_req_o) == '0 || clk_force_i, clk_i, rst_no)

  // Reset synchronizer
  // Between the release of the pin and the release of the core, the power controller must keep
  // every gate open, so that the gated units see their reset end on a clock edge.
  `MSL_ASSERT(CoreResetTwoEdgesLate, $rose(rst_ni) && !test_mode_i |-> !rst_no ##1 !rst_no, clk_i,
              1'b1)
  `MSL_ASSERT(CoreReleaseHeld, $rose(rst_no) && !test_mode_i |-> $past(rst_ni, 2), clk_i, 1'b1)
  `MSL_ASSERT(GatesOpenInReset, !rst_no && !test_mode_i |-> (clk_en_i == '1) && clk_force_i, clk_i,
              rst_ni)

endmodule
