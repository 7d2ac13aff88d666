// Private types of the propagation and rescale pipeline
package msl_sched_prop_pkg;
  import msl_pkg::*;

  localparam int unsigned PropBlockShift = $clog2(BlockSamples);
  localparam int unsigned PropIncLowW = PhaseFracW - PropBlockShift;
  localparam int unsigned PropMulLatency = 5;

  // Context fields that the pipeline never computes, held from request to response. A wake
  // writes the fields of a new start here, and rates holds the increments in force. A rescale
  // writes the fields it keeps, and rates holds rates_next as it came in.
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    prop_mode_e mode;
    rates_t rates;
    logic [LfsrW-1:0] lfsr1;
    logic [LfsrW-1:0] lfsr2;
    logic fresh;
    epl_acc_t acc;
    iq_acc_t early_dump;
    iq_acc_t prompt_dump;
    logic early_ahead;
    logic late_discard;
    logic rates_pending;
    track_cfg_t cfg;
    track_cfg_t dump_cfg;
    logic cfg_changed;
    logic dump_cfg_changed;
    logic latch_pending;
    logic latch_marker;
    logic dump_latch_marker;
    logic [ContextSpareW-1:0] spare;
  } prop_keep_t;

  // Request state read by both datapaths once the first products are out
  typedef struct packed {
    logic wake;
    logic advance;
    logic rates_pending;
    code_phase_t code_phase;
    logic [NcoW-1:0] carr_phase;
    logic [NcoW-1:0] carr_cycles;
    logic [EpochCountW-1:0] epoch_count;
    logic prompt_behind;
    logic late_behind;
    chip_t length;
    logic [RsDeadW-1:0] dead;
    logic [PropIncLowW-1:0] code_inc_low;
  } prop_state_t;

  // Rescale state waiting for the dead-interval products
  typedef struct packed {
    code_phase_t code_phase;
    logic [NcoW-1:0] carr_phase;
    logic [NcoW-1:0] carr_cycles;
    logic [EpochCountW-1:0] epoch_count;
    logic prompt_behind;
    logic late_behind;
    chip_t length;
    logic advance;
  } prop_rescale_state_t;

  // Wake results waiting for the quotient
  typedef struct packed {
    logic [PhaseFracW-1:0] code_frac;
    logic [NcoW-1:0] carr_phase;
    logic [NcoW-1:0] carr_cycles;
    logic [EpochCountW-1:0] epoch_count;
    logic boundary_carry;
  } prop_wake_result_t;

  // Rescale results waiting for the wake latency
  typedef struct packed {
    code_phase_t code_phase;
    logic [NcoW-1:0] carr_phase;
    logic [NcoW-1:0] carr_cycles;
    logic [EpochCountW-1:0] epoch_count;
    logic prompt_behind;
    logic late_behind;
    logic has_epoch;
  } prop_rescale_result_t;

endpackage
