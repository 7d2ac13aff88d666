// Unit testbench for msl_meas: latch loads and advances while slots of earlier latches are pending
`timescale 1ns / 1ps

module tb_msl_meas_load;
  import msl_pkg::*;

  import "DPI-C" function void tb_seed(int seed);
  import "DPI-C" function int unsigned tb_random();
  import "DPI-C" function longint unsigned tb_latch_sample(
    longint unsigned first,
    int unsigned     period_int,
    int unsigned     period_frac,
    int unsigned     k
  );

  localparam int unsigned Rounds = 32;
  localparam int unsigned Channels = 12;
  localparam longint unsigned LatchDistance = 67_584;
  localparam longint unsigned MinPeriod = 131_072;
  localparam int unsigned AdvanceWait = 20;
  // Cycles after the last join or discard before a load, so that the unit has settled
  localparam int unsigned QuietCycles = 12;
  localparam int unsigned MaxFlights = 3;

  typedef enum int unsigned {
    LoadPending,
    ClearThenSet,
    LoadAdvanced
  } round_e;

  // What comes between a lane job taking its latch and handing back its slot
  typedef enum int unsigned {
    FlightLoad,
    FlightLoadAdvance,
    FlightTwoLoads,
    FlightLoadAdvanceTwice
  } flight_e;

  typedef enum int unsigned {
    StepLoad,
    StepAdvance
  } step_e;

  // Latch as the bench expects it, numbered from the load
  typedef struct {
    int unsigned             load;
    int unsigned             seq;
    longint unsigned sample;
    logic [15:0]             id;
  } latch_t;

  // Advanced latch waiting for its completion
  typedef struct {
    latch_t      latch;
    int unsigned open;
  } advanced_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  meas_cfg_t                       cfg;
  logic                            enable_set;
  sample_index_t                   sample_index;
  logic                            slot_valid;
  meas_slot_t                      slot;
  logic                            out_valid;
  data_out_t                       out;
  chan_status_t  [NumChannels-1:0] status;
  logic                            rec_valid;
  record_t                         rec;
  meas_done_t                      done_report;
  meas_latch_t                     latch;
  meas_hold_t    [NumChannels-1:0] hold;
  logic                            meas_busy;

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
      .in_flight_i   ('0),
      .rec_valid_o   (rec_valid),
      .rec_o         (rec),
      .done_o        (done_report),
      .busy_o        (meas_busy)
  );

  // Bench model
  latch_t                 current;
  longint unsigned        load_first;
  int unsigned            loads;
  logic            [15:0] next_id;
  bit                     live        [Channels];
  bit                     live_flight [Channels];
  // Flight kind of a slot that came after the last step, or -1
  int                     live_through[Channels];
  latch_t                 live_latch  [Channels];
  meas_slot_t             live_data   [Channels];
  gen_t                   gen         [Channels];
  int unsigned            records_of  [int unsigned];
  advanced_t              advanced    [       $];
  record_t                expected    [       $];
  int unsigned            quiet;

  // Slot held in the unit from its write until its record, as the lane must see it on hold_o
  bit                     held        [Channels];
  gen_t                   held_gen    [Channels];
  // A slot write or a stop on its way, when hold_o may show either
  bit                     settling    [Channels];
  // A lane job has taken the latch and not yet handed back its slot
  bit                     flying      [Channels];

  int unsigned            passed;
  int unsigned            failed;
  int unsigned            seed;
  int unsigned            old_records;
  int unsigned            late_slots;
  int unsigned            late_after_many;
  int unsigned            late_records;
  int unsigned            wrapped_records;
  int unsigned            wrapped_late;
  int unsigned            abandoned;
  int unsigned            reports;
  int unsigned            held_passes;
  int unsigned            held_checks;
  int unsigned            round_count [       3];
  int unsigned            flight_count[       4];
  // Wrapped records of slots that came after the last step, by flight kind
  int unsigned            wrapped_through[    4];

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return tb_random() % range;
  endfunction

  function automatic bit chance(int unsigned percent);
    return pick(100) < percent;
  endfunction

  // Expected image, field by field from the record table of the interface document
  function automatic record_t meas_image(meas_slot_t data, data_out_t marked_out, latch_t taken);
    epoch_out_t marked;
    record_t    image;
    marked         = marked_out.epoch;
    image          = '0;
    image[7:0]     = 8'd2;
    image[13:8]    = data.chan;
    image[17:16]   = data.gen;
    image[21:20]   = marked.loop.mode;
    image[22]      = marked.loop.lock;
    image[47:32]   = 16'(taken.seq);
    image[63:48]   = marked.loop.cn0;
    image[127:64]  = taken.sample;
    image[137:128] = data.code_phase.chip;
    image[191:160] = data.code_phase.frac;
    image[207:192] = data.epoch_count;
    image[239:224] = marked.rec.epoch;
    image[287:256] = data.carr_phase;
    image[319:288] = data.carr_cycles;
    image[351:320] = data.code_inc;
    image[383:352] = data.carr_inc;
    image[399:384] = marked_out.data.bit_count;
    image[404:400] = marked_out.data.bit_epoch;
    image[408]     = marked_out.data.bit_sync;
    image[409]     = marked_out.data.frame_sync;
    image[410]     = marked_out.data.inverted;
    image[464:448] = marked_out.data.tow;
    return image;
  endfunction

  function automatic data_out_t random_out(int c, bit marker);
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
    value.epoch.rec.gen = gen[c];
    value.epoch.rec.latch_marker = marker;
    value.epoch.loop.mode = loop_mode_e'(pick(3));
    return value;
  endfunction

  function automatic longint unsigned sample_of(int unsigned seq);
    return tb_latch_sample(load_first, cfg.period_int, cfg.period_frac, seq);
  endfunction

  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    quiet += cycles;
  endtask

  task automatic move_writer(longint unsigned to);
    if (to > sample_index) sample_index <= to;
    tick();
  endtask

  task automatic check_latch(string where);
    check(latch.id == current.id && latch.sample == current.sample
          && latch.seq == 16'(current.seq), $sformatf(
          "%s: latch id %0d seq %0d sample %0d, expected id %0d seq %0d sample %0d",
          where,
          latch.id,
          latch.seq,
          latch.sample,
          current.id,
          current.seq,
          current.sample
          ));
  endtask

  // MEAS_CTRL write with ENABLE set. Advanced latches that are not complete are abandoned.
  task automatic load(longint unsigned first);
    if (quiet < QuietCycles) tick(QuietCycles - quiet);
    foreach (advanced[i]) check(advanced[i].open != 0, "a complete latch was not reported");
    abandoned += advanced.size();
    advanced.delete();
    cfg.first  <= first;
    cfg.enable <= 1'b1;
    enable_set <= 1'b1;
    tick();
    enable_set <= 1'b0;
    loads++;
    next_id++;
    load_first = first;
    current    = '{load: loads, seq: 0, sample: first, id: next_id};
    tick(4);
    check_latch("load");
  endtask

  task automatic advance_latch();
    bit seen;
    move_writer(current.sample + LatchDistance + 64'(pick(3000)));
    seen = 1'b0;
    for (int i = 0; i < AdvanceWait && !seen; i++) begin
      tick();
      seen = latch.id != current.id;
    end
    check(seen, $sformatf("latch %0d did not advance", current.seq));
    quiet = 0;
    advanced.push_back('{latch: current, open: 0});
    for (int c = 0; c < Channels; c++) begin
      if (live[c] && live_latch[c].id == current.id) advanced[$].open++;
    end
    next_id++;
    current = '{
        load: loads,
        seq: current.seq + 1,
        sample : sample_of(current.seq + 1),
        id: next_id
    };
    check_latch("advance");
  endtask

  // The lane takes the latch at the start of the block and hands back with the slot its id, its
  // sequence number and the low half of its sample
  function automatic meas_slot_t take(int c);
    logic       [9*32-1:0] bits;
    meas_slot_t            data;
    for (int w = 0; w < 9; w++) bits[32*w+:32] = tb_random();
    data = bits[$bits(meas_slot_t)-1:0];
    data.chan = chan_t'(c);
    data.gen = gen[c];
    data.latch_id = latch.id;
    data.latch_low = latch.sample[LatchLowW-1:0];
    data.latch_seq = latch.seq;
    return data;
  endfunction

  task automatic deliver(int c, meas_slot_t data, latch_t taken, bit late, int through = -1);
    check(!live[c] && !held[c], "bench sent a second slot to a channel");
    settling[c] = 1'b1;
    slot       <= data;
    slot_valid <= 1'b1;
    tick();
    slot_valid <= 1'b0;
    live[c]         = 1'b1;
    live_flight[c]  = late;
    live_through[c] = through;
    live_latch[c]   = taken;
    live_data[c]    = data;
    flying[c]       = 1'b0;
    tick();
    held[c]     = 1'b1;
    held_gen[c] = data.gen;
    settling[c] = 1'b0;
  endtask

  // A load that close behind the last latch breaks the host rule, so the new latch can reach a
  // channel that still holds a slot of an earlier latch. The lane sees the slot on hold_o and takes
  // no latch for that channel, so the new latch completes without it.
  task automatic pass_held(int c);
    check_latch("held slot");
    check(hold[c].held && hold[c].gen == gen[c], $sformatf(
          "channel %0d holds a slot of latch %0d, hold_o shows held %0b gen %0d",
          c,
          live_latch[c].seq,
          hold[c].held,
          hold[c].gen
          ));
    held_passes++;
  endtask

  task automatic take_now(int c);
    check_latch("slot");
    deliver(c, take(c), current, 1'b0);
  endtask

  function automatic int find_advanced(logic [15:0] id);
    foreach (advanced[i]) if (advanced[i].latch.id == id) return i;
    return -1;
  endfunction

  // The marked record of a channel's slot
  task automatic send_marked(int c);
    data_out_t marked;
    int        waiting;
    marked = random_out(c, 1'b1);
    expected.push_back(meas_image(live_data[c], marked, live_latch[c]));
    if (live_latch[c].load != loads) old_records++;
    if (live_flight[c]) late_records++;
    if (sample_index[31:0] < live_latch[c].sample[31:0]) begin
      wrapped_records++;
      if (live_flight[c]) wrapped_late++;
      if (live_through[c] >= 0) wrapped_through[live_through[c]]++;
    end
    records_of[live_latch[c].load*65536+live_latch[c].seq]++;
    waiting = find_advanced(live_latch[c].id);
    if (waiting >= 0) advanced[waiting].open--;
    live[c] = 1'b0;
    out       <= marked;
    out_valid <= 1'b1;
    tick();
    out_valid <= 1'b0;
    tick();
    quiet = 0;
  endtask

  // A channel stopped with a pending slot, restarted with the next generation
  task automatic stop(int c);
    int waiting;
    waiting = find_advanced(live_latch[c].id);
    if (waiting >= 0) advanced[waiting].open--;
    live[c]     = 1'b0;
    settling[c] = 1'b1;
    status[c].state <= ChIdle;
    tick(3);
    held[c]     = 1'b0;
    settling[c] = 1'b0;
    gen[c]      = gen[c] + 1'b1;
    status[c] <= '{
        state: ChActive,
        gen: gen[c],
        cause: StopNone,
        refused: 1'b0,
        spacing_refused: 1'b0
    };
    tick(2);
    quiet = 0;
  endtask

  // A record without a slot or with a marker of another generation
  task automatic noise(int c);
    data_out_t value;
    value = random_out(c, !live[c]);
    if (live[c]) value.epoch.rec.gen = gen[c] + 1'b1;
    out       <= value;
    out_valid <= 1'b1;
    tick();
    out_valid <= 1'b0;
    tick();
  endtask

  function automatic int free_channel();
    int c;
    c = pick(Channels);
    for (int i = 0; i < Channels; i++) begin
      if (!live[(c+i)%Channels] && !held[(c+i)%Channels] && !flying[(c+i)%Channels]
          && !settling[(c+i)%Channels]) begin
        return (c + i) % Channels;
      end
    end
    return -1;
  endfunction

  function automatic int live_channel(bit old_only);
    int c;
    c = pick(Channels);
    for (int i = 0; i < Channels; i++) begin
      if (live[(c+i)%Channels] && (!old_only || live_latch[(c+i)%Channels].load != loads)) begin
        return (c + i) % Channels;
      end
    end
    return -1;
  endfunction

  // Joins, stops and noise in random order until no slot of the given kind is left
  task automatic resolve(bit old_only, int unsigned limit);
    int c;
    for (int unsigned n = 0; n < limit; n++) begin
      c = live_channel(old_only);
      if (c < 0) break;
      if (chance(10)) begin
        stop(c);
      end else begin
        send_marked(c);
      end
      if (chance(20)) noise(pick(Channels));
    end
  endtask

  task automatic take_some(int unsigned count);
    int c;
    for (int unsigned n = 0; n < count; n++) begin
      c = free_channel();
      if (c < 0) break;
      take_now(c);
    end
  endtask

  // Normal latches between the rounds, every slot joined before the next advance
  task automatic plain_latch();
    move_writer(current.sample + 64'(pick(4000)));
    take_some(1 + pick(4));
    if (chance(50)) resolve(1'b0, 1 + pick(2));
    advance_latch();
    resolve(1'b0, Channels);
  endtask

  // Lane jobs in flight: the latch they took, their slots and the step after which each comes
  flight_e     flight_kind;
  step_e       steps         [$];
  latch_t      flight_latch;
  int          flight_chan   [$];
  meas_slot_t  flight_data   [$];
  int unsigned flight_after  [$];

  // Lane jobs take the current latch. The first one hands its slot back after the last step.
  task automatic flight_take(flight_e kind);
    int c;

    unique case (kind)
      FlightLoad:             steps = '{StepLoad};
      FlightLoadAdvance:      steps = '{StepLoad, StepAdvance};
      FlightTwoLoads:         steps = '{StepLoad, StepLoad};
      FlightLoadAdvanceTwice: steps = '{StepLoad, StepAdvance, StepLoad, StepAdvance};
      default:                steps = '{StepLoad};
    endcase
    flight_count[kind]++;
    flight_kind = kind;

    check_latch("flight");
    flight_latch = current;
    flight_chan.delete();
    flight_data.delete();
    flight_after.delete();
    for (int n = 0; n < 1 + pick(MaxFlights); n++) begin
      c = free_channel();
      if (c < 0) break;
      flying[c] = 1'b1;
      flight_chan.push_back(c);
      flight_data.push_back(take(c));
      flight_after.push_back(n == 0 ? steps.size() - 1 : pick(steps.size()));
    end
  endtask

  // A close load breaks the host rule. Every other load keeps the minimum period clear of the
  // latches that the writer has reached, which all lie behind it.
  task automatic flight_steps(bit close);
    longint unsigned first;

    foreach (steps[i]) begin
      if (steps[i] == StepAdvance) begin
        advance_latch();
      end else begin
        first = sample_index + (close && i == 0 ? 64'(20_000 + pick(10_001))
            : MinPeriod + 64'(pick(50_000)));
        load(first);
      end
      foreach (flight_chan[j]) begin
        if (flight_after[j] == i) begin
          tick(pick(4));
          deliver(flight_chan[j], flight_data[j], flight_latch, 1'b1,
                  i == steps.size() - 1 ? int'(flight_kind) : -1);
          late_slots++;
          if (i > 0) late_after_many++;
        end
      end
    end
  endtask

  task automatic run_round(round_e kind, flight_e flight, bit wrap);
    int              c;
    int unsigned     plain;
    longint unsigned first;
    longint unsigned boundary;

    round_count[kind]++;
    plain = pick(3);
    first = sample_index + 64'(20_000 + pick(10_001));

    // Put the latch that the flight jobs take just below a 2^32 boundary, so that their records
    // come with the writer's low half below the latch's. No slot is pending at this point.
    if (wrap) begin
      boundary = (sample_index + 64'd4_000_000 | 64'hFFFF_FFFF) + 1;
      first = boundary - 64'(1 + pick(60_000))
          - tb_latch_sample(0, cfg.period_int, cfg.period_frac, plain + (kind == LoadAdvanced));
    end

    load(first);
    for (int n = plain; n > 0; n--) plain_latch();

    // Channels pass S, and some of their marked records come before the load
    move_writer(current.sample + 64'(100 + pick(6201)));
    take_some(2 + pick(6));
    if (chance(50)) resolve(1'b0, pick(2));

    if (kind == LoadAdvanced) begin
      advance_latch();
      if (chance(50)) resolve(1'b0, 1);
      move_writer(current.sample + 64'(pick(2000)));
    end

    flight_take(flight);

    if (kind == ClearThenSet) begin
      cfg.enable <= 1'b0;
      tick(3 + pick(20));
      move_writer(sample_index + 64'(pick(200_000)));
      tick(10);
      check_latch("clear");
    end

    flight_steps(flight == FlightLoad);

    // Old records before, while and after the new latch runs
    resolve(1'b1, pick(3));
    move_writer(current.sample + 64'(pick(4000)));
    c = live_channel(1'b1);
    if (c >= 0 && flight == FlightLoad) pass_held(c);
    take_some(1 + pick(4));
    resolve(1'b1, pick(3));
    if (chance(50)) resolve(1'b0, 1);
    advance_latch();
    resolve(1'b1, pick(3));
    resolve(1'b0, Channels);
    for (int n = pick(2); n > 0; n--) plain_latch();
  endtask

  // Records and completions against the bench model
  always @(posedge clk) begin
    if (rst_n) begin
      if (rec_valid) begin
        if (expected.size() == 0) begin
          check(1'b0, "unexpected measurement record");
        end else begin
          check(rec == expected[0], $sformatf(
                "record of channel %0d: seq %0d sample %0d, expected seq %0d sample %0d, image %h",
                rec[13:8],
                rec[47:32],
                rec[127:64],
                expected[0][47:32],
                expected[0][127:64],
                rec
                ));
          void'(expected.pop_front());
        end
      end
      if (done_report.done) begin
        reports++;
        if (advanced.size() == 0) begin
          check(1'b0, $sformatf("done for latch %0d, none expected", done_report.seq));
        end else begin
          check(advanced[0].open == 0, $sformatf("latch %0d done with slots open", done_report.seq
                ));
          check(
              done_report.seq == 16'(advanced[0].latch.seq) && done_report.count
                == 7'(records_of[advanced[0].latch.load*65536+advanced[0].latch.seq]),
              $sformatf(
              "done for latch %0d with %0d records, expected latch %0d with %0d",
              done_report.seq,
              done_report.count,
              advanced[0].latch.seq,
              records_of[advanced[0].latch.load*65536+advanced[0].latch.seq]
              ));
          void'(advanced.pop_front());
        end
      end
    end
  end

  // Held slots, checked away from the clock edge. A channel's slot is released in the cycle in
  // which its record comes out.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (c < Channels && settling[c]) continue;
        if (rec_valid && rec[13:8] == 6'(c)) begin
          check(c < Channels && held[c], $sformatf("record of channel %0d, which holds no slot", c));
          check(!hold[c].held, $sformatf("channel %0d still held with its record out", c));
          if (c < Channels) held[c] = 1'b0;
        end else if (c < Channels && held[c]) begin
          check(hold[c].held && hold[c].gen == held_gen[c], $sformatf(
                "channel %0d holds a slot of generation %0d, hold_o shows held %0b gen %0d",
                c,
                held_gen[c],
                hold[c].held,
                hold[c].gen
                ));
          held_checks++;
        end else begin
          check(!hold[c].held, $sformatf("channel %0d shown held without a slot", c));
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_seed(int'(seed));
    cfg.enable      = 1'b0;
    cfg.period_int  = 32'd131_072 + pick(150_000);
    cfg.period_frac = 16'(pick(1 << 16));
    cfg.period_held = 1'b0;
    cfg.first       = '0;
    sample_index    = chance(50) ? 64'h1_0000_0000 - 64'(pick(4_000_000)) : 64'(pick(1 << 30));
    sample_index += 64'(pick(1 << 20)) << 32;
    enable_set      = 1'b0;
    slot_valid      = 1'b0;
    slot            = '0;
    out_valid       = 1'b0;
    out             = '0;
    next_id         = '0;
    for (int c = 0; c < Channels; c++) begin
      live[c]     = 1'b0;
      held[c]     = 1'b0;
      settling[c] = 1'b0;
      flying[c]   = 1'b0;
      gen[c]      = '0;
    end
    for (int c = 0; c < NumChannels; c++) begin
      status[c] = '{
          state: ChActive,
          gen: '0,
          cause: StopNone,
          refused: 1'b0,
          spacing_refused: 1'b0
      };
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    tick(3);

    for (int r = 0; r < Rounds; r++) run_round(round_e'(pick(3)), flight_e'(r % 4), r % 8 < 4);
    tick(QuietCycles);

    check(expected.size() == 0, $sformatf("%0d records missing", expected.size()));
    check(advanced.size() == 0, $sformatf("%0d latches not reported", advanced.size()));
    foreach (held[c]) check(!held[c], $sformatf("channel %0d still holds a slot", c));
    check(old_records > 10 && late_records > 20 && late_after_many > 5 && wrapped_late > 5
          && abandoned > 2 && reports > 20 && held_passes > 1 && held_checks > 1000, $sformatf(
          {"mix: %0d old records, %0d late records, %0d late after two steps, %0d late wrapped, ",
           "%0d abandoned, %0d reports, %0d held passed, %0d held checks"},
          old_records,
          late_records,
          late_after_many,
          wrapped_late,
          abandoned,
          reports,
          held_passes,
          held_checks
          ));
    check(round_count[0] > 0 && round_count[1] > 0 && round_count[2] > 0,
          "a kind of round missing");
    check(flight_count[0] > 0 && flight_count[1] > 0 && flight_count[2] > 0 && flight_count[3] > 0,
          "a kind of flight missing");
    check(wrapped_through[1] > 0 && wrapped_through[2] > 0 && wrapped_through[3] > 0, $sformatf(
          "wrapped records after the whole flight: %0d load and advance, %0d two loads, %0d twice",
          wrapped_through[1],
          wrapped_through[2],
          wrapped_through[3]
          ));
    $display("seed %0d: %0d loads, %0d old records, %0d late slots, %0d abandoned, %0d reports,",
             seed, loads, old_records, late_slots, abandoned, reports);
    $display("seed %0d: %0d late records, %0d of them after two steps or more, %0d wrapped,", seed,
             late_records, late_after_many, wrapped_late);
    $display("seed %0d: %0d records wrapped in all, %0d held channels passed, %0d held checks",
             seed, wrapped_records, held_passes, held_checks);
    $display("seed %0d: wrapped after the whole flight: %0d load, %0d load and advance, %0d two loads,",
             seed, wrapped_through[0], wrapped_through[1], wrapped_through[2]);
    $display("seed %0d: %0d load and advance twice", seed, wrapped_through[3]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS seed %0d", seed);
    $finish;
  end

endmodule
