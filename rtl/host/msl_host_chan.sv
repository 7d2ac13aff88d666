// Per-channel register windows of the host port.
// The window fields sit in two 64 x 256 RAMs, one row per channel, and the scheduler reads a
// channel's row at every pick, ahead of any host access in that cycle. The RAMs have no write
// mask, so a host write reads the row, merges its field and writes the row back once the port
// is free. The AT_EPOCH state, CH_EPOCH and the code source and open-loop flags stay in flops,
// because acknowledgements change them or other logic needs all channels at once.
`include "msl_assert.svh"

module msl_host_chan
  import msl_pkg::*;
  import msl_host_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            store_clk_i,
    input  logic                                            rst_ni,
    output logic                                            clk_req_o,
    output logic                                            port_req_o,
    output logic                                            store_we_o,
    input  logic                                            req_valid_i,
    input  chan_op_e                                        req_op_i,
    input  chan_t                                           req_chan_i,
    input  chan_field_t                                     req_field_i,
    input  logic           [  AxilDataW-1:0]                req_data_i,
    input  acq_handoff_t                                    handoff_i,
    output logic                                            rsp_valid_o,
    output logic           [  AxilDataW-1:0]                rd_data_o,
    output win_start_t                                      start_o,
    output rates_t                                          ol_rates_o,
    input  logic                                            set_rd_valid_i,
    input  chan_t                                           set_rd_chan_i,
    output chan_settings_t                                  set_rd_data_o,
    input  chan_status_t   [NumChannels-1:0]                status_i,
    input  logic                                            ack_valid_i,
    input  epoch_ack_t                                      ack_i,
    input  logic           [NumChannels-1:0][ChanDataW-1:0] data_i,
    output logic           [NumChannels-1:0]                code_source_o,
    output logic                                            open_loop_valid_o,
    output chan_t                                           open_loop_chan_o,
    output logic                                            open_loop_o
);

  localparam int unsigned AtEpochBit = 15;
  localparam int unsigned ApplyEpochLsb = 16;
  localparam int unsigned LowW = $bits(win_low_t);
  localparam int unsigned HighW = $bits(win_high_t);
  localparam int unsigned RowAddrW = $clog2(NumChannels);

  // Flops beside the RAM
  logic      [NumChannels-1:0]                  source_q;
  logic      [NumChannels-1:0]                  sel_q;
  logic      [NumChannels-1:0]                  pending_q;
  logic      [NumChannels-1:0][EpochCountW-1:0] pend_epoch_q;
  logic      [NumChannels-1:0][EpochCountW-1:0] epoch_q;
  gen_t      [NumChannels-1:0]                  seen_gen_q;

  // Port state
  win_port_e                                    host_state_q;
  chan_op_e                                     op_q;
  logic                                         clearing_q;
  logic      [   RowAddrW-1:0]                  clear_row_q;
  logic                                         port_free;
  logic                                         host_go;
  logic                                         store_we;
  win_low_t                                     row_low_q;
  win_high_t                                    row_high_q;
  logic      [  AxilDataW-1:0]                  flop_word_q;

  // RAM port
  logic                                         ram_low_ce;
  logic                                         ram_high_ce;
  logic                                         ram_we;
  logic      [   RowAddrW-1:0]                  ram_addr;
  logic      [   WinHalfW-1:0]                  ram_low_wdata;
  logic      [   WinHalfW-1:0]                  ram_high_wdata;
  logic      [   WinHalfW-1:0]                  ram_low_rdata;
  logic      [   WinHalfW-1:0]                  ram_high_rdata;
  win_low_t                                     rd_low;
  win_high_t                                    rd_high;
  assign rd_low  = win_low_t'(ram_low_rdata[LowW-1:0]);
  assign rd_high = win_high_t'(ram_high_rdata[HighW-1:0]);

  // Row padding, and the hand-off channel, which addresses the row
  logic unused_bits;
  assign unused_bits = ^{ram_low_rdata[WinHalfW-1:LowW], ram_high_rdata[WinHalfW-1:HighW],
                         handoff_i.chan};

  // Pending setting put in force
  // A start takes the latest setting written, so a pending one goes in force when the
  // channel's generation moves on, as well as on an acknowledgement at or after its epoch.
  logic [EpochCountW-1:0] ack_lead;
  logic                   ack_hits;
  logic [NumChannels-1:0] promote;

  assign ack_lead = ack_i.epoch - pend_epoch_q[ack_i.chan];
  assign ack_hits = ack_valid_i && (ack_i.gen == status_i[ack_i.chan].gen)
      && !ack_lead[EpochCountW-1];

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      promote[c] = pending_q[c] && ((seen_gen_q[c] != status_i[c].gen)
          || (ack_hits && (ack_i.chan == chan_t'(c))));
    end
  end

  // Slot a CH_TRACK write goes to, after this cycle's promotion
  logic track_write;
  logic track_at_epoch;
  logic sel_after;
  logic track_slot;

  assign track_write    = store_we && (op_q == ChanOpWrite) && (req_field_i == ChTrack);
  assign track_at_epoch = req_data_i[AtEpochBit];
  assign sel_after      = sel_q[req_chan_i] ^ promote[req_chan_i];
  assign track_slot     = track_at_epoch ? !sel_after : sel_after;

  // Latest setting written, which reads and the start gather see
  track_cfg_t track_latest;

  assign track_latest = rd_low.track[sel_q[req_chan_i]^pending_q[req_chan_i]];

  // Host write merge
  // The merge and read helpers take whole rows and hand-offs and use only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic win_low_t merge_low(win_low_t row, chan_op_e op, chan_field_t field,
                                         logic [AxilDataW-1:0] data, acq_handoff_t handoff,
                                         logic slot);
    if (op == ChanOpHandoff) begin
      row.code_cfg    = handoff.code_cfg;
      row.start_block = handoff.start_block;
      row.code_phase  = handoff.code_phase;
      row.carr_phase  = '0;
      row.carr_freq   = handoff.carr_freq;
      row.code_freq   = handoff.code_freq;
    end else begin
      unique case (field)
        ChCfg: begin
          row.code_cfg.source = code_src_e'(data[0]);
          row.code_cfg.slot   = data[1+:CodeSlotW];
          row.open_loop       = data[1+CodeSlotW];
        end
        ChTrack:      row.track[slot] = track_from_word(data[TrackW-1:0]);
        ChSeeds: begin
          row.code_cfg.seed1 = data[0+:LfsrW];
          row.code_cfg.seed2 = data[LfsrW+:LfsrW];
        end
        ChStartBlock: row.start_block = data;
        ChCodeChip:   row.code_phase.chip = data[ChipW-1:0];
        ChCodeFrac:   row.code_phase.frac = data;
        ChCarrPhase:  row.carr_phase = data;
        ChCarrFreq:   row.carr_freq = data;
        ChCodeFreq:   row.code_freq = data;
        default:      ;
      endcase
    end
    return row;
  endfunction

  function automatic win_high_t merge_high(win_high_t row, chan_op_e op, chan_field_t field,
                                           logic [AxilDataW-1:0] data);
    if (op == ChanOpWrite) begin
      unique case (field)
        ChOlCodeInc: row.ol_code_inc = data;
        ChOlCarrInc: row.ol_carr_inc = data;
        ChOlEpoch:   row.ol_epoch = data[EpochCountW-1:0];
        default:     ;
      endcase
    end
    return row;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  win_low_t  merged_low;
  win_high_t merged_high;

  assign merged_low = merge_low(row_low_q, op_q, req_field_i, req_data_i, handoff_i, track_slot);
  assign merged_high = merge_high(row_high_q, op_q, req_field_i, req_data_i);

  // Port schedule
  // The scheduler's read has the port whenever it asks. A host access waits for a free cycle,
  // first to read the row and, for a write, again to write it back. After reset every row is
  // cleared to the reset value of its registers before the host gets the port.
  assign port_free = !set_rd_valid_i && !clearing_q;
  assign host_go = port_free && (((host_state_q == HostIdle) && req_valid_i)
      || (host_state_q == HostWait));
  assign store_we = port_free && (host_state_q == HostWrite);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_state_q <= HostIdle;
      op_q         <= ChanOpRead;
      clearing_q   <= 1'b1;
      clear_row_q  <= '0;
    end else begin
      if (clearing_q) begin
        clear_row_q <= clear_row_q + 1'b1;
        clearing_q  <= (32'(clear_row_q) != NumChannels - 1);
      end
      if ((host_state_q == HostIdle) && req_valid_i) begin
        op_q <= req_op_i;
      end
      unique case (host_state_q)
        HostIdle: begin
          if (host_go) begin
            host_state_q <= HostRead;
          end else if (req_valid_i) begin
            host_state_q <= HostWait;
          end
        end
        HostWait: begin
          if (host_go) begin
            host_state_q <= HostRead;
          end
        end
        HostRead: host_state_q <= (op_q == ChanOpRead) ? HostIdle : HostWrite;
        default: begin
          if (store_we) begin
            host_state_q <= HostIdle;
          end
        end
      endcase
    end
  end

  always_comb begin
    ram_low_ce     = set_rd_valid_i || clearing_q || host_go || store_we;
    ram_high_ce    = clearing_q || host_go || store_we;
    ram_we         = clearing_q || store_we;
    ram_addr       = req_chan_i[RowAddrW-1:0];
    ram_low_wdata  = '0;
    ram_high_wdata = '0;
    if (set_rd_valid_i) begin
      ram_addr = set_rd_chan_i[RowAddrW-1:0];
    end else if (clearing_q) begin
      ram_addr = clear_row_q;
    end else begin
      ram_low_wdata[LowW-1:0]   = merged_low;
      ram_high_wdata[HighW-1:0] = merged_high;
    end
  end

  // The window RAM is in none of the power controller's sleep groups, so it never sleeps
  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(WinHalfW),
      .MACRO("fakeram7_64x256")
  ) u_win_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(1'b0),
      .ce_i   (ram_low_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_low_wdata),
      .rdata_o(ram_low_rdata)
  );

  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(WinHalfW),
      .MACRO("fakeram7_64x256")
  ) u_win_high (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(1'b0),
      .ce_i   (ram_high_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_high_wdata),
      .rdata_o(ram_high_rdata)
  );

  // Fields held in flops
  function automatic logic [AxilDataW-1:0] flop_word(int unsigned c, chan_field_t field);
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
      ChEpoch: word[EpochCountW-1:0] = epoch_q[c];
      ChData:  word[ChanDataW-1:0] = data_i[c];
      default: word = '0;
    endcase
    return word;
  endfunction

  // Fields held in the row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AxilDataW-1:0] row_word(win_low_t low, win_high_t high,
                                                    track_cfg_t track, chan_field_t field);
    logic [AxilDataW-1:0] word;
    word = '0;
    unique case (field)
      ChCfg:        word[CodeSlotW+1:0] = {low.open_loop, low.code_cfg.slot, low.code_cfg.source};
      ChTrack:      word = track_to_word(track);
      ChSeeds:      word[2*LfsrW-1:0] = {low.code_cfg.seed2, low.code_cfg.seed1};
      ChStartBlock: word = low.start_block;
      ChCodeChip:   word[ChipW-1:0] = low.code_phase.chip;
      ChCodeFrac:   word = low.code_phase.frac;
      ChCarrPhase:  word = low.carr_phase;
      ChCarrFreq:   word = low.carr_freq;
      ChCodeFreq:   word = low.code_freq;
      ChOlCodeInc:  word = high.ol_code_inc;
      ChOlCarrInc:  word = high.ol_carr_inc;
      ChOlEpoch:    word[EpochCountW-1:0] = high.ol_epoch;
      default:      word = '0;
    endcase
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Answers
  // A read answers the cycle after the row comes out, a write the cycle after the row goes
  // back. Start and open-loop fields come with every answer, from the row as it now stands.
  logic                       rsp_valid_q;
  logic       [AxilDataW-1:0] rd_data_q;
  win_start_t                 start_q;
  rates_t                     ol_rates_q;
  logic                       flop_field;

  assign flop_field = req_field_i inside {ChStatus, ChEpoch, ChData};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_low_q   <= '0;
      row_high_q  <= '0;
      flop_word_q <= '0;
      rsp_valid_q <= 1'b0;
      rd_data_q   <= '0;
      start_q     <= '0;
      ol_rates_q  <= '0;
    end else begin
      rsp_valid_q <= 1'b0;
      if (host_go) begin
        flop_word_q <= flop_word(32'(req_chan_i), req_field_i);
      end
      if (host_state_q == HostRead) begin
        row_low_q  <= rd_low;
        row_high_q <= rd_high;
        if (op_q == ChanOpRead) begin
          rsp_valid_q <= 1'b1;
          rd_data_q <= flop_field ? flop_word_q : row_word(
              rd_low, rd_high, track_latest, req_field_i
          );
          start_q.start_block <= rd_low.start_block;
          start_q.code_phase <= rd_low.code_phase;
          start_q.carr_phase <= rd_low.carr_phase;
          start_q.carr_freq <= rd_low.carr_freq;
          start_q.code_freq <= rd_low.code_freq;
          start_q.cfg <= track_latest;
          ol_rates_q.code_inc <= rd_high.ol_code_inc;
          ol_rates_q.carr_inc <= rd_high.ol_carr_inc;
        end
      end
      if (store_we) begin
        rsp_valid_q         <= 1'b1;
        start_q.start_block <= merged_low.start_block;
        start_q.code_phase  <= merged_low.code_phase;
        start_q.carr_phase  <= merged_low.carr_phase;
        start_q.carr_freq   <= merged_low.carr_freq;
        start_q.code_freq   <= merged_low.code_freq;
        start_q.cfg         <= merged_low.track[sel_q[req_chan_i]^pending_q[req_chan_i]];
        ol_rates_q.code_inc <= merged_high.ol_code_inc;
        ol_rates_q.carr_inc <= merged_high.ol_carr_inc;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rd_data_o   = rd_data_q;
  assign start_o     = start_q;
  assign ol_rates_o  = ol_rates_q;

  // Scheduler read
  // The flops that mark the slot in force are sampled with the RAM read, so the scheduler
  // sees one consistent setting even when an acknowledgement moves them in the next cycle.
  logic                   set_sel_q;
  logic                   set_pending_q;
  logic [EpochCountW-1:0] set_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_sel_q     <= 1'b0;
      set_pending_q <= 1'b0;
      set_epoch_q   <= '0;
    end else if (set_rd_valid_i) begin
      set_sel_q     <= sel_q[set_rd_chan_i];
      set_pending_q <= pending_q[set_rd_chan_i];
      set_epoch_q   <= pend_epoch_q[set_rd_chan_i];
    end
  end

  always_comb begin
    set_rd_data_o.cfg          = rd_low.track[set_sel_q];
    set_rd_data_o.pend.pending = set_pending_q;
    set_rd_data_o.pend.epoch   = set_epoch_q;
    set_rd_data_o.pend.cfg     = rd_low.track[!set_sel_q];
    set_rd_data_o.code_cfg     = rd_low.code_cfg;
  end

  // Flops beside the RAM, written with the row
  always_ff @(posedge store_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q     <= '0;
      sel_q        <= '0;
      pending_q    <= '0;
      pend_epoch_q <= '0;
      seen_gen_q   <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        seen_gen_q[c] <= status_i[c].gen;
        if (promote[c]) begin
          sel_q[c]     <= !sel_q[c];
          pending_q[c] <= 1'b0;
        end
      end
      if (store_we && (op_q == ChanOpHandoff)) begin
        source_q[req_chan_i] <= handoff_i.code_cfg.source;
      end
      if (store_we && (op_q == ChanOpWrite) && (req_field_i == ChCfg)) begin
        source_q[req_chan_i] <= req_data_i[0];
      end
      if (track_write) begin
        sel_q[req_chan_i]     <= sel_after;
        pending_q[req_chan_i] <= track_at_epoch;
        if (track_at_epoch) begin
          pend_epoch_q[req_chan_i] <= req_data_i[ApplyEpochLsb+:EpochCountW];
        end
      end
    end
  end

  assign code_source_o     = source_q;
  assign open_loop_valid_o = store_we && (op_q == ChanOpWrite) && (req_field_i == ChCfg);
  assign open_loop_chan_o  = req_chan_i;
  assign open_loop_o       = req_data_i[1+CodeSlotW];
  assign store_we_o        = store_we;

  // Storage clock request
  // The flops change only on a row write, an acknowledgement or a new generation of a channel.
  logic gen_moved;

  always_comb begin
    gen_moved = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      if (seen_gen_q[c] != status_i[c].gen) begin
        gen_moved = 1'b1;
      end
    end
  end

  assign clk_req_o = store_we || ack_valid_i || gen_moved;

  // Port clock request
  // The scheduler's read opens the port in the cycle it arrives. The answer of a read stays on
  // the RAM's outputs until the next access, so no edge is needed after it.
  assign port_req_o = set_rd_valid_i || req_valid_i || clearing_q || (host_state_q != HostIdle)
      || rsp_valid_q;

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

  `MSL_ASSERT_KNOWN(RequestKnown, req_valid_i, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(SettingsReadKnown, set_rd_valid_i, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(AckControlKnown, ack_valid_i, clk_i, rst_ni)
  `MSL_ASSERT(OneRequest, req_valid_i |-> (host_state_q == HostIdle), clk_i, rst_ni)
  `MSL_ASSERT(RequestHeld, (host_state_q != HostIdle) |-> $stable({req_chan_i, req_field_i,
                                                                   req_data_i, handoff_i}), clk_i,
              rst_ni)
  `MSL_ASSERT(
      WriteNotCommand,
      req_valid_i && (req_op_i == ChanOpWrite) |-> !(req_field_i inside {ChCmd, ChStatus, ChEpoch, ChData}),
      clk_i, rst_ni)
  `MSL_ASSERT(SettingsAfterClear, set_rd_valid_i |-> !clearing_q, clk_i, rst_ni)

  // A host access that finds the port taken by the row clear or a scheduler read
  `MSL_COVER(HostWaitsForPort, (host_state_q == HostIdle) && req_valid_i && !port_free, clk_i,
             rst_ni)

endmodule
