// Private constants of the propagation and rescale unit
package msl_sched_prop_pkg;
  import msl_pkg::*;

  localparam int unsigned PropBlockShift = $clog2(BlockSamples);
  localparam int unsigned PropIncLowW = PhaseFracW - PropBlockShift;

  // Must match Latency of msl_mul32, which the unit checks in simulation
  localparam int unsigned PropMulLatency = 6;

  // Skipped whole chips of a wake stay below 2^35, one quotient bit per cycle
  localparam int unsigned PropDividendW = 35;
  localparam int unsigned PropDivSteps = 1;
  localparam int unsigned PropDivCycles = (PropDividendW + PropDivSteps - 1) / PropDivSteps;

endpackage
