// Front-end port: sample capture, formatting, pulse blanking and packing into ring words
//
// Samples are captured on the sample clock, formatted, paired and pushed through a 16-pair
// delay line while the blanking detector looks at the newest pairs, so a window that fires
// is marked before any of its pairs leaves the line. Pairs leaving the line are packed into
// ring words and written into the asynchronous FIFO, whose read side feeds the ring writer
// in the core domain.
`include "msl_assert.svh"

module msl_fe_port
  import msl_pkg::*;
  import msl_rs_pkg::*;
(
    input  logic                         fe_clk_i,
    input  logic                         fe_rst_ni,
    input  logic             [SlotW-1:0] fe_data_i,
    input  logic                         fe_valid_i,
    input  logic                         fe_blank_i,
    output logic                         fe_rate_switch_o,
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         test_mode_i,
    input  logic                         clk_force_i,
    output logic                         clk_en_o,
    input  fe_cfg_t                      cfg_i,
    output ring_word_write_t             word_o,
    output logic                         clearing_o,
    output logic                         clear_start_o,
    output logic             [     31:0] lost_count_o,
    input  rs_fe_arm_t                   rs_arm_i,
    output rs_event_e                    rs_event_o
);

  localparam int unsigned FifoDepth = 16;
  localparam int unsigned CfgW = $bits(fe_cfg_t);
  localparam int unsigned LineDepth = 16;
  localparam int unsigned PairMagW = 3;
  localparam int unsigned WindowSumW = 7;
  localparam int unsigned PairIndexW = $clog2(PairsPerWord);
  localparam int unsigned LostW = 32;
  localparam int unsigned DroppedW = $clog2(FifoDepth) + 2;
  // Accepted samples not yet pushed: half pair, delay line, packer and the word register
  localparam int unsigned InFlightMax = 1 + 2 * LineDepth + 2 * (PairsPerWord - 1) + SamplesPerWord;
  localparam int unsigned InFlightW = $clog2(InFlightMax + 1);
  localparam logic [PairIndexW-1:0] LastPair = PairIndexW'(PairsPerWord - 1);


  // Core-side clock gate
  // The core side is clocked only while the FIFO holds a word, a clear handshake runs or a
  // lost-count snapshot arrives, and only the synchronizers stay on the free-running clock. The
  // gate is also open in reset, so that the checkers on the gated clock see the reset.
  logic core_clk;
  logic core_clk_req;
  logic core_clk_en;

  assign core_clk_en = core_clk_req || clk_force_i || !rst_ni;
  assign clk_en_o    = core_clk_en;

  msl_clock_gate u_core_clock_gate (
      .clk_i      (clk_i),
      .en_i       (core_clk_en),
      .test_mode_i(test_mode_i),
      .clk_o      (core_clk)
  );

  // Sample-clock reset and configuration
  logic    fe_rst_n;
  fe_cfg_t cfg_fe;

  msl_sync_reset u_sync_fe_reset (
      .clk_i      (fe_clk_i),
      .rst_ni     (fe_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (fe_rst_n)
  );

  msl_sync_bit #(
      .WIDTH      (CfgW),
      .STAGES     (2),
      .RESET_VALUE('0)
  ) u_sync_cfg (
      .clk_i (fe_clk_i),
      .rst_ni(fe_rst_n),
      .d_i   (cfg_i),
      .q_o   (cfg_fe)
  );

  // FIFO write side
  // Every FIFO clear flushes the whole sample pipeline and restarts packing, parity and the
  // detector at the first sample after the clear.
  logic                        wr_valid;
  logic                        wr_ready;
  logic                        wr_clearing;
  logic         [DroppedW-1:0] wr_dropped;
  ring_word_t                  wr_word;

  // Pin capture
  logic                        capture_valid_q;
  logic                        capture_blank_q;
  sample_slot_t                capture_slot_q;

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      capture_valid_q <= 1'b0;
      capture_blank_q <= 1'b0;
      capture_slot_q  <= '0;
    end else begin
      capture_valid_q <= fe_valid_i;
      capture_blank_q <= fe_blank_i;
      capture_slot_q  <= fe_data_i;
    end
  end

  // Format, swap, inversion
  sample_fmt_e  format;
  logic         is_complex;
  logic         half_valid_q;
  logic         accept;
  sample_slot_t slot;

  assign format     = cfg_fe.format;
  // The reserved format 3 runs as the complex format, so only the upper bit is decoded
  assign is_complex = format[1];
  assign accept     = capture_valid_q && !wr_clearing;

  always_comb begin
    slot = capture_slot_q;
    if (format == FmtReal1) begin
      slot.i_mag = 1'b0;
    end
    if (!is_complex) begin
      slot.q_sign = 1'b0;
      slot.q_mag  = 1'b0;
    end
    if (is_complex && cfg_fe.iq_swap) begin
      slot = {
        capture_slot_q.q_sign, capture_slot_q.q_mag, capture_slot_q.i_sign, capture_slot_q.i_mag
      };
    end
    if (cfg_fe.spectral_inv) begin
      if (is_complex) begin
        slot.q_sign = !slot.q_sign;
      end else if (half_valid_q) begin
        slot.i_sign = !slot.i_sign;
      end
    end
  end

  // Pairing
  // Packing restarts on a pair boundary after every clear, so the second sample of a
  // pair is exactly the odd sample that real-format inversion negates.
  logic                        half_blank_q;
  sample_slot_t                half_slot_q;
  logic                        pair_done;
  sample_pair_t                pair_new;
  logic                        pair_new_blank;
  logic         [PairMagW-1:0] pair_new_mag;

  assign pair_done = accept && half_valid_q;
  assign pair_new = '{second: slot, first: half_slot_q};
  assign pair_new_blank = cfg_fe.blank_pin && (half_blank_q || capture_blank_q);
  assign pair_new_mag   = PairMagW'(half_slot_q.i_mag) + PairMagW'(half_slot_q.q_mag)
                        + PairMagW'(slot.i_mag) + PairMagW'(slot.q_mag);

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      half_valid_q <= 1'b0;
      half_blank_q <= 1'b0;
      half_slot_q  <= '0;
    end else if (wr_clearing) begin
      half_valid_q <= 1'b0;
    end else if (accept) begin
      half_valid_q <= !half_valid_q;
      if (!half_valid_q) begin
        half_blank_q <= capture_blank_q;
        half_slot_q  <= slot;
      end
    end
  end

  // Blanking delay line
  // Entry 0 holds the newest pair. Pairs from before the clear are zeroed there, so they
  // count as zero in every window that reaches back past the clear.
  sample_pair_t                  line_pair_q   [LineDepth];
  logic         [ LineDepth-1:0] line_valid_q;
  logic         [ LineDepth-1:0] line_blank_q;
  logic         [  PairMagW-1:0] line_mag_q    [LineDepth];

  logic         [  PairMagW-1:0] shifted_mag   [LineDepth];
  logic         [ LineDepth-1:0] shifted_blank;
  logic         [ LineDepth-1:0] in_window;
  logic         [WindowSumW-1:0] window_sum;
  logic                          detector_on;
  logic                          fire;

  assign detector_on = cfg_fe.blank_det && (cfg_fe.blank_threshold != '0);

  always_comb begin
    shifted_mag[0]   = pair_new_mag;
    shifted_blank[0] = pair_new_blank;
    for (int i = 1; i < LineDepth; i++) begin
      shifted_mag[i]   = line_mag_q[i-1];
      shifted_blank[i] = line_blank_q[i-1];
    end
  end

  always_comb begin
    window_sum = '0;
    for (int i = 0; i < LineDepth; i++) begin
      in_window[i] = i <= int'(cfg_fe.blank_window_m1);
      if (in_window[i]) begin
        window_sum = window_sum + WindowSumW'(shifted_mag[i]);
      end
    end
  end

  assign fire = detector_on && (window_sum >= WindowSumW'(cfg_fe.blank_threshold));

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      line_valid_q <= '0;
      line_blank_q <= '0;
      for (int i = 0; i < LineDepth; i++) begin
        line_pair_q[i] <= '0;
        line_mag_q[i]  <= '0;
      end
    end else if (wr_clearing) begin
      line_valid_q <= '0;
      line_blank_q <= '0;
      for (int i = 0; i < LineDepth; i++) begin
        line_mag_q[i] <= '0;
      end
    end else if (pair_done) begin
      line_valid_q   <= {line_valid_q[LineDepth-2:0], 1'b1};
      line_blank_q   <= shifted_blank | (fire ? in_window : '0);
      line_pair_q[0] <= pair_new;
      for (int i = 1; i < LineDepth; i++) begin
        line_pair_q[i] <= line_pair_q[i-1];
      end
      line_mag_q <= shifted_mag;
    end
  end

  // Packing
  logic                            line_exit;
  sample_pair_t                    exit_pair;
  logic                            exit_blank;
  logic         [  PairIndexW-1:0] pack_index_q;
  sample_pair_t                    pack_pair_q  [PairsPerWord-1];
  logic         [PairsPerWord-2:0] pack_blank_q;
  logic                            word_valid_q;
  ring_word_t                      word_q;

  assign line_exit  = pair_done && line_valid_q[LineDepth-1];
  assign exit_pair  = line_pair_q[LineDepth-1];
  assign exit_blank = line_blank_q[LineDepth-1];

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      pack_index_q <= '0;
      pack_blank_q <= '0;
      word_valid_q <= 1'b0;
      word_q       <= '0;
      for (int i = 0; i < PairsPerWord - 1; i++) begin
        pack_pair_q[i] <= '0;
      end
    end else if (wr_clearing) begin
      pack_index_q <= '0;
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= 1'b0;
      if (line_exit) begin
        if (pack_index_q == LastPair) begin
          pack_index_q <= '0;
          word_valid_q <= 1'b1;
          word_q.blank <= {exit_blank, pack_blank_q};
          for (int p = 0; p < PairsPerWord - 1; p++) begin
            word_q.slot[2*p]   <= pack_pair_q[p].first;
            word_q.slot[2*p+1] <= pack_pair_q[p].second;
          end
          word_q.slot[SamplesPerWord-2] <= exit_pair.first;
          word_q.slot[SamplesPerWord-1] <= exit_pair.second;
        end else begin
          pack_index_q               <= pack_index_q + 1'b1;
          pack_pair_q[pack_index_q]  <= exit_pair;
          pack_blank_q[pack_index_q] <= exit_blank;
        end
      end
    end
  end

  assign wr_valid = word_valid_q;
  assign wr_word  = word_q;

  // Lost samples
  // A clear drops every sample the pipeline holds. We count the accepted samples that
  // have not yet been offered to the FIFO, so the whole flush is counted in one add. The
  // words that the clear finds in the FIFO follow one cycle later, still inside the clear.
  logic [InFlightW-1:0] in_flight_q;
  logic [InFlightW-1:0] in_flight_d;
  logic [    LostW-1:0] lost_add;
  logic [    LostW-1:0] lost_q;
  logic [      LostW:0] lost_sum;

  always_comb begin
    lost_add    = '0;
    in_flight_d = in_flight_q;
    if (wr_clearing) begin
      in_flight_d = '0;
      lost_add = LostW'(in_flight_q) + LostW'(capture_valid_q)
          + LostW'({wr_dropped, SampleInWordW'(0)});
    end else begin
      in_flight_d = in_flight_q + InFlightW'(accept);
      if (word_valid_q) begin
        in_flight_d = in_flight_d - InFlightW'(SamplesPerWord);
        if (!wr_ready) begin
          lost_add = LostW'(SamplesPerWord);
        end
      end
    end
  end

  assign lost_sum = {1'b0, lost_q} + {1'b0, lost_add};

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      in_flight_q <= '0;
      lost_q      <= '0;
    end else begin
      in_flight_q <= in_flight_d;
      lost_q      <= lost_sum[LostW] ? '1 : lost_sum[LostW-1:0];
    end
  end

  // Rate switch
  // We count the samples accepted since the last clear, which are exactly the samples the core
  // places from the first block of its stream on. The core holds the target still while the arm
  // level is high, and the level takes one stage more than the target, so the target is settled
  // when the level is seen. After any clear the level must be seen low again before the port
  // arms, so an arm left over from the old stream never applies to the new one.
  // The strobe and both events are registered at the edge that takes their sample, straight
  // from fe_valid_i, so the strobe is high before the next edge and both events have the same
  // latency whatever the two clock periods are.
  localparam int unsigned SwitchCountW = RsTargetW + BlockSampleW;

  logic                          arm_fe;
  rs_target_t                    target_fe;
  logic       [SwitchCountW-1:0] taken_q;
  logic                          arm_block_q;
  fe_switch_e                    switch_q;
  logic       [SwitchCountW-1:0] switch_last_q;
  logic       [SwitchCountW-1:0] taken_now;
  logic                          last_old;
  logic                          strobe_q;
  rs_event_e                     event_q;
  logic       [             1:0] event_core;

  msl_sync_bit #(
      .WIDTH      (1),
      .STAGES     (3),
      .RESET_VALUE(1'b0)
  ) u_sync_rs_arm (
      .clk_i (fe_clk_i),
      .rst_ni(fe_rst_n),
      .d_i   (rs_arm_i.arm),
      .q_o   (arm_fe)
  );

  msl_sync_bit #(
      .WIDTH      (RsTargetW),
      .STAGES     (2),
      .RESET_VALUE('0)
  ) u_sync_rs_target (
      .clk_i (fe_clk_i),
      .rst_ni(fe_rst_n),
      .d_i   (rs_arm_i.target),
      .q_o   (target_fe)
  );

  // Samples accepted before the one at the pins. A word that finds the FIFO full never reaches
  // the ring, so its 16 samples are taken off again to keep the count on the ring's index.
  assign taken_now = taken_q + SwitchCountW'(accept)
      - ((word_valid_q && !wr_ready) ? SwitchCountW'(SamplesPerWord) : '0);
  assign last_old = fe_valid_i && (taken_now == switch_last_q);

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      taken_q       <= '0;
      arm_block_q   <= 1'b1;
      switch_q      <= SwitchIdle;
      switch_last_q <= '0;
      strobe_q      <= 1'b0;
      event_q       <= RsEventNone;
    end else begin
      strobe_q <= 1'b0;
      if (wr_clearing) begin
        taken_q     <= '0;
        arm_block_q <= 1'b1;
        switch_q    <= SwitchIdle;
        event_q     <= RsEventNone;
      end else begin
        taken_q <= taken_now;
        if (!arm_fe) begin
          arm_block_q <= 1'b0;
          switch_q    <= SwitchIdle;
          event_q     <= RsEventNone;
        end else begin
          unique case (switch_q)
            SwitchIdle: begin
              if (!arm_block_q) begin
                switch_last_q <= {target_fe, BlockSampleW'(0)} - 1'b1;
                switch_q      <= SwitchArmed;
              end
            end
            SwitchArmed: begin
              if (last_old) begin
                strobe_q <= 1'b1;
                event_q  <= RsEventLast;
                switch_q <= SwitchOld;
              end
            end
            SwitchOld: begin
              if (fe_valid_i) begin
                event_q  <= RsEventFirst;
                switch_q <= SwitchDone;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  assign fe_rate_switch_o = strobe_q;

  msl_sync_bit #(
      .WIDTH      ($bits(rs_event_e)),
      .STAGES     (2),
      .RESET_VALUE(RsEventNone)
  ) u_sync_rs_event (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (event_q),
      .q_o   (event_core)
  );

  assign rs_event_o = rs_event_e'(event_core);

  // Sample FIFO
  // The ring takes every word that it is offered, and a word is offered and popped only while
  // our own gate is open.
  logic rd_clearing;
  logic rd_valid;
  logic fifo_clk_req;

  msl_async_fifo #(
      .WIDTH   ($bits(ring_word_t)),
      .DEPTH   (FifoDepth),
      .RD_GATED(1'b1)
  ) u_fifo (
      .wr_clk_i      (fe_clk_i),
      .wr_rst_ni     (fe_rst_n),
      .wr_valid_i    (wr_valid),
      .wr_data_i     (wr_word),
      .wr_ready_o    (wr_ready),
      .wr_clearing_o (wr_clearing),
      .wr_dropped_o  (wr_dropped),
      .rd_clk_i      (clk_i),
      .rd_gated_clk_i(core_clk),
      .rd_rst_ni     (rst_ni),
      .rd_clk_req_o  (fifo_clk_req),
      .rd_valid_o    (rd_valid),
      .rd_data_o     (word_o.word),
      .rd_ready_i    (core_clk_en),
      .rd_clearing_o (rd_clearing),
      .test_mode_i   (test_mode_i)
  );

  assign word_o.valid = rd_valid && core_clk_en;
  assign clearing_o   = rd_clearing;

  // Clear start
  // The previous-clearing flop resets to one. A core reset holds the read side in its
  // clear from reset release on, so that clear never shows a rising edge and only clears
  // that begin while the core runs raise a stream break.
  logic clearing_seen_q;
  logic clear_start_q;

  always_ff @(posedge core_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_seen_q <= 1'b1;
      clear_start_q   <= 1'b0;
    end else begin
      clearing_seen_q <= rd_clearing;
      clear_start_q   <= rd_clearing && !clearing_seen_q;
    end
  end

  assign clear_start_o = clear_start_q;

  // Lost count crossing
  // A clear can add up to 64 samples in one cycle, which a Gray-coded counter cannot carry,
  // so we cross a snapshot with a toggle handshake. The sample side reloads the snapshot
  // only when the core has acknowledged the previous one, so the core never samples it
  // while it changes. A reset of either side restarts the loop without a stale capture.
  // We send only a changed count, so the core's gate stays shut in steady flow, and once
  // more after every clear, because a core reset always starts one and has zeroed the core's
  // copy.
  logic             snap_request_q;
  logic [LostW-1:0] snap_q;
  logic             snap_resend_q;
  logic             snap_send;
  logic             snap_ack_fe;
  logic             snap_request_core;
  logic             snap_ack_q;
  logic [LostW-1:0] lost_core_q;

  assign snap_send = (snap_ack_fe == snap_request_q) && ((lost_q != snap_q) || snap_resend_q);

  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      snap_request_q <= 1'b0;
      snap_q         <= '0;
      snap_resend_q  <= 1'b1;
    end else begin
      if (snap_send) begin
        snap_request_q <= !snap_request_q;
        snap_q         <= lost_q;
      end
      if (wr_clearing) begin
        snap_resend_q <= 1'b1;
      end else if (snap_send) begin
        snap_resend_q <= 1'b0;
      end
    end
  end

  msl_sync_bit #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_snap_request (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (snap_request_q),
      .q_o   (snap_request_core)
  );

  always_ff @(posedge core_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_ack_q  <= 1'b0;
      lost_core_q <= '0;
    end else if (snap_request_core != snap_ack_q) begin
      snap_ack_q  <= snap_request_core;
      lost_core_q <= snap_q;
    end
  end

  msl_sync_bit #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_snap_ack (
      .clk_i (fe_clk_i),
      .rst_ni(fe_rst_n),
      .d_i   (snap_ack_q),
      .q_o   (snap_ack_fe)
  );

  assign lost_count_o = lost_core_q;

  // Core clock request
  // Besides the FIFO's own request, a clear level that the edge detector has not seen, the
  // clear-start pulse until it falls, and a snapshot that is not yet taken.
  assign core_clk_req = fifo_clk_req || (rd_clearing != clearing_seen_q) || clear_start_q
      || (snap_request_core != snap_ack_q);

`ifndef SYNTHESIS
  // Pipeline occupancy, for the in-flight check
  int unsigned occupancy;

  always_comb begin
    occupancy = 32'(half_valid_q) + 32'(pack_index_q) * 2 + 32'(word_valid_q) * SamplesPerWord;
    for (int i = 0; i < LineDepth; i++) begin
      occupancy += 2 * 32'(line_valid_q[i]);
    end
  end

  `MSL_ASSERT(InFlightMatchesPipeline, 32'(in_flight_q) == occupancy, fe_clk_i, fe_rst_n)
`endif

  `MSL_ASSERT(
      LineFillsInOrder,
      line_valid_q[LineDepth-1:1] == (line_valid_q[LineDepth-1:1] & line_valid_q[LineDepth-2:0]),
      fe_clk_i, fe_rst_n)
  `MSL_ASSERT(WordPulse, word_valid_q |=> !word_valid_q, fe_clk_i, fe_rst_n)
  `MSL_ASSERT(LostNeverFalls, lost_q >= $past(lost_q), fe_clk_i, fe_rst_n)
  `MSL_ASSERT(NoWordWhileClearing, word_o.valid |-> !clearing_o, clk_i, rst_ni)
  `MSL_ASSERT(ClearStartPulse, clear_start_o |=> !clear_start_o, clk_i, rst_ni)
  `MSL_ASSERT(SwitchStrobePulse, fe_rate_switch_o |=> !fe_rate_switch_o, fe_clk_i, fe_rst_n)
  `MSL_ASSERT(SwitchEventGray, $onehot0(event_q ^ $past(event_q)) || (event_q == RsEventNone),
              fe_clk_i, fe_rst_n)
  `MSL_ASSERT_KNOWN(WordValidKnown, word_o.valid, clk_i, rst_ni)
  `MSL_ASSERT(CoreStillWithoutRequest, !core_clk_req |=> $stable({clearing_seen_q, clear_start_q,
                                                                  snap_ack_q, lost_core_q}), clk_i,
              rst_ni)
  `MSL_ASSERT(WordOnlyThroughOpenGate, word_o.valid |-> core_clk_en && core_clk_req, clk_i, rst_ni)

endmodule
