// Unit testbench for msl_meas: latch sequence, slots, joins with marked records and completion
`timescale 1ns / 1ps

module tb_msl_meas;
  import msl_pkg::*;

  import "DPI-C" function void tb_seed(int seed);
  import "DPI-C" function int unsigned tb_random();
  import "DPI-C" function longint unsigned tb_latch_sample(
    longint unsigned first,
    int unsigned     period_int,
    int unsigned     period_frac,
    int unsigned     k
  );

  localparam int unsigned NumLatches = 40;
  localparam longint unsigned LatchDistance = 67_584;
  localparam int unsigned MaxStep = 512;
  // Slots go in well before the advance; records of a latch arrive before the next one advances
  localparam longint unsigned SlotMargin = 8 * MaxStep;
  localparam longint unsigned ResolveAfter = 20_000;
  localparam int unsigned AdvanceLatency = 6;
  localparam int unsigned SlotSpacing = 8;
  // Edges from a slot write or a discard on the bench side until hold_o shows it
  localparam int unsigned HoldSettle = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  meas_cfg_t                       cfg;
  logic                            enable_set;
  sample_index_t                   sample_index;
  logic                            latch_valid;
  sample_index_t                   latch_sample;
  logic          [           15:0] latch_id;
  logic                            slot_valid;
  meas_slot_t                      slot;
  logic                            out_valid;
  data_out_t                       out;
  chan_status_t  [NumChannels-1:0] status;
  logic          [NumChannels-1:0] in_flight;
  logic                            rec_valid;
  record_t                         rec;
  logic          [           15:0] done_seq;
  logic          [            6:0] done_count;
  logic                            done;
  meas_done_t                      done_report;

  assign done_seq   = done_report.seq;
  assign done_count = done_report.count;
  assign done       = done_report.done;

  logic                            meas_busy;
  sample_index_t                   latch_after;
  meas_latch_t                     latch;
  meas_hold_t    [NumChannels-1:0] hold;

  assign latch_valid  = latch.valid;
  assign latch_sample = latch.sample;
  assign latch_after  = latch.after;
  assign latch_id     = latch.id;

  msl_meas u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .mem_sleep_i   (1'b0),
      .cfg_i         (cfg),
      .enable_set_i  (enable_set),
      .rs_i          ('0),
      .sample_index_i(sample_index),
      .latch_o       (latch),
      .hold_o        (hold),
      .slot_i        ('{valid: slot_valid, slot: slot}),
      .out_valid_i   (out_valid),
      .out_i         (out),
      .status_i      (status),
      .in_flight_i   (in_flight),
      .rec_valid_o   (rec_valid),
      .rec_o         (rec),
      .done_o        (done_report),
      .busy_o        (meas_busy)
  );

  // Channel model
  chan_state_e     state           [       NumChannels];
  gen_t            gen             [       NumChannels];
  bit              slot_live       [       NumChannels];
  meas_slot_t      slot_data       [       NumChannels];
  int unsigned     slot_latch      [       NumChannels];
  longint unsigned slot_cycle      [       NumChannels];
  // Marked record sent, measurement record not yet seen
  bit              record_due      [       NumChannels];

  // Latch and record bookkeeping
  longint unsigned latch_at        [    NumLatches + 2];
  int unsigned     expected_count  [    NumLatches + 2];
  int unsigned     received_count  [    NumLatches + 2];
  int unsigned     slots_of        [    NumLatches + 2];
  record_t         expected_queue  [                 $];
  int unsigned     model_seq;
  int unsigned     next_done;
  longint unsigned index_history   [AdvanceLatency + 1];
  bit              enabled;

  int unsigned     passed;
  int unsigned     failed;
  longint unsigned cycle;
  int unsigned     seed;
  int unsigned     records;
  int unsigned     discards;
  int unsigned     stale_slots;
  int unsigned     late_joins;
  int unsigned     last_slot_cycle;
  bit              last_out;
  // A stop while the marked record is still in data extraction keeps the slot for that record
  bit              flight_pending  [       NumChannels];
  int unsigned     flight_joins;
  // No new slots or records at the end of the run, so that the last records can arrive
  bit              draining;
  int unsigned     held_checks;
  int unsigned     wrapped_records;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return tb_random() % range;
  endfunction

  function automatic bit chance(int unsigned percent);
    return pick(100) < percent;
  endfunction

  // Expected image, field by field from the record table of the interface document
  function automatic record_t meas_image(meas_slot_t data, data_out_t marked_out, int unsigned seq,
                                         longint unsigned s);
    epoch_out_t marked;
    record_t    image;
    marked         = marked_out.epoch;
    image          = '0;
    image[7:0]     = 8'd2;
    image[13:8]    = data.chan;
    image[17:16]   = data.gen;
    image[21:20]   = marked.loop.mode;
    image[22]      = marked.loop.lock;
    image[47:32]   = 16'(seq);
    image[63:48]   = marked.loop.cn0;
    image[127:64]  = s;
    image[137:128] = data.code_phase.chip;
    image[191:160] = data.code_phase.frac;
    image[207:192] = data.epoch_count;
    image[239:224] = marked.rec.epoch;
    image[287:256] = data.carr_phase;
    image[319:288] = data.carr_cycles;
    image[351:320] = data.code_inc;
    image[383:352] = data.carr_inc;
    // Beats 6 and 7: data-extraction fields of the marked record
    image[399:384] = marked_out.data.bit_count;
    image[404:400] = marked_out.data.bit_epoch;
    image[408]     = marked_out.data.bit_sync;
    image[409]     = marked_out.data.frame_sync;
    image[410]     = marked_out.data.inverted;
    image[464:448] = marked_out.data.tow;
    return image;
  endfunction

  function automatic data_out_t random_out(int c, gen_t record_gen, bit marker);
    data_out_t value;
    value = {
      tb_random(),
      tb_random(),
      tb_random(),
      tb_random(),
      tb_random(),
      tb_random(),
      tb_random(),
      tb_random(),
      tb_random(),
      tb_random()
    };
    value.epoch.rec.chan = chan_t'(c);
    value.epoch.rec.gen = record_gen;
    value.epoch.rec.latch_marker = marker;
    value.epoch.loop.mode = loop_mode_e'(pick(3));
    return value;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_seed(int'(seed));
    cfg.enable = 1'b0;
    cfg.period_int = 32'd131_072 + pick(150_000);
    cfg.period_frac = 16'(pick(1 << 16));
    cfg.period_held = 1'b0;
    // First latches near a 2^32 boundary in half of the runs, to carry across the halves
    cfg.first = chance(50) ? 64'h1_0000_0000 - 64'(pick(600_000)) : 64'(100_000 + pick(1 << 30));
    cfg.first += 64'(pick(1 << 16)) << 32;
    if (seed == 1) begin
      cfg.period_int  = 32'd131_072;
      cfg.period_frac = 16'hFFFF;
    end
    for (int k = 0; k < NumLatches + 2; k++) begin
      latch_at[k] = tb_latch_sample(cfg.first, cfg.period_int, cfg.period_frac, k);
    end
    sample_index = cfg.first - 64'(pick(50_000));
    enable_set   = 1'b0;
    slot_valid   = 1'b0;
    slot         = '0;
    out_valid    = 1'b0;
    out          = '0;
    in_flight    = '0;
    for (int c = 0; c < NumChannels; c++) begin
      state[c] = chance(80) ? ChActive : ChIdle;
      gen[c] = gen_t'(pick(4));
      status[c] = '{
          state: state[c],
          gen: gen[c],
          cause: StopNone,
          refused: 1'b0,
          spacing_refused: 1'b0
      };
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    cfg.enable <= 1'b1;
    enable_set <= 1'b1;
    @(posedge clk);
    enable_set <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned     c;
      bit              slot_driven;
      bit              out_driven;
      longint unsigned threshold;
      data_out_t       marked;

      cycle++;
      for (int i = AdvanceLatency; i > 0; i--) index_history[i] = index_history[i-1];
      index_history[0] = sample_index;

      // Latch sequence
      if (latch_valid) begin
        if (!enabled) begin
          enabled = 1'b1;
          check(latch_id == 1, "the load after reset starts latch 1");
        end
        if (latch_id != 16'(model_seq + 1)) begin
          threshold = latch_at[model_seq] + LatchDistance;
          check(latch_id == 16'(model_seq + 2), $sformatf("latch id jumped to %0d", latch_id));
          check(index_history[2] >= threshold, $sformatf(
                "latch %0d advanced early at index %0d", model_seq, index_history[2]));
          model_seq++;
        end
        check(latch_sample == latch_at[model_seq] && latch.seq == 16'(model_seq), $sformatf(
              "latch %0d at %0d, expected %0d", latch.seq, latch_sample, latch_at[model_seq]));
        threshold = latch_at[model_seq] + LatchDistance;
        check(index_history[AdvanceLatency] < threshold, $sformatf(
              "latch %0d missed its advance", model_seq));
      end

      // Records
      if (rec_valid) begin
        records++;
        if (expected_queue.size() == 0) begin
          check(1'b0, "unexpected measurement record");
        end else begin
          check(rec == expected_queue[0], $sformatf("record %h, expected %h", rec, expected_queue[0]
                ));
          check(!hold[rec[13:8]].held, $sformatf(
                "channel %0d still holds its slot when its record is out", rec[13:8]));
          record_due[rec[13:8]] = 1'b0;
          if (expected_queue[0][95:64] > index_history[1][31:0]) wrapped_records++;
          received_count[rec[47:32]]++;
          void'(expected_queue.pop_front());
        end
      end

      // Completion
      if (done) begin
        check(done_seq == 16'(next_done), $sformatf(
              "done for %0d, expected %0d", done_seq, next_done));
        check(model_seq > next_done, "done before the latch advanced");
        check(done_count == 7'(expected_count[next_done]), $sformatf(
              "latch %0d done with %0d records, expected %0d",
              next_done,
              done_count,
              expected_count[next_done]
              ));
        check(received_count[next_done] == expected_count[next_done], $sformatf(
              "latch %0d done before its last record", next_done));
        next_done++;
      end

      // Held slots as the lane sees them
      for (int i = 0; i < NumChannels; i++) begin
        if (record_due[i] || (slot_live[i] && cycle - slot_cycle[i] >= HoldSettle)) begin
          check(hold[i].held && hold[i].gen == slot_data[i].gen, $sformatf(
                "channel %0d slot of generation %0d not shown held", i, slot_data[i].gen));
          held_checks++;
        end else if (!slot_live[i] && cycle - slot_cycle[i] >= HoldSettle) begin
          check(!hold[i].held, $sformatf("channel %0d shown held without a slot", i));
        end
      end

      // Stops and restarts
      for (int i = 0; i < NumChannels; i++) begin
        if (in_flight[i] && !flight_pending[i]) in_flight[i] <= 1'b0;
      end
      c = pick(NumChannels);
      if (chance(3) && !flight_pending[c]) begin
        if (state[c] == ChIdle) begin
          state[c] = ChActive;
          gen[c]   = gen[c] + 1'b1;
        end else if (chance(50)) begin
          state[c] = ChIdle;
        end else begin
          gen[c] = gen[c] + 1'b1;
        end
        if (slot_live[c] && cycle - slot_cycle[c] > SlotSpacing && chance(50)) begin
          flight_pending[c] = 1'b1;
          in_flight[c] <= 1'b1;
        end else if (slot_live[c]) begin
          slot_live[c]  = 1'b0;
          slot_cycle[c] = cycle;
          discards++;
        end
      end

      // Slots of the current latch
      slot_driven = 1'b0;
      c           = pick(NumChannels);
      if (enabled && !draining && cycle - last_slot_cycle >= SlotSpacing && state[c] == ChActive
          && !slot_live[c] && !(hold[c].held && hold[c].gen == gen[c])
          && cycle - slot_cycle[c] > SlotSpacing && chance(
              40
          ) && sample_index + SlotMargin < latch_at[model_seq] + LatchDistance &&
              sample_index >= latch_at[model_seq]) begin
        slot_data[c] = {
          tb_random(), tb_random(), tb_random(), tb_random(), tb_random(), tb_random(), tb_random()
        };
        slot_data[c].chan = chan_t'(c);
        slot_data[c].latch_id = 16'(model_seq + 1);
        slot_data[c].latch_low = latch_at[model_seq][31:0];
        slot_data[c].latch_seq = 16'(model_seq);
        if (chance(10)) begin
          slot_data[c].gen = gen[c] + gen_t'(1 + pick(3));
          stale_slots++;
        end else begin
          slot_data[c].gen = gen[c];
          slot_live[c]     = 1'b1;
          slot_latch[c]    = model_seq;
          slot_cycle[c]    = cycle;
          slots_of[model_seq]++;
        end
        slot <= slot_data[c];
        slot_driven     = 1'b1;
        last_slot_cycle = cycle;
      end
      slot_valid <= slot_driven;

      // Loop-engine records, at most one every other cycle. Slots left from the previous latch
      // are joined first once the writer is well past the current latch.
      out_driven = 1'b0;
      c          = pick(NumChannels);
      if (chance(50)) begin
        for (int i = 0; i < NumChannels; i++) begin
          if (slot_live[(c+i)%NumChannels]) begin
            c = (c + i) % NumChannels;
            break;
          end
        end
      end
      if (sample_index > latch_at[model_seq] + ResolveAfter) begin
        for (int i = 0; i < NumChannels; i++) begin
          if (slot_live[i] && slot_latch[i] < model_seq && state[i] == ChActive) c = i;
        end
      end
      for (int i = 0; i < NumChannels; i++) begin
        if (flight_pending[i] && in_flight[i]) c = i;
      end
      if (!draining && !last_out && flight_pending[c] && in_flight[c]) begin
        // The record that was in flight at the stop arrives with the slot's generation
        marked = random_out(c, slot_data[c].gen, 1'b1);
        out <= marked;
        expected_queue.push_back(meas_image(
                                 slot_data[c], marked, slot_latch[c], latch_at[slot_latch[c]]));
        if (slot_latch[c] < model_seq) late_joins++;
        expected_count[slot_latch[c]]++;
        record_due[c]     = 1'b1;
        slot_live[c]      = 1'b0;
        slot_cycle[c]     = cycle;
        flight_pending[c] = 1'b0;
        flight_joins++;
        out_driven = 1'b1;
      end else if (!draining && !last_out && chance(60)) begin
        if (slot_live[c] && state[c] == ChActive && cycle - slot_cycle[c] > SlotSpacing && (chance(
                2
            ) || (slot_latch[c] < model_seq && sample_index > latch_at[model_seq] + ResolveAfter))
                ) begin
          marked = random_out(c, gen[c], 1'b1);
          out <= marked;
          expected_queue.push_back(meas_image(
                                   slot_data[c], marked, slot_latch[c], latch_at[slot_latch[c]]));
          if (slot_latch[c] < model_seq) late_joins++;
          expected_count[slot_latch[c]]++;
          record_due[c] = 1'b1;
          slot_live[c]  = 1'b0;
          slot_cycle[c] = cycle;
          out_driven    = 1'b1;
        end else if (!slot_live[c] || chance(20)) begin
          out <= random_out(
              c,
              chance(
                  30
              ) ? gen[c] + 1'b1 : gen[c],
              !slot_live[c] && cycle - slot_cycle[c] > SlotSpacing && chance(
                  30)
          );
          out_driven = 1'b1;
        end
      end
      last_out = out_driven;
      out_valid <= out_driven;

      for (int i = 0; i < NumChannels; i++) begin
        status[i] <= '{
            state: state[i],
            gen: gen[i],
            cause: StopNone,
            refused: 1'b0,
            spacing_refused: 1'b0
        };
      end

      if (enabled) sample_index <= sample_index + 64'(pick(MaxStep + 1));
    end
  end

  // End of run
  initial begin
    wait (next_done >= NumLatches || cycle > 64'd400_000);
    draining = 1'b1;
    repeat (16) @(posedge clk);
    check(next_done >= NumLatches, $sformatf("only %0d latches completed", next_done));
    check(expected_queue.size() == 0, $sformatf("%0d records missing", expected_queue.size()));
    check(
        discards > 10 && stale_slots > 10 && records > 100 && late_joins > 10
          && records - late_joins > 5,
        $sformatf("mix %0d records %0d discards %0d stale", records, discards, stale_slots));
    $display("seed %0d: %0d latches, %0d records (%0d after the advance), %0d discards,", seed,
             next_done, records, late_joins, discards);
    $display("seed %0d: %0d stale slots, %0d joins after a stop, period %0d + %0d/65536", seed,
             stale_slots, flight_joins, cfg.period_int, cfg.period_frac);
    check(flight_joins > 2, $sformatf("only %0d joins after a stop", flight_joins));
    $display("seed %0d: %0d held slot checks, %0d records with the writer's low half wrapped", seed,
             held_checks, wrapped_records);
    check(held_checks > 1000, $sformatf("only %0d held slot checks", held_checks));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS seed %0d", seed);
    $finish;
  end

endmodule
