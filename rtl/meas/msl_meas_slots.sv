// Measurement slots and records
//
// The lane leaves the NCO state of each channel at the latch in that channel's slot, together with
// the low half of the latch sample and its sequence number, and the epoch record that carries the
// latch marker joins the slot into one measurement record. Because each slot carries its own
// latch, loads and advances while a lane job runs never cost a record. A latch is complete when it
// has advanced and every slot of it has been joined or discarded.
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
    input  sample_index_t                       sample_index_i,
    input  logic                                slot_valid_i,
    input  meas_slot_t                          slot_i,
    input  logic                                out_valid_i,
    input  data_out_t                           out_i,
    input  chan_status_t  [    NumChannels-1:0] status_i,
    input  logic          [    NumChannels-1:0] in_flight_i,
    output meas_hold_t    [    NumChannels-1:0] hold_o,
    output logic                                rec_valid_o,
    output record_t                             rec_o,
    output latch_seq_t                          done_seq_o,
    output logic          [LatchDoneCountW-1:0] done_count_o,
    output logic                                done_o,
    output logic                                busy_o
);

  localparam int unsigned IndexW = $clog2(NumChannels);
  localparam int unsigned SlotRamW = 256;
  localparam int unsigned JoinDepth = 2;
  localparam int unsigned HighW = SampleIndexW - LatchLowW;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [NumChannels-1:0] mask_t;

  // The RAM word is the slot without its channel, which is the address
  typedef struct packed {
    gen_t                   gen;
    latch_id_t              latch_id;
    logic [LatchLowW-1:0]   latch_low;
    latch_seq_t             latch_seq;
    code_phase_t            code_phase;
    logic [EpochCountW-1:0] epoch_count;
    logic [NcoW-1:0]        carr_phase;
    logic [NcoW-1:0]        carr_cycles;
    logic [NcoW-1:0]        code_inc;
    logic [NcoW-1:0]        carr_inc;
  } slot_word_t;

  localparam int unsigned SlotWordW = $bits(slot_word_t);

  // Parameter checks
  if (SlotWordW > SlotRamW) begin : gen_width_check
    $error("msl_meas_slots: a slot does not fit the 256-bit slot RAM word");
  end

  function automatic mask_t one_hot(index_t index);
    mask_t mask;
    mask        = '0;
    mask[index] = 1'b1;
    return mask;
  endfunction

  // Slot flags
  mask_t      slot_valid_q;
  mask_t      slot_live_q;
  mask_t      slot_counted_q;
  gen_t       slot_gen_q       [NumChannels];

  // Slot intake
  // The lane takes no latch while its channel holds a slot, so a held slot is refused only as a
  // guard, and the older latch then keeps its record.
  index_t     slot_index;
  logic       slot_offered;
  logic       slot_held;
  logic       slot_accept_d;
  logic       slot_accept;
  meas_slot_t slot_q;
  index_t     slot_write_index;
  logic       slot_current;

  assign slot_index = slot_i.chan[IndexW-1:0];
  assign slot_offered = slot_valid_i && (slot_i.gen == status_i[slot_index].gen)
      && (status_i[slot_index].state != ChIdle);
  assign slot_held = slot_live_q[slot_index] && (slot_gen_q[slot_index] == slot_i.gen);
  assign slot_accept_d = slot_offered && !slot_held;
  assign slot_write_index = slot_q.chan[IndexW-1:0];
  assign slot_current = slot_q.latch_id == id_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_accept <= 1'b0;
    end else begin
      slot_accept <= slot_accept_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_accept_d) begin
      slot_q <= slot_i;
    end
  end

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      hold_o[c].held = slot_live_q[c];
      hold_o[c].gen  = slot_gen_q[c];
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
  assign join_issue = (join_count_q != '0) && !slot_accept;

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
  slot_word_t          slot_word;
  logic [SlotRamW-1:0] slot_rdata;

  assign slot_word = '{
      gen: slot_q.gen,
      latch_id: slot_q.latch_id,
      latch_low: slot_q.latch_low,
      latch_seq: slot_q.latch_seq,
      code_phase: slot_q.code_phase,
      epoch_count: slot_q.epoch_count,
      carr_phase: slot_q.carr_phase,
      carr_cycles: slot_q.carr_cycles,
      code_inc: slot_q.code_inc,
      carr_inc: slot_q.carr_inc
  };

  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(SlotRamW),
      .MACRO("fakeram7_64x256")
  ) u_slots (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .ce_i   (slot_accept || join_issue),
      .we_i   (slot_accept),
      .addr_i (slot_accept ? slot_write_index : join_fifo_q[0].index),
      .wdata_i(SlotRamW'(slot_word)),
      .rdata_o(slot_rdata)
  );

  // Record assembly
  // The latch sample lies behind the writer by far less than 2^32 samples, so its upper half is
  // the writer's, less one when its low half is above the writer's.
  logic                    emit_q;
  meas_join_t              emit_join_q;
  slot_word_t              emit_slot;
  logic        [HighW-1:0] emit_high;
  meas_record_t            image;

  assign emit_slot = slot_word_t'(slot_rdata[SlotWordW-1:0]);
  assign emit_high = sample_index_i[SampleIndexW-1:LatchLowW]
      - HighW'(emit_slot.latch_low > sample_index_i[LatchLowW-1:0]);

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
    image.latch_seq    = emit_slot.latch_seq;
    image.cn0          = emit_join_q.cn0;
    image.latch_sample = {emit_high, emit_slot.latch_low};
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
  mask_t slot_counted_d;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      discard[c] = slot_valid_q[c] && !in_flight_i[c]
          && ((status_i[c].state == ChIdle) || (status_i[c].gen != slot_gen_q[c]));
    end
    slot_live_d = (slot_live_q & ~discard & ~(emit_q ? one_hot(emit_join_q.index) : '0)) |
        (slot_accept ? one_hot(slot_write_index) : '0);
    slot_counted_d = (slot_counted_q & slot_live_d)
        | (slot_accept && slot_current ? one_hot(slot_write_index) : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q   <= '0;
      slot_live_q    <= '0;
      slot_counted_q <= '0;
    end else begin
      slot_valid_q <= (slot_valid_q & ~discard & ~(claim ? one_hot(
          out_index
      ) : '0)) | (slot_accept ? one_hot(
          slot_write_index
      ) : '0);
      slot_live_q <= slot_live_d;
      slot_counted_q <= (enable_set_i || advance_i) ? '0 : slot_counted_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_accept) begin
      slot_gen_q[slot_write_index] <= slot_q.gen;
    end
  end

  // Completion
  // Only slots of the current latch count towards it, so slots taken before a load are counted by
  // no latch.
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

  assign emit_counted = emit_q && slot_counted_q[emit_join_q.index];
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
        waiting_q          <= slot_counted_d;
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
  assign busy_o = slot_accept || (join_count_q != '0) || emit_q || rec_valid_o || done_pending_q
      || done_q || (discard != '0);

  // Reserved bits
  logic unused_inputs;

  assign unused_inputs = ^{
      out_i.epoch.rec.acc, out_i.epoch.rec.cfg, out_i.epoch.rec.cfg_changed, out_i.epoch.loop.rates,
      slot_i.chan, out_i.epoch.rec.chan, slot_rdata[SlotRamW-1:SlotWordW], emit_slot.latch_id
  };

  // Assertions
  // The id given at the last load is kept for the checks alone.
  latch_id_t load_id_q;
  logic      join_matches;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_id_q <= '0;
    end else if (enable_set_i) begin
      load_id_q <= id_i + 1'b1;
    end
  end

  assign join_matches = emit_slot.gen == emit_join_q.gen;

  `MSL_ASSERT(SlotNeverHeld, slot_offered |-> !slot_held, clk_i, rst_ni)
  `MSL_ASSERT(LateSlotOnlyAcrossLoad,
              slot_accept && !slot_current |-> latch_id_t'(id_i - slot_q.latch_id)
              > latch_id_t'(id_i - load_id_q), clk_i, rst_ni)
  `MSL_ASSERT(JoinFifoNoOverflow, !(claim && !join_issue && join_count_q == 2'(JoinDepth)), clk_i,
              rst_ni)
  `MSL_ASSERT(JoinSlotMatches, emit_q |-> join_matches, clk_i, rst_ni)
  `MSL_ASSERT(CompleteBeforeNextAdvance, advance_i |-> !done_pending_q || complete, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(StrobesKnown, {enable_set_i, advance_i, slot_valid_i, out_valid_i}, clk_i,
                    rst_ni)

endmodule
