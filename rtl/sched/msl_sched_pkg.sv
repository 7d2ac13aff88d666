// Scheduler constants and states
package msl_sched_pkg;

  // Cycles from the channel flops to the pick tree's winner
  localparam int unsigned PickLatency = 4;

  // Job register
  typedef enum logic [1:0] {
    JobEmpty = 2'd0,
    JobRead  = 2'd1,
    JobWait  = 2'd2,
    JobFull  = 2'd3
  } job_state_e;

endpackage
