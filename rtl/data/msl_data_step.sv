// Per-record step of data extraction, from the channel's state word to the new word
//
// The record and its state word enter together one cycle after the RAM read. Over six stages we
// place the record within its bit (msl_data_place, stages one to three), count sign changes or add
// it to the bit sum, run the frame checks on a complete bit and pack the bit buffer. The new word
// and every output of the record leave from flops in the seventh cycle, which is the RAM write
// cycle.
`include "msl_assert.svh"

module msl_data_step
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
    input  data_cfg_t                  cfg_i,
    // Results, in the write cycle
    output logic                       done_valid_o,
    output logic                       done_early_o,
    output logic                       done_write_o,
    output state_t                     done_state_o,
    output data_out_t                  done_out_o,
    output logic                       done_nav_o,
    output record_t                    done_nav_rec_o,
    output logic                       done_bit_sync_o,
    output bit_sync_t                  done_bit_sync_rec_o,
    output logic       [ChanDataW-1:0] done_chan_data_o,
    output logic                       done_frame_sync_o,
    output logic                       done_frame_loss_o,
    output logic                       done_bit_o,
    output logic                       done_raw_bit_o,
    output logic       [     MagW-1:0] done_magnitude_o
);

  localparam logic [PositionW-1:0] LastEpoch = PositionW'(BitEpochs - 1);

  typedef logic [AccW-1:0] prompt_t;

  // Read, select, position and divide
  logic                       place_valid;
  logic                       place_early;
  logic                       place_enable;
  epoch_out_t                 place_rec;
  state_t                     place_state;
  logic                       place_fresh;
  logic                       place_synced;
  logic       [PositionW-1:0] place_position;
  logic       [PositionW-1:0] place_epoch_mod;
  logic       [QuotientW-1:0] place_quotient;
  logic                       place_new_bit;
  logic                       place_contiguous;
  logic                       place_big_gap;
  logic                       place_next_epoch;

  msl_data_place u_place (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_valid_i      (read_valid_i),
      .read_early_i      (read_early_i),
      .read_enable_i     (read_enable_i),
      .read_rec_i        (read_rec_i),
      .rdata_i           (rdata_i),
      .select_chan_o     (select_chan_o),
      .select_live_i     (select_live_i),
      .place_valid_o     (place_valid),
      .place_early_o     (place_early),
      .place_enable_o    (place_enable),
      .place_rec_o       (place_rec),
      .place_state_o     (place_state),
      .place_fresh_o     (place_fresh),
      .place_synced_o    (place_synced),
      .place_position_o  (place_position),
      .place_epoch_mod_o (place_epoch_mod),
      .place_quotient_o  (place_quotient),
      .place_new_bit_o   (place_new_bit),
      .place_contiguous_o(place_contiguous),
      .place_big_gap_o   (place_big_gap),
      .place_next_epoch_o(place_next_epoch)
  );

  // Update: histogram bin, bit sum, run and the frame state moved by q
  prompt_t                   prompt;
  logic                      sign;
  histogram_t                histogram;
  bin_t                      bin_inc;
  histogram_t                histogram_new;
  logic                      change;
  bits_t                     bits;
  logic signed [   SumW-1:0] sum_new;
  logic        [   RunW-1:0] run_moved;
  frame_e                    frame_moved;
  logic        [BitNumW-1:0] bit_num_moved;
  logic        [  BitNumW:0] bit_num_sum;
  logic        [   TowW-1:0] tow_moved;
  logic                      gap_break;

  assign prompt = place_rec.rec.acc.prompt.i;
  assign sign = prompt[AccW-1];
  assign histogram = histogram_t'(place_state.body[HistogramW-1:0]);
  assign bits = bits_t'(place_state.body);
  assign change = !place_fresh && !place_state.bit_sync && place_next_epoch
      && (place_rec.loop.mode != LoopFll) && (sign != place_state.sign);
  assign bin_inc = (histogram[place_position] == '1) ? '1 : histogram[place_position] + 1'b1;
  assign gap_break = place_new_bit && !place_contiguous;
  assign bit_num_sum = {1'b0, bits.bit_num} + (BitNumW + 1)'(place_quotient);

  always_comb begin
    histogram_new = histogram;
    if (change) begin
      histogram_new[place_position] = bin_inc;
    end

    sum_new       = (place_new_bit ? '0 : bits.sum) + SumW'(signed'(prompt));
    run_moved     = gap_break ? '0 : bits.run;

    frame_moved   = bits.frame;
    bit_num_moved = bits.bit_num;
    tow_moved     = bits.tow;
    unique case (bits.frame)
      FrameSynced: begin
        if (place_big_gap) begin
          frame_moved = FrameSearch;
        end else if (bit_num_sum >= {1'b0, SubframeBits}) begin
          bit_num_moved = BitNumW'(bit_num_sum - {1'b0, SubframeBits});
          tow_moved     = tow_next(bits.tow);
        end else begin
          bit_num_moved = BitNumW'(bit_num_sum);
        end
      end
      FrameCandidate: begin
        if (gap_break) begin
          frame_moved = FrameSearch;
        end else begin
          bit_num_moved = BitNumW'(bit_num_sum);
        end
      end
      default: ;
    endcase
  end

  logic                        s5_valid_q;
  logic                        s5_early_q;
  logic                        s5_enable_q;
  epoch_out_t                  s5_rec_q;
  state_t                      s5_state_q;
  logic                        s5_fresh_q;
  logic                        s5_synced_q;
  logic        [PositionW-1:0] s5_position_q;
  logic        [PositionW-1:0] s5_epoch_mod_q;
  histogram_t                  s5_histogram_q;
  logic                        s5_change_q;
  logic        [       BinW:0] s5_threshold_q;
  logic                        s5_count_met_q;
  logic signed [     SumW-1:0] s5_sum_q;
  logic        [     RunW-1:0] s5_run_q;
  frame_e                      s5_frame_q;
  logic        [  BitNumW-1:0] s5_bit_num_q;
  logic        [     TowW-1:0] s5_tow_q;
  logic                        s5_complete_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= place_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (place_valid) begin
      s5_early_q     <= place_early;
      s5_enable_q    <= place_enable;
      s5_rec_q       <= place_rec;
      s5_state_q     <= place_state;
      s5_fresh_q     <= place_fresh;
      s5_synced_q    <= place_synced;
      s5_position_q  <= place_position;
      s5_epoch_mod_q <= place_epoch_mod;
      s5_histogram_q <= histogram_new;
      s5_change_q    <= change;
      s5_threshold_q <= {1'b0, bin_inc} - {1'b0, cfg_i.margin};
      s5_count_met_q <= bin_inc >= cfg_i.count;
      s5_sum_q       <= sum_new;
      s5_run_q       <= run_moved;
      s5_frame_q     <= frame_moved;
      s5_bit_num_q   <= bit_num_moved;
      s5_tow_q       <= tow_moved;
      s5_complete_q  <= !place_fresh && place_state.bit_sync && (place_position == LastEpoch);
    end
  end

  // Decide: bit-sync compare, frame checks and the preamble search on a complete bit
  bits_t                bits5;
  logic   [NumBins-1:0] bin_below;
  logic                 declare;
  logic                 raw_bit;
  logic   [   RunW-1:0] run_new;
  logic   [ ShiftW-1:0] shift_new;
  logic   [   TowW-1:0] decoded;
  logic   [        7:0] last_eight;
  logic   [        7:0] preamble_expected;
  frame_e               frame_new;
  logic                 polarity_new;
  logic   [BitNumW-1:0] bit_num_new;
  logic   [   TowW-1:0] tow_new;
  logic                 check_failed;
  logic                 searching;
  logic   [   MagW-1:0] magnitude;

  assign bits5 = bits_t'(s5_state_q.body);

  always_comb begin
    for (int i = 0; i < NumBins; i++) begin
      bin_below[i] = (PositionW'(i) == s5_position_q) ||
          ({1'b0, s5_histogram_q[i]} <= s5_threshold_q);
    end
  end

  assign declare = s5_change_q && s5_count_met_q && !s5_threshold_q[BinW] && (&bin_below);

  assign raw_bit = s5_sum_q[SumW-1];
  assign run_new = !s5_complete_q ? s5_run_q : (s5_run_q == RunMax) ? RunMax : s5_run_q + 1'b1;
  assign shift_new = s5_complete_q ? {bits5.shift[ShiftW-2:0], raw_bit} : bits5.shift;
  assign decoded = tow_decode(shift_new);
  assign last_eight = shift_new[7:0];
  assign preamble_expected = Preamble ^ {8{bits5.polarity}};
  assign magnitude = raw_bit ? MagW'(-s5_sum_q) : MagW'(s5_sum_q);

  always_comb begin
    frame_new    = s5_frame_q;
    polarity_new = bits5.polarity;
    bit_num_new  = s5_bit_num_q;
    tow_new      = s5_tow_q;
    check_failed = 1'b0;
    searching    = s5_frame_q == FrameSearch;

    if (s5_complete_q) begin
      unique case (s5_frame_q)
        FrameCandidate: begin
          if (((s5_bit_num_q == TlmEnd) || (s5_bit_num_q == HowEnd)) && (run_new >= ParityRun)
              && !parity_ok(
                  shift_new
              )) begin
            check_failed = 1'b1;
          end
          if (s5_bit_num_q == TowEnd) begin
            if (decoded > TowLast) begin
              check_failed = 1'b1;
            end else begin
              tow_new = decoded;
            end
          end
          if ((s5_bit_num_q == SecondPreambleEnd) && (last_eight != preamble_expected)) begin
            check_failed = 1'b1;
          end
          if (s5_bit_num_q == SecondTowEnd) begin
            if (decoded == tow_next(s5_tow_q)) begin
              frame_new   = FrameSynced;
              bit_num_new = TowEnd;
              tow_new     = decoded;
            end else begin
              check_failed = 1'b1;
            end
          end
        end
        FrameSynced: begin
          if ((s5_bit_num_q == PreambleEnd) && (run_new >= PreambleRun)
              && (last_eight != preamble_expected)) begin
            check_failed = 1'b1;
          end
          if ((s5_bit_num_q == TowEnd) && (run_new >= TowRun) && (decoded != s5_tow_q)) begin
            check_failed = 1'b1;
          end
        end
        default: ;
      endcase

      if (check_failed) begin
        frame_new = FrameSearch;
        searching = 1'b1;
      end

      if (searching && (run_new >= PreambleRun)) begin
        if (last_eight == Preamble) begin
          frame_new    = FrameCandidate;
          polarity_new = 1'b0;
          bit_num_new  = PreambleEnd;
        end else if (last_eight == ~Preamble) begin
          frame_new    = FrameCandidate;
          polarity_new = 1'b1;
          bit_num_new  = PreambleEnd;
        end
      end
    end
  end

  logic                       s6_valid_q;
  logic                       s6_early_q;
  logic                       s6_enable_q;
  epoch_out_t                 s6_rec_q;
  state_t                     s6_state_q;
  logic                       s6_fresh_q;
  logic                       s6_synced_q;
  logic       [PositionW-1:0] s6_position_q;
  logic       [PositionW-1:0] s6_epoch_mod_q;
  histogram_t                 s6_histogram_q;
  logic                       s6_declare_q;
  logic                       s6_complete_q;
  logic                       s6_raw_bit_q;
  logic       [     MagW-1:0] s6_magnitude_q;
  bits_t                      s6_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_early_q <= s5_early_q;
      s6_enable_q <= s5_enable_q;
      s6_rec_q <= s5_rec_q;
      s6_state_q <= s5_state_q;
      s6_fresh_q <= s5_fresh_q;
      s6_synced_q <= s5_synced_q;
      s6_position_q <= s5_position_q;
      s6_epoch_mod_q <= s5_epoch_mod_q;
      s6_histogram_q <= s5_histogram_q;
      s6_declare_q <= declare;
      s6_complete_q <= s5_complete_q;
      s6_raw_bit_q <= raw_bit;
      s6_magnitude_q <= magnitude;
      s6_bits_q <= '{
          buffer_epoch: bits5.buffer_epoch,
          buffer_count: bits5.buffer_count,
          buffer: bits5.buffer,
          tow: tow_new,
          bit_num: bit_num_new,
          polarity: polarity_new,
          frame: frame_new,
          shift: shift_new,
          run: run_new,
          sum: s5_sum_q
      };
    end
  end

  // Pack: bit buffer, navigation-bit record, new state word and the record's fields
  bits_t                           bits_old;
  bits_t                           bits_out;
  logic                            bit_synced;
  logic                            synced_before;
  logic                            inverted_before;
  logic                            synced_after;
  logic                            inverted_after;
  logic         [   PositionW-1:0] bit_epoch;
  logic         [ EpochCountW-1:0] first_epoch;
  logic                            emit;
  logic         [  BufferBits-1:0] emit_bits;
  logic         [BufferCountW-1:0] emit_count;
  logic         [ EpochCountW-1:0] emit_epoch;
  logic         [  BufferBits-1:0] emit_mask;
  logic         [BufferCountW-1:0] appended_count;
  logic         [  BufferBits-1:0] appended;
  logic         [        SumW-1:0] first_sum;
  state_t                          state_new;
  data_status_t                    status;
  nav_record_t                     nav_image;

  assign bits_old        = bits_t'(s6_state_q.body);
  assign bit_synced      = !s6_fresh_q && (s6_state_q.bit_sync || s6_declare_q);
  assign synced_before   = s6_synced_q;
  assign inverted_before = s6_synced_q && bits_old.polarity;
  assign synced_after    = !s6_fresh_q && s6_state_q.bit_sync && (s6_bits_q.frame == FrameSynced);
  assign inverted_after  = synced_after && s6_bits_q.polarity;
  assign bit_epoch       = (bit_synced && !s6_declare_q) ? s6_position_q : '0;
  assign first_epoch     = s6_rec_q.rec.epoch - EpochCountW'(BitEpochs - 1);
  assign appended_count  = bits_old.buffer_count + 1'b1;
  assign appended        = bits_old.buffer | (BufferBits'(s6_raw_bit_q) << bits_old.buffer_count);

  always_comb begin
    bits_out   = s6_bits_q;
    emit       = 1'b0;
    emit_bits  = bits_old.buffer;
    emit_count = bits_old.buffer_count;
    emit_epoch = bits_old.buffer_epoch;

    if (s6_complete_q) begin
      if ((bits_old.buffer_count != '0) && (s6_bits_q.run == RunW'(1))) begin
        emit                  = 1'b1;
        bits_out.buffer       = BufferBits'(s6_raw_bit_q);
        bits_out.buffer_count = BufferCountW'(1);
        bits_out.buffer_epoch = first_epoch;
      end else begin
        emit_bits = appended;
        emit_count = appended_count;
        emit_epoch = (bits_old.buffer_count == '0) ? first_epoch : bits_old.buffer_epoch;
        emit = (appended_count == BufferCountW'(BufferBits)) || (synced_after != synced_before)
            || (inverted_after != inverted_before);
        bits_out.buffer_epoch = emit_epoch;
        if (emit) begin
          bits_out.buffer       = '0;
          bits_out.buffer_count = '0;
        end else begin
          bits_out.buffer       = appended;
          bits_out.buffer_count = appended_count;
        end
      end
    end
  end

  assign first_sum = SumW'(signed'(s6_rec_q.rec.acc.prompt.i));

  assign emit_mask = (emit_count == BufferCountW'(BufferBits)) ? '1 :
      (BufferBits'(1) << emit_count) - 1'b1;

  always_comb begin
    state_new          = '0;
    state_new.gen      = s6_rec_q.rec.gen;
    state_new.epoch    = s6_rec_q.rec.epoch;
    state_new.position = s6_declare_q ? '0 : s6_position_q;
    state_new.sign     = s6_rec_q.rec.acc.prompt.i[AccW-1];
    state_new.lock     = s6_rec_q.loop.lock;
    state_new.bit_sync = bit_synced;
    if (s6_fresh_q) begin
      state_new.body = '0;
    end else if (s6_declare_q) begin
      state_new.body = BodyW'(first_sum);
    end else if (!s6_state_q.bit_sync) begin
      state_new.body = histogram_body(s6_histogram_q);
    end else begin
      state_new.body = BodyW'(bits_out);
    end
  end

  always_comb begin
    status            = '0;
    status.bit_sync   = bit_synced;
    status.frame_sync = synced_after;
    status.inverted   = inverted_after;
    status.bit_count  = synced_after ? 16'(s6_bits_q.bit_num) : '0;
    status.bit_epoch  = bit_epoch;
    status.tow        = synced_after ? s6_bits_q.tow : '0;
  end

  always_comb begin
    nav_image            = '0;
    nav_image.rec_type   = RecNav;
    nav_image.chan       = s6_rec_q.rec.chan;
    nav_image.gen        = s6_rec_q.rec.gen;
    nav_image.bit_sync   = 1'b1;
    nav_image.frame_sync = synced_after;
    nav_image.inverted   = inverted_after;
    nav_image.count      = emit_count;
    nav_image.epoch      = emit_epoch;
    nav_image.bits       = emit_bits ^ (inverted_after ? emit_mask : '0);
    nav_image.tow        = synced_after ? s6_bits_q.tow : '0;
  end

  // Write stage
  logic active;

  assign active = s6_valid_q && s6_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o      <= 1'b0;
      done_write_o      <= 1'b0;
      done_nav_o        <= 1'b0;
      done_bit_sync_o   <= 1'b0;
      done_frame_sync_o <= 1'b0;
      done_frame_loss_o <= 1'b0;
      done_bit_o        <= 1'b0;
    end else begin
      done_valid_o      <= s6_valid_q;
      done_write_o      <= active;
      done_nav_o        <= active && s6_complete_q && emit;
      done_bit_sync_o   <= active && s6_declare_q;
      done_frame_sync_o <= active && !synced_before && synced_after;
      done_frame_loss_o <= active && synced_before && !synced_after;
      done_bit_o        <= active && s6_complete_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      done_early_o <= s6_early_q;
      done_state_o <= state_new;
      done_out_o.epoch <= s6_rec_q;
      done_out_o.data <= s6_enable_q ? status : '0;
      done_nav_rec_o <= nav_image;
      done_bit_sync_rec_o <= '{
          chan: s6_rec_q.rec.chan,
          gen: s6_rec_q.rec.gen,
          epoch: s6_rec_q.rec.epoch,
          edge_pos: s6_epoch_mod_q
      };
      done_chan_data_o <= {
        inverted_after,
        synced_after,
        bit_synced ? sub_mod20(s6_epoch_mod_q, bit_epoch) : '0,
        bit_synced
      };
      done_raw_bit_o <= s6_raw_bit_q;
      done_magnitude_o <= s6_magnitude_q;
    end
  end

  // Spare RAM bits, settings of other stages and fields that only some stages read
  logic unused_fields;

  assign unused_fields = ^{cfg_i.enable, cfg_i.mon_chan, bits, bits5, s6_state_q, bits_old};

  // Assertions
  // A bit sums twenty prompts, so its sum stays within twenty times the prompt's own range
  localparam logic signed [SumW-1:0] SumMax = SumW'(BitEpochs * ((1 << (AccW - 1)) - 1));
  localparam logic signed [SumW-1:0] SumMin = -SumW'(BitEpochs * (1 << (AccW - 1)));

  logic sum_fits_bit;

  assign sum_fits_bit = (s5_sum_q <= SumMax) && (s5_sum_q >= SumMin);

  `MSL_ASSERT(SumFitsBit, s5_valid_q && s5_state_q.bit_sync && !s5_fresh_q |-> sum_fits_bit, clk_i,
              rst_ni)
  `MSL_ASSERT(
      BufferNeverFull,
      s6_valid_q && s6_state_q.bit_sync && !s6_fresh_q |-> 32'(bits_old.buffer_count) < BufferBits,
      clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(ValidKnown, {place_valid, s5_valid_q, s6_valid_q}, clk_i, rst_ni)

endmodule
