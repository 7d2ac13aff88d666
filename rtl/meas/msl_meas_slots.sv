// Measurement slots and records
//
// The lane leaves the NCO state of each channel at the latch in that channel's slot, and the
// epoch record that carries the latch marker joins the slot into one measurement record. Each slot
// points into a small table of latches, so its record names the latch it took even after a load. A
// latch is complete when it has advanced and every slot it started has been joined or discarded.
`include "msl_assert.svh"

module msl_meas_slots
  import msl_pkg::*;
  import msl_data_pkg::status_beats;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                mem_sleep_i,
    input  logic                                enable_set_i,
    input  logic                                advance_i,
    input  latch_seq_t                          seq_i,
    input  latch_id_t                           id_i,
    input  sample_index_t                       latch_sample_i,
    input  logic                                slot_valid_i,
    input  meas_slot_t                          slot_i,
    input  logic                                out_valid_i,
    input  data_out_t                           out_i,
    input  chan_status_t  [    NumChannels-1:0] status_i,
    input  logic          [    NumChannels-1:0] in_flight_i,
    output logic                                rec_valid_o,
    output record_t                             rec_o,
    output latch_seq_t                          done_seq_o,
    output logic          [LatchDoneCountW-1:0] done_count_o,
    output logic                                done_o,
    output logic                                busy_o
);

  localparam int unsigned IndexW = $clog2(NumChannels);
  localparam int unsigned SlotRamW = 256;
  localparam int unsigned SlotDataW = $bits(meas_slot_t);
  localparam int unsigned JoinDepth = 2;
  localparam int unsigned TableDepth = 4;
  localparam int unsigned EntryW = $clog2(TableDepth);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [NumChannels-1:0] mask_t;
  typedef logic [EntryW-1:0] entry_t;

  function automatic mask_t one_hot(index_t index);
    mask_t mask;
    mask        = '0;
    mask[index] = 1'b1;
    return mask;
  endfunction

  // Slot flags
  mask_t      slot_valid_q;
  mask_t      slot_live_q;
  gen_t       slot_gen_q       [NumChannels];
  entry_t     slot_entry_q     [NumChannels];

  // Slot intake
  // A channel keeps one slot. A load can put the new latch before the marked record of a slot
  // that the channel still holds, and we then refuse the new slot so that the older latch keeps
  // its record.
  index_t     slot_index;
  logic       slot_offered;
  logic       slot_held;
  logic       slot_current;
  logic       slot_write_q;
  meas_slot_t slot_q;
  index_t     slot_write_index;

  assign slot_index = slot_i.chan[IndexW-1:0];
  assign slot_offered = slot_valid_i && (slot_i.gen == status_i[slot_index].gen)
      && (status_i[slot_index].state != ChIdle);
  assign slot_held = slot_live_q[slot_index] && (slot_gen_q[slot_index] == slot_i.gen);
  assign slot_current = slot_offered && !slot_held;
  assign slot_write_index = slot_q.chan[IndexW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_write_q <= 1'b0;
    end else begin
      slot_write_q <= slot_current;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_current) begin
      slot_q <= slot_i;
    end
  end

  // Latch table
  // An entry keeps the sample and sequence number of a latch while slots point to it. The current
  // latch is read from the latch registers and written into its entry when the next one starts. A
  // slot finds its entry by the latch id that the lane hands back, and only the current latch and
  // the one before it can still be taken, the latter by a lane job that straddles a load.
  entry_t                         current_entry_q;
  logic                           current_held_q;
  entry_t                         previous_entry_q;
  logic                           previous_held_q;
  sample_index_t                  entry_sample_q   [TableDepth];
  latch_seq_t                     entry_seq_q      [TableDepth];
  logic                           new_latch;
  logic                           write_current;
  logic                           write_previous;
  logic                           slot_accept;
  entry_t                         write_entry;
  logic          [TableDepth-1:0] entry_used;
  logic          [TableDepth-1:0] entry_free;
  entry_t                         free_entry;

  assign new_latch      = enable_set_i || advance_i;
  assign write_current  = current_held_q && (slot_q.latch_id == id_i);
  assign write_previous = previous_held_q && (slot_q.latch_id == id_i - 1'b1);
  assign slot_accept    = slot_write_q && (write_current || write_previous);
  assign write_entry    = write_current ? current_entry_q : previous_entry_q;

  always_comb begin
    for (int e = 0; e < TableDepth; e++) begin
      entry_used[e] = slot_accept && (write_entry == entry_t'(e));
      for (int c = 0; c < NumChannels; c++) begin
        entry_used[e] |= slot_live_q[c] && (slot_entry_q[c] == entry_t'(e));
      end
      entry_free[e] = !entry_used[e] && !(current_held_q && (current_entry_q == entry_t'(e)));
    end
    free_entry = '0;
    for (int e = TableDepth - 1; e >= 0; e--) begin
      if (entry_free[e]) begin
        free_entry = entry_t'(e);
      end
    end
  end

  // A new latch that finds every entry in use gets none, and its slots are refused.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_entry_q  <= '0;
      current_held_q   <= 1'b0;
      previous_entry_q <= '0;
      previous_held_q  <= 1'b0;
    end else if (new_latch) begin
      current_entry_q  <= free_entry;
      current_held_q   <= entry_free != '0;
      previous_entry_q <= current_entry_q;
      previous_held_q  <= current_held_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_latch && current_held_q) begin
      entry_sample_q[current_entry_q] <= latch_sample_i;
      entry_seq_q[current_entry_q]    <= seq_i;
    end
  end

  // Join requests
  index_t           out_index;
  logic             claim;
  meas_join_t       join_fifo_q  [JoinDepth];
  logic       [1:0] join_count_q;
  logic             join_issue;

  assign out_index = out_i.epoch.rec.chan[IndexW-1:0];
  assign claim      = out_valid_i && out_i.epoch.rec.latch_marker && slot_valid_q[out_index]
      && (slot_gen_q[out_index] == out_i.epoch.rec.gen);

  // Slot writes own the RAM port. Joins come at most one every other cycle, so two entries cover
  // the cycle lost to a slot write.
  assign join_issue = (join_count_q != '0) && !slot_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_count_q <= '0;
    end else begin
      join_count_q <= join_count_q + 2'(claim) - 2'(join_issue);
    end
  end

  always_ff @(posedge clk_i) begin
    if (join_issue) begin
      join_fifo_q[0] <= join_fifo_q[1];
    end
    if (claim) begin
      join_fifo_q[1'(join_count_q-2'(join_issue))] <= '{
          index: out_index,
          gen: out_i.epoch.rec.gen,
          mode: out_i.epoch.loop.mode,
          lock: out_i.epoch.loop.lock,
          cn0: out_i.epoch.loop.cn0,
          epoch: out_i.epoch.rec.epoch,
          data: out_i.data
      };
    end
  end

  // Slot RAM
  logic [SlotRamW-1:0] slot_rdata;

  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(SlotRamW),
      .MACRO("fakeram7_64x256")
  ) u_slots (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .ce_i   (slot_write_q || join_issue),
      .we_i   (slot_accept),
      .addr_i (slot_write_q ? slot_write_index : join_fifo_q[0].index),
      .wdata_i(SlotRamW'(slot_q)),
      .rdata_o(slot_rdata)
  );

  // Record assembly
  logic         emit_q;
  meas_join_t   emit_join_q;
  meas_slot_t   emit_slot;
  entry_t       emit_entry;
  logic         emit_current;
  meas_record_t image;

  assign emit_slot    = meas_slot_t'(slot_rdata[SlotDataW-1:0]);
  assign emit_entry   = slot_entry_q[emit_join_q.index];
  assign emit_current = current_held_q && (emit_entry == current_entry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q <= 1'b0;
    end else begin
      emit_q <= join_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (join_issue) begin
      emit_join_q <= join_fifo_q[0];
    end
  end

  always_comb begin
    image              = '0;
    image.rec_type     = RecMeas;
    image.chan         = chan_t'(emit_join_q.index);
    image.gen          = emit_join_q.gen;
    image.mode         = emit_join_q.mode;
    image.lock         = emit_join_q.lock;
    image.latch_seq    = emit_current ? seq_i : entry_seq_q[emit_entry];
    image.cn0          = emit_join_q.cn0;
    image.latch_sample = emit_current ? latch_sample_i : entry_sample_q[emit_entry];
    image.code_chip    = emit_slot.code_phase.chip;
    image.code_frac    = emit_slot.code_phase.frac;
    image.prompt_epoch = emit_slot.epoch_count;
    image.marked_epoch = emit_join_q.epoch;
    image.carr_phase   = emit_slot.carr_phase;
    image.carr_cycles  = emit_slot.carr_cycles;
    image.code_inc     = emit_slot.code_inc;
    image.carr_inc     = emit_slot.carr_inc;
    image.data         = status_beats(emit_join_q.data);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_o <= 1'b0;
    end else begin
      rec_valid_o <= emit_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_q) begin
      rec_o <= image;
    end
  end

  // Slot discards
  // A slot whose channel went idle or restarted will never see its marked record, so it is
  // dropped here to let the latch complete. A channel can go idle while its last record is still
  // in data extraction, so the slot is kept until that record has arrived.
  mask_t discard;
  mask_t slot_live_d;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      discard[c] = slot_valid_q[c] && !in_flight_i[c]
          && ((status_i[c].state == ChIdle) || (status_i[c].gen != slot_gen_q[c]));
    end
    slot_live_d = (slot_live_q & ~discard & ~(emit_q ? one_hot(emit_join_q.index) : '0)) |
        (slot_accept ? one_hot(slot_write_index) : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_live_q  <= '0;
    end else begin
      slot_valid_q <= (slot_valid_q & ~discard & ~(claim ? one_hot(
          out_index
      ) : '0)) | (slot_accept ? one_hot(
          slot_write_index
      ) : '0);
      slot_live_q <= slot_live_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_accept) begin
      slot_gen_q[slot_write_index]   <= slot_q.gen;
      slot_entry_q[slot_write_index] <= write_entry;
    end
  end

  // Completion
  // Only slots of the current latch count towards it, so slots taken before a load are counted by
  // no latch.
  mask_t                       current_slots;
  logic                        emit_counted;
  mask_t                       waiting_q;
  logic                        done_pending_q;
  logic  [      LatchSeqW-1:0] done_pending_seq_q;
  logic  [LatchDoneCountW-1:0] open_count_q;
  logic  [LatchDoneCountW-1:0] closing_count_q;
  logic                        emit_closing;
  logic                        complete;
  logic                        done_q;
  logic  [      LatchSeqW-1:0] done_seq_q;
  logic  [LatchDoneCountW-1:0] done_count_q;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      current_slots[c] = current_held_q && (slot_entry_q[c] == current_entry_q);
    end
    if (slot_accept) begin
      current_slots[slot_write_index] = write_current;
    end
    current_slots &= slot_live_d;
  end

  assign emit_counted = emit_q && emit_current;
  assign emit_closing = emit_q && waiting_q[emit_join_q.index];
  assign complete     = done_pending_q && (waiting_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q          <= '0;
      done_pending_q     <= 1'b0;
      done_pending_seq_q <= '0;
      open_count_q       <= '0;
      closing_count_q    <= '0;
      done_q             <= 1'b0;
      done_seq_q         <= '0;
      done_count_q       <= '0;
    end else begin
      done_q <= complete;
      if (complete) begin
        done_seq_q     <= done_pending_seq_q;
        done_count_q   <= closing_count_q;
        done_pending_q <= 1'b0;
      end

      if (enable_set_i) begin
        waiting_q       <= '0;
        done_pending_q  <= 1'b0;
        open_count_q    <= '0;
        closing_count_q <= '0;
      end else if (advance_i) begin
        waiting_q          <= current_slots;
        done_pending_q     <= 1'b1;
        done_pending_seq_q <= seq_i;
        open_count_q       <= '0;
        closing_count_q    <= open_count_q + LatchDoneCountW'(emit_counted);
      end else begin
        waiting_q <= waiting_q & slot_live_d;
        if (emit_closing) begin
          closing_count_q <= closing_count_q + 1'b1;
        end else if (emit_counted) begin
          open_count_q <= open_count_q + 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;
  assign done_seq_o = done_seq_q;
  assign done_count_o = done_count_q;

  // Work inside the slots
  // A slot that must be dropped also needs an edge.
  assign busy_o = slot_write_q || (join_count_q != '0) || emit_q || rec_valid_o || done_pending_q
      || done_q || (discard != '0);

  // Reserved bits
  logic unused_inputs;

  assign unused_inputs = ^{
      out_i.epoch.rec.acc, out_i.epoch.rec.cfg, out_i.epoch.rec.cfg_changed, out_i.epoch.loop.rates,
      slot_i.chan, out_i.epoch.rec.chan, slot_rdata[SlotRamW-1:SlotDataW], emit_slot.chan,
      emit_slot.gen, emit_slot.latch_id
  };

  // Assertions
  // The entry ids and the way the previous latch ended are kept for the checks alone.
  latch_id_t entry_id_q        [TableDepth];
  logic      previous_loaded_q;
  logic      join_matches;
  logic      held_slot_old;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_loaded_q <= 1'b0;
    end else if (new_latch) begin
      previous_loaded_q <= enable_set_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_latch && (entry_free != '0)) begin
      entry_id_q[free_entry] <= id_i + 1'b1;
    end
  end

  assign join_matches = (emit_slot.chan[IndexW-1:0] == emit_join_q.index)
      && (emit_slot.gen == emit_join_q.gen);
  assign held_slot_old = !waiting_q[slot_index] && !(current_held_q
      && (slot_entry_q[slot_index] == current_entry_q));

  `MSL_ASSERT(SlotHeldOnlyAcrossLoad, slot_offered && slot_held |-> held_slot_old, clk_i, rst_ni)
  `MSL_ASSERT(PreviousLatchOnlyAcrossLoad, slot_accept && !write_current |-> previous_loaded_q,
              clk_i, rst_ni)
  `MSL_ASSERT(LatchTableRoom, new_latch |-> entry_free != '0, clk_i, rst_ni)
  `MSL_ASSERT(JoinFifoNoOverflow, !(claim && !join_issue && join_count_q == 2'(JoinDepth)), clk_i,
              rst_ni)
  `MSL_ASSERT(JoinSlotOfItsLatch,
              emit_q |-> emit_slot.latch_id == (emit_current ? id_i : entry_id_q[emit_entry]),
              clk_i, rst_ni)
  `MSL_ASSERT(JoinSlotMatches, emit_q |-> join_matches, clk_i, rst_ni)
  `MSL_ASSERT(CompleteBeforeNextAdvance, advance_i |-> !done_pending_q || complete, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(StrobesKnown, {enable_set_i, advance_i, slot_valid_i, out_valid_i}, clk_i,
                    rst_ni)

endmodule
