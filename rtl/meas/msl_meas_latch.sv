// Measurement latch sequence and its conversion across a sample-rate switch
//
// The latch sample starts at MEAS_FIRST and steps by the fractional period once the writer is
// LatchDistance samples past it. Every load or advance copies the period whole, and the next latch
// and its threshold are then prepared from the copy in 32-bit slices. A rate switch converts the
// running sum to the new time line. We also tell the lane whether the latch block is near enough to
// be offered, and under which latch id, which steps at every load and advance.
`include "msl_assert.svh"

module msl_meas_latch
  import msl_pkg::*;
  import msl_rs_pkg::rs_meas_t;
  import msl_rs_pkg::RsDeadShift;
  import msl_rs_pkg::RsDeadFracW;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  meas_cfg_t     cfg_i,
    input  logic          enable_set_i,
    input  rs_meas_t      rs_i,
    input  sample_index_t sample_index_i,
    output logic          latch_valid_o,
    output sample_index_t latch_sample_o,
    output sample_index_t latch_after_o,
    output latch_seq_t    latch_seq_o,
    output latch_id_t     latch_id_o,
    output logic          advance_o,
    output logic          busy_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned FracW = 16;
  localparam int unsigned BlockShift = $clog2(BlockSamples);
  localparam logic [WordW-1:0] LatchDistance = WordW'(LatchLeadSamples);

  // Latch sequence
  logic                          enabled_q;
  sample_index_t                 latch_q;
  logic          [    FracW-1:0] latch_frac_q;
  logic          [LatchSeqW-1:0] seq_q;
  latch_id_t                     id_q;
  latch_prep_e                   prep_q;
  logic                          armed_q;
  sample_index_t                 threshold_q;
  logic                          threshold_carry_q;
  logic          [      WordW:0] next_low_q;
  logic          [      WordW:0] next_middle_q;
  logic          [    FracW-1:0] next_high_q;
  logic                          compare_valid_q;
  logic                          high_greater_q;
  logic                          high_equal_q;
  logic                          low_reached_q;
  logic                          advance;
  logic                          converting;

  assign advance = enabled_q && armed_q && compare_valid_q && !converting
      && (high_greater_q || (high_equal_q && low_reached_q));

  // Rate switch latch conversion
  // S_new = 1,024 B + ((S - 1,024 B) x RS_RATIO >> 24) - D x 2^8, in 2^-16 sample over the
  // 80-bit running sum. When go rises we convert the current latch if it lies at or after
  // 1,024 B, and otherwise the next one once the latch advances, which can be long after the
  // commit, so B, RS_RATIO and D are kept from go. The steps take one 32-bit add each, and the
  // two partial products share one multiplier. The latch is not offered and does not advance
  // while a conversion runs, and the next latch is prepared again afterwards.
  localparam int unsigned BlockUpperW = SampleIndexW - BlockShift - BlockW;

  latch_conv_e                         conv_q;
  logic                                go_q;
  logic                                conv_request_q;
  logic                                conv_pending_q;
  logic                                new_period_q;
  block_t                              conv_block_q;
  logic        [            WordW-1:0] conv_ratio_q;
  logic        [            WordW-1:0] conv_dead_q;
  logic        [            WordW-1:0] conv_period_int_q;
  logic        [            FracW-1:0] conv_period_frac_q;
  logic                                conv_done;
  logic        [      BlockUpperW-1:0] base_upper_q;
  logic        [     SampleIndexW-1:0] base;
  logic        [          2*WordW-1:0] diff_q;
  logic        [              FracW:0] diff_top;
  logic                                carry_q;
  logic                                product_valid;
  logic        [          2*WordW-1:0] product;
  logic        [2*WordW-1:RsDeadShift] product_low_q;
  logic                                product_low_seen_q;
  logic        [          2*WordW-1:0] product_high_q;
  logic        [            WordW-1:0] sum_middle_q;
  logic        [            WordW-1:0] sum_high_q;
  logic        [            WordW-1:0] work_low_q;
  logic        [            WordW-1:0] work_middle_q;
  logic        [            FracW-1:0] work_high_q;
  logic                                floor_q;
  logic        [            WordW-1:0] index_block_low;
  logic        [            WordW-1:0] block_ahead;

  assign converting      = conv_q != ConvIdle;
  assign conv_done       = conv_q == ConvAddHigh;
  assign base            = {base_upper_q, conv_block_q, BlockShift'(0)};

  // The writer is within a few blocks of B at go, so B's upper bits are those of the writer's
  // block, corrected when the low 32 bits wrap between the two.
  assign index_block_low = sample_index_i[BlockShift+:WordW];
  assign block_ahead     = conv_block_q - index_block_low;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_q         <= ConvIdle;
      go_q           <= 1'b0;
      conv_request_q <= 1'b0;
      conv_pending_q <= 1'b0;
      new_period_q   <= 1'b0;
    end else begin
      go_q <= rs_i.go;
      if (enable_set_i) begin
        conv_q         <= ConvIdle;
        conv_request_q <= 1'b0;
        conv_pending_q <= 1'b0;
        new_period_q   <= 1'b0;
      end else begin
        // After the commit MEAS_PERIOD holds the new period.
        if (!rs_i.go) begin
          new_period_q <= 1'b0;
        end

        if ((rs_i.go && !go_q && enabled_q) || (advance && conv_pending_q)) begin
          conv_request_q <= 1'b1;
        end

        unique case (conv_q)
          ConvIdle: begin
            if (conv_request_q && !advance) begin
              conv_request_q <= 1'b0;
              conv_pending_q <= 1'b0;
              conv_q         <= ConvBase;
            end
          end
          // A latch before 1,024 B waits for the next advance.
          ConvDiffHigh: begin
            if (diff_top[FracW]) begin
              conv_pending_q <= 1'b1;
              conv_q         <= ConvIdle;
            end else begin
              conv_q <= ConvMulLow;
            end
          end
          ConvWait: begin
            if (product_valid && product_low_seen_q) begin
              conv_q <= ConvSumLow;
            end
          end
          ConvAddHigh: begin
            new_period_q <= rs_i.go;
            conv_q       <= ConvIdle;
          end
          default: conv_q <= latch_conv_e'(conv_q + 1'b1);
        endcase
      end
    end
  end

  assign diff_top = {1'b0, latch_q[2*WordW-1:WordW+FracW]} - {1'b0, base[2*WordW-1:WordW+FracW]}
      - (FracW + 1)'(carry_q);

  msl_mul32 u_conv_mul (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   ((conv_q == ConvMulLow) || (conv_q == ConvMulHigh)),
      .a_signed_i(1'b0),
      .a_i       ((conv_q == ConvMulHigh) ? diff_q[2*WordW-1:WordW] : diff_q[WordW-1:0]),
      .b_i       (conv_ratio_q),
      .valid_o   (product_valid),
      .product_o (product)
  );

  always_ff @(posedge clk_i) begin
    if (rs_i.go && !go_q) begin
      conv_block_q       <= rs_i.block;
      conv_ratio_q       <= rs_i.ratio;
      conv_dead_q        <= rs_i.dead;
      conv_period_int_q  <= rs_i.period_int;
      conv_period_frac_q <= rs_i.period_frac;
    end
  end

  // Carry_q holds the borrow of the subtractions and the carry of the additions.
  always_ff @(posedge clk_i) begin
    unique case (conv_q)
      ConvBase: begin
        base_upper_q <= sample_index_i[SampleIndexW-1-:BlockUpperW];
        if (!block_ahead[WordW-1] && (conv_block_q < index_block_low)) begin
          base_upper_q <= sample_index_i[SampleIndexW-1-:BlockUpperW] + 1'b1;
        end else if (block_ahead[WordW-1] && (conv_block_q > index_block_low)) begin
          base_upper_q <= sample_index_i[SampleIndexW-1-:BlockUpperW] - 1'b1;
        end
        product_low_seen_q <= 1'b0;
      end
      ConvDiffLow: begin
        {carry_q, diff_q[WordW-1:0]} <= {1'b0, latch_q[FracW-1:0], latch_frac_q}
            - {1'b0, base[FracW-1:0], FracW'(0)};
      end
      ConvDiffMiddle: begin
        {carry_q, diff_q[2*WordW-1:WordW]} <= {1'b0, latch_q[WordW+FracW-1:FracW]}
            - {1'b0, base[WordW+FracW-1:FracW]} - (WordW + 1)'(carry_q);
      end
      ConvWait: begin
        if (product_valid) begin
          product_low_seen_q <= 1'b1;
          if (product_low_seen_q) begin
            product_high_q <= product;
          end else begin
            product_low_q <= product[2*WordW-1:RsDeadShift];
          end
        end
      end
      ConvSumLow: begin
        {carry_q, sum_middle_q} <= {1'b0, product_low_q[2*WordW-1:WordW]}
            + {1'b0, product_high_q[WordW-1:0]};
      end
      ConvSumHigh: begin
        sum_high_q <= product_high_q[2*WordW-1:WordW] + WordW'(carry_q);
      end
      ConvDeadLow: begin
        {carry_q, work_low_q} <= {1'b0, sum_middle_q[RsDeadShift-1:0],
                                  product_low_q[WordW-1:RsDeadShift]}
            - {1'b0, conv_dead_q[WordW-RsDeadFracW-1:0], RsDeadFracW'(0)};
      end
      ConvDeadMiddle: begin
        {carry_q, work_middle_q} <= {1'b0, sum_high_q[RsDeadShift-1:0],
                                     sum_middle_q[WordW-1:RsDeadShift]}
            - (WordW + 1)'(conv_dead_q[WordW-1:WordW-RsDeadFracW]) - (WordW + 1)'(carry_q);
      end
      // A borrow out of the top means the dead interval reaches back before B.
      ConvDeadHigh: begin
        {floor_q, work_high_q} <= {1'b0, FracW'(sum_high_q[WordW-1:RsDeadShift])}
            - (FracW + 1)'(carry_q);
      end
      ConvAddLow: begin
        {carry_q, work_low_q} <= {1'b0, work_low_q} + {1'b0, base[FracW-1:0], FracW'(0)};
      end
      ConvAddMiddle: begin
        {carry_q, work_middle_q} <= {1'b0, work_middle_q} + {1'b0, base[WordW+FracW-1:FracW]}
            + (WordW + 1)'(carry_q);
      end
      default: ;
    endcase
  end

  // Period copy
  // A host write in the cycle of a load or advance is not taken, and a lone MEAS_PERIOD_INT write
  // holds the copy until its MEAS_PERIOD_FRAC write arrives. From a conversion to the commit the
  // new period is taken in place of MEAS_PERIOD, which still holds the old one.
  logic [WordW-1:0] period_int_q;
  logic [FracW-1:0] period_frac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_int_q  <= '0;
      period_frac_q <= '0;
    end else if (enable_set_i) begin
      period_int_q  <= cfg_i.period_int;
      period_frac_q <= cfg_i.period_frac;
    end else if (conv_done || (advance && new_period_q)) begin
      period_int_q  <= conv_period_int_q;
      period_frac_q <= conv_period_frac_q;
    end else if (advance && !cfg_i.period_held) begin
      period_int_q  <= cfg_i.period_int;
      period_frac_q <= cfg_i.period_frac;
    end
  end

  // The next latch and its threshold are prepared one 32-bit slice per cycle after every load or
  // advance, and the compare is held off until both are complete.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q    <= 1'b0;
      latch_q      <= '0;
      latch_frac_q <= '0;
      seq_q        <= '0;
      id_q         <= '0;
      prep_q       <= PrepIdle;
      armed_q      <= 1'b0;
    end else if (enable_set_i) begin
      enabled_q    <= 1'b1;
      latch_q      <= cfg_i.first;
      latch_frac_q <= '0;
      seq_q        <= '0;
      id_q         <= id_q + 1'b1;
      prep_q       <= PrepLow;
      armed_q      <= 1'b0;
    end else begin
      if (!cfg_i.enable) begin
        enabled_q <= 1'b0;
      end

      if (conv_done) begin
        latch_q <= {
          work_high_q + base[2*WordW-1:WordW+FracW] + FracW'(carry_q),
          work_middle_q,
          work_low_q[WordW-1:FracW]
        };
        latch_frac_q <= work_low_q[FracW-1:0];
        if (floor_q) begin
          latch_q      <= base;
          latch_frac_q <= '0;
        end
        prep_q  <= PrepLow;
        armed_q <= 1'b0;
      end else if (advance) begin
        latch_q      <= {next_high_q, next_middle_q[WordW-1:0], next_low_q[WordW-1:FracW]};
        latch_frac_q <= next_low_q[FracW-1:0];
        seq_q        <= seq_q + 1'b1;
        id_q         <= id_q + 1'b1;
        prep_q       <= PrepLow;
        armed_q      <= 1'b0;
      end else begin
        unique case (prep_q)
          PrepLow:    prep_q <= PrepMiddle;
          PrepMiddle: prep_q <= PrepHigh;
          PrepHigh: begin
            prep_q  <= PrepIdle;
            armed_q <= 1'b1;
          end
          default:    prep_q <= PrepIdle;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (prep_q)
      PrepLow: begin
        {threshold_carry_q, threshold_q[WordW-1:0]} <= {1'b0, latch_q[WordW-1:0]}
            + {1'b0, LatchDistance};
        next_low_q <= {1'b0, latch_q[FracW-1:0], latch_frac_q}
            + {1'b0, period_int_q[FracW-1:0], period_frac_q};
      end
      PrepMiddle: begin
        threshold_q[2*WordW-1:WordW] <= latch_q[2*WordW-1:WordW] + WordW'(threshold_carry_q);
        next_middle_q <= {1'b0, latch_q[WordW+FracW-1:FracW]}
            + (WordW + 1)'(period_int_q[WordW-1:FracW]) + (WordW + 1)'(next_low_q[WordW]);
      end
      PrepHigh: begin
        next_high_q <= latch_q[2*WordW-1:WordW+FracW] + FracW'(next_middle_q[WordW]);
      end
      default: ;
    endcase
  end

  // Writer position against the threshold, split into 32-bit halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      high_greater_q  <= 1'b0;
      high_equal_q    <= 1'b0;
      low_reached_q   <= 1'b0;
    end else begin
      compare_valid_q <= armed_q && !advance && !enable_set_i && !conv_done;
      high_greater_q  <= sample_index_i[2*WordW-1:WordW] > threshold_q[2*WordW-1:WordW];
      high_equal_q    <= sample_index_i[2*WordW-1:WordW] == threshold_q[2*WordW-1:WordW];
      low_reached_q   <= sample_index_i[WordW-1:0] >= threshold_q[WordW-1:0];
    end
  end

  // Nearness of the latch. The lane matches only the low 32 bits of the block number, so a
  // latch is offered only while its block lies between NearBehind blocks behind the writer and
  // 2^NearAheadW blocks ahead, far inside the 2^32-block alias distance. The block difference is
  // taken over two cycles in halves, and it restarts whenever the latch moves.
  localparam int unsigned BlockNumW = SampleIndexW - BlockShift;
  localparam int unsigned HalfW = BlockNumW / 2;
  localparam int unsigned NearAheadW = 26;
  localparam int unsigned NearBehind = 128;

  logic [            HalfW:0] near_low_q;
  logic [BlockNumW-HalfW-1:0] near_high_latch_q;
  logic [BlockNumW-HalfW-1:0] near_high_index_q;
  logic [BlockNumW-HalfW-1:0] near_high;
  logic                       near_stage_q;
  logic                       near_q;

  assign near_high = near_high_latch_q - near_high_index_q
      - (BlockNumW - HalfW)'(near_low_q[HalfW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_low_q        <= '0;
      near_high_latch_q <= '0;
      near_high_index_q <= '0;
      near_stage_q      <= 1'b0;
      near_q            <= 1'b0;
    end else if (enable_set_i || advance || conv_done) begin
      near_stage_q <= 1'b0;
      near_q       <= 1'b0;
    end else begin
      near_low_q <= {1'b0, latch_q[BlockShift+:HalfW]} - {1'b0, sample_index_i[BlockShift+:HalfW]};
      near_high_latch_q <= latch_q[SampleIndexW-1:BlockShift+HalfW];
      near_high_index_q <= sample_index_i[SampleIndexW-1:BlockShift+HalfW];
      near_stage_q <= 1'b1;
      if (near_stage_q) begin
        near_q <= ((near_high == '0) && (near_low_q[HalfW-1:NearAheadW] == '0))
            || ((near_high == '1) && (near_low_q[HalfW-1:0] >= HalfW'(2 ** HalfW - NearBehind)));
      end
    end
  end

  // Latch after the current one, taken whole once its three slices are ready
  sample_index_t after_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= '0;
    end else if (prep_q == PrepHigh) begin
      after_q <= {
        latch_q[2*WordW-1:WordW+FracW] + FracW'(next_middle_q[WordW]),
        next_middle_q[WordW-1:0],
        next_low_q[WordW-1:FracW]
      };
    end
  end

  assign latch_after_o  = after_q;
  assign latch_valid_o  = enabled_q && near_q && !converting;
  assign latch_sample_o = latch_q;
  assign latch_seq_o    = seq_q;
  assign latch_id_o     = id_q;
  assign advance_o      = advance;

  // Work inside the latch sequence
  // The nearness pipeline restarts at every load or advance and needs three edges to settle.
  // A latch switched off also needs an edge.
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  logic [SettleW-1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (enable_set_i || advance) begin
      settle_q <= SettleW'(SettleCycles);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign busy_o = (prep_q != PrepIdle) || (settle_q != '0) || advance
      || (enabled_q && !cfg_i.enable) || converting || conv_request_q;

  // Assertions
  `MSL_ASSERT(ConvDifferenceFits,
              conv_q == ConvDiffHigh && !diff_top[FracW] |-> diff_top[FracW-1:0] == '0, clk_i,
              rst_ni)
  `MSL_ASSERT(PeriodLegal, enabled_q |-> period_int_q >= MinLatchPeriod, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(ControlKnown, {enable_set_i, rs_i.go}, clk_i, rst_ni)

endmodule
