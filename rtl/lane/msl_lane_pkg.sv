// Types passed between the sequencer and the datapath of the lane
package msl_lane_pkg;
  import msl_pkg::*;

  localparam int unsigned WindowChips = 6;
  localparam int unsigned Inc3W = NcoW + 2;
  localparam int unsigned CycleDeltaW = 6;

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
    logic [3:0] spacing_before;
    logic [3:0] spacing_after;
    track_cfg_t cfg_after;
    logic cfg_changed;
    chan_t chan;
    gen_t gen;
    logic latch;
    logic [SampleInWordW-1:0] latch_sample;
    logic [15:0] latch_seq;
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

endpackage
