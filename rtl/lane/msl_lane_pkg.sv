// Types passed between the sequencer and the datapath of the lane
package msl_lane_pkg;
  import msl_pkg::*;

  localparam int unsigned WindowChips = 6;
  localparam int unsigned Inc3W = NcoW + 2;
  localparam int unsigned CycleDeltaW = 6;
  // Correlator spacing in sixteenths of a chip, SPACING_M1 + 1
  localparam int unsigned ChipSixteenths = 16;
  localparam int unsigned SpacingSixteenthsW = SpacingW + 1;

  // Sample phases are built per quarter word, from 0 to 3 increments plus a quarter offset
  localparam int unsigned QuarterSamples = 4;
  localparam int unsigned WordQuarters = SamplesPerWord / QuarterSamples;

  // Stage 1 registers: one word from the sequencer
  typedef struct packed {
    ring_word_t data;
    logic first;
    logic last;
    chip_t chip;
    logic [EpochCountW-1:0] epoch;
    logic bstart;
    logic boundary;
    logic wrap16;
    logic [NcoW-1:0] inc;
    logic [SpacingSixteenthsW-1:0] spacing_before;
    logic [SpacingSixteenthsW-1:0] spacing_after;
    track_cfg_t cfg_after;
    logic cfg_changed;
    chan_t chan;
    gen_t gen;
    logic latch;
    logic [LatchLowW-1:0] latch_low;
    latch_seq_t latch_seq;
    latch_id_t latch_id;
  } word_info_t;

  // Carrier NCO outputs of one word
  typedef struct packed {
    logic [SamplesPerWord-1:0][TrigW-1:0] octant;
    logic [SamplesPerWord-1:0][NcoW-1:0] sample_phase;
    logic [SamplesPerWord-1:0][CycleDeltaW-1:0] cycle_delta;
    logic [NcoW-1:0] word_cycles;
    logic [NcoW-1:0] word_inc;
  } carr_word_t;

  // Fields of the summed word that the write-back needs
  typedef struct packed {
    logic  last;
    chan_t chan;
    gen_t  gen;
    logic  early_ahead;
    logic  late_behind;
    logic  late_discard;
  } writeback_info_t;

  // Sequencer states
  typedef enum logic [1:0] {
    GenIdle,
    GenSlew,
    GenFetch,
    GenRun
  } code_gen_state_e;

  typedef enum logic [2:0] {
    FrontIdle,
    FrontPrep,
    FrontLoad,
    FrontRun,
    FrontFlush
  } lane_front_state_e;

  // Channel state the front keeps across the words of a job
  typedef struct packed {
    code_phase_t code_phase;
    logic [NcoW-1:0] code_inc;
    logic [NcoW-1:0] carr_phase;
    logic [NcoW-1:0] carr_inc;
    logic [NcoW-1:0] carr_cycles;
    logic [LfsrW-1:0] lfsr1;
    logic [LfsrW-1:0] lfsr2;
    logic prompt_behind;
    logic [EpochCountW-1:0] epoch_count;
    logic rates_pending;
    rates_t rates_next;
  } lane_front_state_t;

  // Tag that travels with a word through the datapath
  typedef struct packed {
    logic first;
    logic last;
    track_cfg_t cfg_after;
    logic cfg_changed;
    chan_t chan;
    gen_t gen;
  } lane_word_tag_t;

endpackage
