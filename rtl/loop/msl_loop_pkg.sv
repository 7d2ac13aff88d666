// Private types of the loop engine
package msl_loop_pkg;
  import msl_pkg::*;

  localparam int unsigned SumW = 24;
  localparam int unsigned EnvW = 20;
  localparam int unsigned PrevW = 10;
  localparam int unsigned CellW = 16;
  localparam int unsigned WideW = 26;
  localparam int unsigned TermW = 11;
  localparam int unsigned CountW = 5;
  localparam int unsigned GridW = 5;
  localparam int unsigned GainW = 15;
  localparam int unsigned DiscW = 16;
  localparam int unsigned FreqW = 32;
  localparam int unsigned StateW = 256;

  // Cycles from one grant to the next at the least, one slot of the datapath
  localparam int unsigned GrantInterval = 8;

  // Pipeline latencies in cycles. The discriminators, the filter and the divider check at
  // elaboration that their stages add up to theirs.
  localparam int unsigned RateMulLatency = 6;
  localparam int unsigned DividerLatency = 18;
  localparam int unsigned WindowLatency = 10;
  localparam int unsigned DiscLatency = 29;
  localparam int unsigned LockLatency = 3;
  localparam int unsigned FilterLatency = 15;

  // Cycles from the data stage to the loop stage
  localparam int unsigned DatapathLatency = WindowLatency + DiscLatency + LockLatency
      + FilterLatency;

  // The loop stage reads a channel's rate-table entry this many cycles ahead of its result
  localparam int unsigned RatesReadLead = 2;

  typedef logic signed [DiscW-1:0] disc_t;

  // Loop state of one channel, one RAM word
  typedef struct packed {
    logic [SumW-1:0] sum_early;
    logic [SumW-1:0] sum_late;
    logic signed [SumW-1:0] sum_i;
    logic signed [SumW-1:0] sum_q;
    logic window_complete;
    logic signed [PrevW-1:0] prev_i;
    logic signed [PrevW-1:0] prev_q;
    logic prev_valid;
    logic signed [CellW-1:0] cell_i;
    logic signed [CellW-1:0] cell_q;
    logic [WideW-1:0] cell_wide;
    logic cell_complete;
    logic signed [FreqW-1:0] doppler;
    logic [CountW-1:0] pll_count;
    logic [CountW-1:0] fll_count;
    logic [GridW-1:0] grid;
    logic [EpochCountW-1:0] last_epoch;
    logic [EpochCountW-1:0] entry_epoch;
  } loop_state_t;

  // Mode, lock and C/N0 flags of a channel
  typedef struct packed {
    loop_mode_e mode;
    logic pll_lock;
    logic fll_lock;
    logic wake;
    logic started;
    logic synced;
    logic mu_valid;
    logic [15:0] mu;
  } loop_flags_t;

  // Bit-sync report as stored in the channel RAM, without its armed flag
  typedef struct packed {
    logic [EpochCountW-1:0] epoch;
    logic [BitEdgeW-1:0] edge_pos;
  } sync_report_t;

  // Bit-sync report waiting to take effect
  typedef struct packed {
    logic armed;
    logic [EpochCountW-1:0] epoch;
    logic [BitEdgeW-1:0] edge_pos;
  } sync_arm_t;

  // Open-loop update waiting for its epoch
  typedef struct packed {
    rates_t rates;
    logic [EpochCountW-1:0] first_epoch;
  } armed_update_t;

  // Channel RAM word, one per channel
  typedef struct packed {
    armed_update_t update;
    loop_flags_t   flags;
    sync_report_t  sync;
  } chan_word_t;

  typedef enum logic [1:0] {
    FieldNone,
    FieldUpdate,
    FieldFlags,
    FieldSync
  } chan_field_e;

  typedef struct packed {
    logic [GainW-1:0] dll_gain;
    logic [GainW-1:0] pll_k1;
    logic [GainW-1:0] pll_k2;
    logic [GainW-1:0] fll_gain;
    logic assist;
    logic [15:0] handoff_start;
    logic [15:0] handoff_wake;
    logic [7:0] pll_threshold;
    logic [7:0] fll_threshold;
    logic [CountW-1:0] count;
    logic [2:0] cn0_shift;
  } profile_t;

  // Record and bit-sync report, held in the record ring until the loop stage
  typedef struct packed {
    epoch_rec_t rec;
    sync_arm_t  sync;
  } record_slot_t;

  // Loop-state fields that no stage after the window changes, held in the window ring
  typedef struct packed {
    logic [SumW-1:0] sum_early;
    logic [SumW-1:0] sum_late;
    logic signed [SumW-1:0] sum_i;
    logic signed [SumW-1:0] sum_q;
    logic window_complete;
    logic signed [CellW-1:0] cell_i;
    logic signed [CellW-1:0] cell_q;
    logic [WideW-1:0] cell_wide;
    logic cell_complete;
    logic [GridW-1:0] grid;
    logic [EpochCountW-1:0] last_epoch;
  } window_slot_t;

  // Register values taken with the record, held in the settings ring until the lock stage
  typedef struct packed {
    profile_t profile;
    logic signed [FreqW-1:0] if_freq;
    logic [FreqW-1:0] code_nominal;
    logic [NcoW-1:0] rate_k;
  } settings_t;

  // Ring outputs at the loop stage, the cycle after the datapath result
  typedef struct packed {
    record_slot_t record;
    window_slot_t window;
  } loop_late_t;

  // Record, loop state and settings as the engine hands them to the datapath
  typedef struct packed {
    epoch_rec_t rec;
    logic open;
    loop_state_t state;
    loop_flags_t flags;
    sync_arm_t sync;
    settings_t settings;
  } loop_in_t;

  // Loop-state fields that a section after the window still changes
  typedef struct packed {
    logic signed [PrevW-1:0] prev_i;
    logic signed [PrevW-1:0] prev_q;
    logic prev_valid;
    logic signed [FreqW-1:0] doppler;
    logic [CountW-1:0] pll_count;
    logic [CountW-1:0] fll_count;
    logic [EpochCountW-1:0] entry_epoch;
  } state_rest_t;

  // Window results that the lock stage reads
  typedef struct packed {
    logic [EpochCountW-1:0] epoch;
    logic open;
    loop_flags_t flags;
    logic first;
    logic sync_apply;
    logic [EpochCountW-1:0] gap;
    logic window_end;
  } loop_pass_t;

  // Window section
  typedef struct packed {
    iq_acc_t prompt;
    track_cfg_t cfg;
    logic cfg_changed;
    loop_state_t state;
    window_slot_t sums;
    state_rest_t rest;
    loop_pass_t pass;
    logic [16:0] sync_base;
    logic [EpochCountW-1:0] sync_offset;
    logic [17:0] grid_sum;
    logic [13:0] grid_quotient;
    logic [17:0] grid_twenty;
    logic [GridW-1:0] window_pos;
    logic restart;
    logic cell_end;
    logic cell_restart;
    logic drop_prev;
    logic [EnvW-1:0] early_i;
    logic [EnvW-1:0] early_q;
    logic [EnvW-1:0] late_i;
    logic [EnvW-1:0] late_q;
    logic [EnvW-1:0] early_env;
    logic [EnvW-1:0] late_env;
    logic signed [TermW-1:0] term_i;
    logic signed [TermW-1:0] term_q;
    logic [2*TermW-1:0] square_i;
    logic [2*TermW-1:0] square_q;
    logic [2*TermW-1:0] term_wide;
  } window_work_t;

  typedef struct packed {
    loop_pass_t pass;
    logic cell_end;
    window_slot_t sums;
    state_rest_t rest;
  } window_out_t;

  // Discriminator section
  typedef struct packed {
    loop_pass_t pass;
    state_rest_t rest;
    window_slot_t sums;
    logic nu_valid;
    logic cn0_valid;
    logic signed [PrevW-1:0] fll_i1;
    logic signed [PrevW-1:0] fll_q1;
    logic [SumW-1:0] fll_mask;
    logic [4:0] fll_shift;
    logic signed [PrevW-1:0] fll_i2;
    logic signed [PrevW-1:0] fll_q2;
    logic signed [2*PrevW-1:0] product_iq;
    logic signed [2*PrevW-1:0] product_qi;
    logic signed [2*PrevW-1:0] product_ii;
    logic signed [2*PrevW-1:0] product_qq;
    logic signed [2*PrevW:0] fll_cross;
    logic signed [2*PrevW:0] fll_dot;
    logic [2*PrevW:0] fll_cross_abs;
    logic [2*PrevW:0] fll_dot_abs;
    logic signed [31:0] dll_num;
    logic [31:0] dll_den;
    logic signed [31:0] pll_num;
    logic [31:0] pll_den;
    logic [SumW-1:0] abs_i;
    logic [SumW-1:0] abs_q;
    logic signed [31:0] fll_num;
    logic [31:0] fll_den;
    logic signed [31:0] cn0_num;
    logic [31:0] cn0_den;
    disc_t tau;
    disc_t phi;
    disc_t nu;
    disc_t cn0_ratio;
  } disc_work_t;

  typedef struct packed {
    loop_pass_t pass;
    state_rest_t rest;
    logic nu_valid;
    logic cn0_valid;
    disc_t tau;
    disc_t phi;
    disc_t nu;
    disc_t cn0_ratio;
  } disc_out_t;

  // Lock section
  typedef struct packed {
    disc_out_t disc;
    settings_t settings;
    loop_flags_t flags_next;
    loop_mode_e mode;
    logic update;
    logic loss;
    logic [EpochCountW-1:0] elapsed;
    logic [DiscW-1:0] phi_abs;
    logic [DiscW-1:0] nu_abs;
    logic signed [16:0] mu_step;
  } lock_work_t;

  typedef struct packed {
    settings_t settings;
    state_rest_t rest;
    loop_flags_t flags_next;
    loop_mode_e mode;
    logic [EpochCountW-1:0] epoch;
    logic sync_apply;
    logic update;
    logic nu_valid;
    logic loss;
    disc_t tau;
    disc_t phi;
    disc_t nu;
    disc_t cn0_ratio;
  } lock_out_t;

  // Filter section
  typedef struct packed {
    lock_out_t lock;
    logic signed [FreqW-1:0] doppler_mid;
    logic signed [FreqW-1:0] carrier_doppler;
    logic signed [FreqW-1:0] aid;
    logic [FreqW-1:0] code_base;
    logic [FreqW-1:0] code_freq;
    logic [FreqW-1:0] carr_freq;
    logic [NcoW-1:0] carr_inc;
  } filter_work_t;

  // Increment of a start or rescale, done by the datapath's rate multiplier in a free cycle
  typedef enum logic {
    RateForStart,
    RateForRescale
  } rate_owner_e;

  typedef struct packed {
    rate_owner_e owner;
    logic is_signed;
    logic scale;
    logic [FreqW-1:0] freq;
    logic [FreqW-1:0] rate_k;
  } rate_op_t;

  typedef struct packed {
    rate_owner_e owner;
    logic [NcoW-1:0] inc;
  } rate_result_t;

  // Datapath result at the loop stage
  typedef struct packed {
    state_rest_t rest;
    loop_flags_t flags_next;
    logic [EpochCountW-1:0] epoch;
    logic sync_apply;
    logic update;
    logic nu_valid;
    logic loss;
    disc_t tau;
    disc_t phi;
    disc_t nu;
    disc_t cn0_ratio;
    logic [FreqW-1:0] code_freq;
    logic [FreqW-1:0] carr_freq;
    rates_t rates;
  } loop_result_t;

  // x mod 20 for x below 2^18, as x - 20 * ((x * 52429) >> 20)
  localparam logic [15:0] GridReciprocal = 16'd52429;
  localparam int unsigned GridCells = 20;

  // Code aiding: Doppler (Q16.16 Hz) times 10894 / 2^32 gives 1/256 chip/s
  localparam logic [15:0] AidRatio = 16'd10894;

endpackage
