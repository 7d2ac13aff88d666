// Per-channel register windows of the host port.
// Every channel field is held in flops, and the settings the scheduler reads in
// parallel (tracking, code selection, open loop) leave as arrays. Reads go through
// a two-stage mux: the first stage picks the field within each group of eight
// channels, the second picks the group, so rd_data_o follows rd_chan_i/rd_field_i
// by two cycles. An acquisition hand-off writes all of its fields in one cycle.
`include "msl_assert.svh"

module msl_host_chan
  import msl_pkg::*;
  import msl_host_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            store_clk_i,
    input  logic                                            rst_ni,
    output logic                                            clk_req_o,
    input  logic                                            wr_valid_i,
    input  chan_t                                           wr_chan_i,
    input  chan_field_t                                     wr_field_i,
    input  logic           [  AxilDataW-1:0]                wr_data_i,
    input  logic                                            handoff_we_i,
    input  acq_handoff_t                                    handoff_i,
    input  chan_t                                           rd_chan_i,
    input  chan_field_t                                     rd_field_i,
    output logic           [  AxilDataW-1:0]                rd_data_o,
    input  chan_status_t   [NumChannels-1:0]                status_i,
    input  logic                                            ack_valid_i,
    input  epoch_ack_t                                      ack_i,
    input  logic           [NumChannels-1:0][ChanDataW-1:0] data_i,
    output track_cfg_t     [NumChannels-1:0]                track_cfg_o,
    output track_pend_t    [NumChannels-1:0]                track_pend_o,
    output chan_code_cfg_t [NumChannels-1:0]                code_cfg_o,
    output logic           [NumChannels-1:0]                open_loop_o
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumChannels / GroupSize;
  localparam int unsigned InGroupW = $clog2(GroupSize);
  localparam int unsigned GroupW = $clog2(NumGroups);
  localparam int unsigned AtEpochBit = 15;
  localparam int unsigned ApplyEpochLsb = 16;

  // Channel storage
  logic        [NumChannels-1:0][  CodeSlotW-1:0] slot_q;
  logic        [NumChannels-1:0]                  source_q;
  logic        [NumChannels-1:0]                  open_loop_q;
  track_cfg_t  [NumChannels-1:0]                  track_q;
  logic        [NumChannels-1:0][      LfsrW-1:0] seed1_q;
  logic        [NumChannels-1:0][      LfsrW-1:0] seed2_q;
  logic        [NumChannels-1:0][     BlockW-1:0] start_block_q;
  chip_t       [NumChannels-1:0]                  code_chip_q;
  logic        [NumChannels-1:0][ PhaseFracW-1:0] code_frac_q;
  logic        [NumChannels-1:0][       NcoW-1:0] carr_phase_q;
  logic        [NumChannels-1:0][           31:0] carr_freq_q;
  logic        [NumChannels-1:0][           31:0] code_freq_q;
  logic        [NumChannels-1:0][       NcoW-1:0] ol_code_inc_q;
  logic        [NumChannels-1:0][       NcoW-1:0] ol_carr_inc_q;
  logic        [NumChannels-1:0][EpochCountW-1:0] ol_epoch_q;
  logic        [NumChannels-1:0][EpochCountW-1:0] epoch_q;
  track_pend_t [NumChannels-1:0]                  pend_q;
  gen_t        [NumChannels-1:0]                  seen_gen_q;

  // Host writes
  always_ff @(posedge store_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q        <= '0;
      source_q      <= '0;
      open_loop_q   <= '0;
      seed1_q       <= '0;
      seed2_q       <= '0;
      start_block_q <= '0;
      code_chip_q   <= '0;
      code_frac_q   <= '0;
      carr_phase_q  <= '0;
      carr_freq_q   <= '0;
      code_freq_q   <= '0;
      ol_code_inc_q <= '0;
      ol_carr_inc_q <= '0;
      ol_epoch_q    <= '0;
    end else if (wr_valid_i) begin
      unique case (wr_field_i)
        ChCfg: begin
          source_q[wr_chan_i]    <= wr_data_i[0];
          slot_q[wr_chan_i]      <= wr_data_i[1+:CodeSlotW];
          open_loop_q[wr_chan_i] <= wr_data_i[1+CodeSlotW];
        end
        ChSeeds: begin
          seed1_q[wr_chan_i] <= wr_data_i[0+:LfsrW];
          seed2_q[wr_chan_i] <= wr_data_i[LfsrW+:LfsrW];
        end
        ChStartBlock: start_block_q[wr_chan_i] <= wr_data_i;
        ChCodeChip:   code_chip_q[wr_chan_i] <= wr_data_i[ChipW-1:0];
        ChCodeFrac:   code_frac_q[wr_chan_i] <= wr_data_i;
        ChCarrPhase:  carr_phase_q[wr_chan_i] <= wr_data_i;
        ChCarrFreq:   carr_freq_q[wr_chan_i] <= wr_data_i;
        ChCodeFreq:   code_freq_q[wr_chan_i] <= wr_data_i;
        ChOlCodeInc:  ol_code_inc_q[wr_chan_i] <= wr_data_i;
        ChOlCarrInc:  ol_carr_inc_q[wr_chan_i] <= wr_data_i;
        ChOlEpoch:    ol_epoch_q[wr_chan_i] <= wr_data_i[EpochCountW-1:0];
        default:      ;
      endcase
    end else if (handoff_we_i) begin
      source_q[handoff_i.chan]      <= handoff_i.code_cfg.source;
      slot_q[handoff_i.chan]        <= handoff_i.code_cfg.slot;
      seed1_q[handoff_i.chan]       <= handoff_i.code_cfg.seed1;
      seed2_q[handoff_i.chan]       <= handoff_i.code_cfg.seed2;
      start_block_q[handoff_i.chan] <= handoff_i.start_block;
      code_chip_q[handoff_i.chan]   <= handoff_i.code_phase.chip;
      code_frac_q[handoff_i.chan]   <= handoff_i.code_phase.frac;
      carr_phase_q[handoff_i.chan]  <= '0;
      carr_freq_q[handoff_i.chan]   <= handoff_i.carr_freq;
      code_freq_q[handoff_i.chan]   <= handoff_i.code_freq;
    end
  end

  // Tracking setting in force and pending
  // Reads and the start gather see the latest setting written. A start takes that setting, so
  // a pending one is put in force when the channel's generation moves on.
  always_ff @(posedge store_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q    <= '0;
      pend_q     <= '0;
      seen_gen_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        logic [EpochCountW-1:0] lead;
        seen_gen_q[c] <= status_i[c].gen;
        lead = ack_i.epoch - pend_q[c].epoch;
        if (pend_q[c].pending && ((seen_gen_q[c] != status_i[c].gen) || (ack_valid_i
            && (ack_i.chan == chan_t'(c)) && (ack_i.gen == status_i[c].gen)
            && !lead[EpochCountW-1]))) begin
          track_q[c]        <= pend_q[c].cfg;
          pend_q[c].pending <= 1'b0;
        end
      end
      if (wr_valid_i && (wr_field_i == ChTrack)) begin
        if (wr_data_i[AtEpochBit]) begin
          pend_q[wr_chan_i].pending <= 1'b1;
          pend_q[wr_chan_i].epoch   <= wr_data_i[ApplyEpochLsb+:EpochCountW];
          pend_q[wr_chan_i].cfg     <= track_from_word(wr_data_i[TrackW-1:0]);
        end else begin
          track_q[wr_chan_i]        <= track_from_word(wr_data_i[TrackW-1:0]);
          pend_q[wr_chan_i].pending <= 1'b0;
        end
      end
    end
  end

  assign track_pend_o = pend_q;

  // Storage clock request
  // The windows change only on a host write, a hand-off, an acknowledgement or a new
  // generation of a channel, so their clock is gated on exactly these. The read stages below
  // run on the host front's clock, which is open for every read and start gather.
  logic gen_moved;

  always_comb begin
    gen_moved = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      if (seen_gen_q[c] != status_i[c].gen) begin
        gen_moved = 1'b1;
      end
    end
  end

  assign clk_req_o = wr_valid_i || handoff_we_i || ack_valid_i || gen_moved;

  // Last acknowledged epoch
  // Acknowledgements of an older generation are ignored so that nothing from
  // before a restart shows up in CH_EPOCH.
  always_ff @(posedge store_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (ack_valid_i && (ack_i.gen == status_i[ack_i.chan].gen)) begin
      epoch_q[ack_i.chan] <= ack_i.epoch;
    end
  end

  // Parallel settings
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      track_cfg_o[c].spacing_m1 = track_q[c].spacing_m1;
      track_cfg_o[c].int_len_m1 = track_q[c].int_len_m1;
      track_cfg_o[c].profile    = track_q[c].profile;
      code_cfg_o[c].source      = code_src_e'(source_q[c]);
      code_cfg_o[c].slot        = slot_q[c];
      code_cfg_o[c].seed1       = seed1_q[c];
      code_cfg_o[c].seed2       = seed2_q[c];
    end
  end

  assign open_loop_o = open_loop_q;

  // Field image of one channel
  function automatic logic [AxilDataW-1:0] field_word(int unsigned c, chan_field_t field);
    logic [AxilDataW-1:0] word;
    word = '0;
    unique case (field)
      ChStatus: begin
        word[1:0] = status_i[c].state;
        word[3:2] = status_i[c].gen;
        word[6:4] = status_i[c].cause;
        word[7]   = status_i[c].refused;
        word[8]   = status_i[c].spacing_refused;
      end
      ChCfg:        word[CodeSlotW+1:0] = {open_loop_q[c], slot_q[c], source_q[c]};
      ChTrack:      word = track_to_word(pend_q[c].pending ? pend_q[c].cfg : track_q[c]);
      ChSeeds:      word[2*LfsrW-1:0] = {seed2_q[c], seed1_q[c]};
      ChStartBlock: word = start_block_q[c];
      ChCodeChip:   word[ChipW-1:0] = code_chip_q[c];
      ChCodeFrac:   word = code_frac_q[c];
      ChCarrPhase:  word = carr_phase_q[c];
      ChCarrFreq:   word = carr_freq_q[c];
      ChCodeFreq:   word = code_freq_q[c];
      ChOlCodeInc:  word = ol_code_inc_q[c];
      ChOlCarrInc:  word = ol_carr_inc_q[c];
      ChOlEpoch:    word[EpochCountW-1:0] = ol_epoch_q[c];
      ChEpoch:      word[EpochCountW-1:0] = epoch_q[c];
      ChData:       word[ChanDataW-1:0] = data_i[c];
      default:      word = '0;
    endcase
    return word;
  endfunction

  // Read stage 1: one word per group
  logic [NumGroups-1:0][AxilDataW-1:0] group_word_q;
  logic [   GroupW-1:0]                group_q;
  logic [AxilDataW-1:0]                rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_word_q <= '0;
      group_q      <= '0;
    end else begin
      for (int g = 0; g < NumGroups; g++) begin
        group_word_q[g] <= field_word(g * GroupSize + 32'(rd_chan_i[InGroupW-1:0]), rd_field_i);
      end
      group_q <= rd_chan_i[ChanW-1:InGroupW];
    end
  end

  // Read stage 2: group select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
    end else begin
      rd_data_q <= group_word_q[group_q];
    end
  end

  assign rd_data_o = rd_data_q;

  `MSL_ASSERT_KNOWN(WriteControlKnown, {wr_valid_i, handoff_we_i}, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(AckControlKnown, ack_valid_i, clk_i, rst_ni)
  `MSL_ASSERT(WriteNotCommand, wr_valid_i |-> wr_field_i != ChCmd, clk_i, rst_ni)
  `MSL_ASSERT(WriteNotReadOnly, wr_valid_i |-> !(wr_field_i inside {ChStatus, ChEpoch, ChData}),
              clk_i, rst_ni)
  `MSL_ASSERT(OneWriter, !(wr_valid_i && handoff_we_i), clk_i, rst_ni)

endmodule
