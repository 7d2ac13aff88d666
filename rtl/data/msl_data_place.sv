// Front stages of the data-extraction step: read, select, position and divide
//
// The record and its channel's state word enter one cycle after the RAM read. We decide whether
// the stored state belongs to this run, take the epoch distance, add it to the position within
// the bit and split the sum by 20 into the new position and the number of bits passed. Every
// result leaves from the fourth stage's flops.
`include "msl_assert.svh"

module msl_data_place
  import msl_pkg::*;
  import msl_data_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Record read this cycle
    input  logic                       read_valid_i,
    input  logic                       read_early_i,
    input  logic                       read_enable_i,
    input  epoch_out_t                 read_rec_i,
    // State word and live flag of the record in the select stage
    input  logic       [StateRamW-1:0] rdata_i,
    output chan_t                      select_chan_o,
    input  logic                       select_live_i,
    // Record placed within its bit
    output logic                       place_valid_o,
    output logic                       place_early_o,
    output logic                       place_enable_o,
    output epoch_out_t                 place_rec_o,
    output state_t                     place_state_o,
    output logic                       place_fresh_o,
    output logic                       place_synced_o,
    output logic       [PositionW-1:0] place_position_o,
    output logic       [PositionW-1:0] place_epoch_mod_o,
    output logic       [QuotientW-1:0] place_quotient_o,
    output logic                       place_new_bit_o,
    output logic                       place_contiguous_o,
    output logic                       place_big_gap_o,
    output logic                       place_next_epoch_o
);

  localparam logic [PositionW-1:0] LastEpoch = PositionW'(BitEpochs - 1);
  localparam logic [DistanceW-1:0] ContigMax = DistanceW'(BitEpochs);
  localparam int unsigned XW = DistanceW + 1;
  localparam logic [XW-1:0] NewBitMin = XW'(BitEpochs);
  // x * 3277 >> 16 equals x / 20 for x up to 16,379. The quotient is used only below the gap
  // limit, where x stays under GapLimit + BitEpochs and fits QuotientInW bits.
  localparam int unsigned ProductW = 32;
  localparam logic [ProductW-1:0] InverseTwenty = 32'd3277;
  localparam int unsigned InverseShift = 16;
  localparam int unsigned QuotientInW = $clog2(32'(GapLimit) + BitEpochs);

  // Read to select
  logic       s1_valid_q;
  logic       s1_early_q;
  logic       s1_enable_q;
  epoch_out_t s1_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= read_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      s1_early_q  <= read_early_i;
      s1_enable_q <= read_enable_i;
      s1_rec_q    <= read_rec_i;
    end
  end

  assign select_chan_o = s1_rec_q.rec.chan;

  // Select: fresh state, distance and the digits of n
  state_t stored;
  bits_t  stored_bits;
  logic   same_run;
  logic   lock_loss;

  assign stored      = state_t'(rdata_i[StateW-1:0]);
  assign stored_bits = bits_t'(stored.body);
  assign same_run    = select_live_i && (stored.gen == s1_rec_q.rec.gen);
  assign lock_loss   = same_run && stored.lock && !s1_rec_q.loop.lock;

  logic                       s2_valid_q;
  logic                       s2_early_q;
  logic                       s2_enable_q;
  epoch_out_t                 s2_rec_q;
  state_t                     s2_state_q;
  logic                       s2_fresh_q;
  logic                       s2_synced_q;
  logic       [DistanceW-1:0] s2_distance_q;
  logic       [          5:0] s2_epoch_digits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_early_q        <= s1_early_q;
      s2_enable_q       <= s1_enable_q;
      s2_rec_q          <= s1_rec_q;
      s2_state_q        <= stored;
      s2_fresh_q        <= !same_run || lock_loss;
      s2_synced_q       <= same_run && stored.bit_sync && (stored_bits.frame == FrameSynced);
      s2_distance_q     <= s1_rec_q.rec.epoch - stored.epoch;
      s2_epoch_digits_q <= digit_sum({1'b0, s1_rec_q.rec.epoch});
    end
  end

  // Position: x = position + d
  logic [XW-1:0] x_sum;

  assign x_sum = XW'(s2_state_q.position) + XW'(s2_distance_q);

  logic                       s3_valid_q;
  logic                       s3_early_q;
  logic                       s3_enable_q;
  epoch_out_t                 s3_rec_q;
  state_t                     s3_state_q;
  logic                       s3_fresh_q;
  logic                       s3_synced_q;
  logic       [DistanceW-1:0] s3_distance_q;
  logic       [       XW-1:0] s3_x_q;
  logic       [          5:0] s3_x_digits_q;
  logic       [PositionW-1:0] s3_epoch_mod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_early_q     <= s2_early_q;
      s3_enable_q    <= s2_enable_q;
      s3_rec_q       <= s2_rec_q;
      s3_state_q     <= s2_state_q;
      s3_fresh_q     <= s2_fresh_q;
      s3_synced_q    <= s2_synced_q;
      s3_distance_q  <= s2_distance_q;
      s3_x_q         <= x_sum;
      s3_x_digits_q  <= digit_sum(x_sum);
      s3_epoch_mod_q <= mod20(s2_epoch_digits_q, s2_rec_q.rec.epoch[1:0]);
    end
  end

  // Divide: remainder and quotient by 20, bit-edge flags
  logic [ProductW-1:0] quotient_product;

  assign quotient_product = ProductW'(s3_x_q[QuotientInW-1:0]) * InverseTwenty;

  logic                       s4_valid_q;
  logic                       s4_early_q;
  logic                       s4_enable_q;
  epoch_out_t                 s4_rec_q;
  state_t                     s4_state_q;
  logic                       s4_fresh_q;
  logic                       s4_synced_q;
  logic       [PositionW-1:0] s4_position_q;
  logic       [PositionW-1:0] s4_epoch_mod_q;
  logic       [QuotientW-1:0] s4_quotient_q;
  logic                       s4_new_bit_q;
  logic                       s4_contiguous_q;
  logic                       s4_big_gap_q;
  logic                       s4_next_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_early_q      <= s3_early_q;
      s4_enable_q     <= s3_enable_q;
      s4_rec_q        <= s3_rec_q;
      s4_state_q      <= s3_state_q;
      s4_fresh_q      <= s3_fresh_q;
      s4_synced_q     <= s3_synced_q;
      s4_position_q   <= s3_fresh_q ? s3_epoch_mod_q : mod20(s3_x_digits_q, s3_x_q[1:0]);
      s4_epoch_mod_q  <= s3_epoch_mod_q;
      s4_quotient_q   <= quotient_product[InverseShift+:QuotientW];
      s4_new_bit_q    <= s3_x_q >= NewBitMin;
      s4_contiguous_q <= (s3_state_q.position == LastEpoch) && (s3_distance_q <= ContigMax);
      s4_big_gap_q    <= s3_distance_q >= GapLimit;
      s4_next_epoch_q <= s3_distance_q == DistanceW'(1);
    end
  end

  assign place_valid_o      = s4_valid_q;
  assign place_early_o      = s4_early_q;
  assign place_enable_o     = s4_enable_q;
  assign place_rec_o        = s4_rec_q;
  assign place_state_o      = s4_state_q;
  assign place_fresh_o      = s4_fresh_q;
  assign place_synced_o     = s4_synced_q;
  assign place_position_o   = s4_position_q;
  assign place_epoch_mod_o  = s4_epoch_mod_q;
  assign place_quotient_o   = s4_quotient_q;
  assign place_new_bit_o    = s4_new_bit_q;
  assign place_contiguous_o = s4_contiguous_q;
  assign place_big_gap_o    = s4_big_gap_q;
  assign place_next_epoch_o = s4_next_epoch_q;

  // Spare RAM bits and the fields of the stored state that only later stages read
  logic unused_fields;

  assign unused_fields = ^{rdata_i[StateRamW-1:StateW], stored_bits, quotient_product};

  // Assertions
  `MSL_ASSERT(QuotientInRange, s4_valid_q && !s4_big_gap_q |-> s4_quotient_q <= QuotientW'(300),
              clk_i, rst_ni)
  `MSL_ASSERT(XFitsReciprocal,
              s3_valid_q && (s3_distance_q < GapLimit) |-> s3_x_q[XW-1:QuotientInW] == '0, clk_i,
              rst_ni)
  `MSL_ASSERT(EpochsMove, s2_valid_q && !s2_fresh_q |-> s2_distance_q != '0, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(ValidKnown, read_valid_i, clk_i, rst_ni)

endmodule
