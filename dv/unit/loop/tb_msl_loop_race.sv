// Directed races between a record in the loop engine and a start or open-loop update of its channel
`timescale 1ns / 1ps

module tb_msl_loop_race;
  import msl_pkg::*;

  import "DPI-C" function void tb_seed(int seed);
  import "DPI-C" function int unsigned tb_random();
  import "DPI-C" function int unsigned tb_code_inc(
    int unsigned code_freq,
    int unsigned rate_k
  );
  import "DPI-C" function int unsigned tb_carr_inc(
    int          carr_freq,
    int unsigned rate_k
  );
  import "DPI-C" function int tb_spacing_legal(
    int unsigned code_inc,
    int unsigned spacing
  );

  localparam int unsigned RateK = 788_129_935;
  // Grant bound, control stages and the 53-stage closed-loop datapath
  localparam int unsigned AckTimeout = 4 * NumChannels + 4 + 40 + 53;
  localparam int unsigned SweepDelays = 14;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_sleep = 1'b0;

  always #1 clk = !clk;

  // DUT connections
  logic          [           31:0] rate_k;
  logic                            start_valid;
  logic                            start_ready;
  loop_start_t                     start;
  logic                            ol_valid;
  ol_update_t                      ol;
  logic          [NumChannels-1:0] open_loop;
  logic                            rec_valid;
  epoch_rec_t                      rec;
  chan_status_t  [NumChannels-1:0] status;
  logic                            cmd_valid;
  logic                            cmd_ready;
  sched_cmd_t                      cmd;
  logic                            ack_valid;
  epoch_ack_t                      ack;
  chan_t                           rate_rd_chan;
  rates_t                          rate_rd_data;
  logic                            out_valid;
  epoch_out_t                      out;
  logic                            reg_rsp_valid;
  unit_reg_rsp_t                   reg_rsp;
  logic                            loss_of_lock;

  logic                            loop_busy;

  // CH_CFG.OPEN_LOOP as the host forwards it, one changed channel per cycle
  logic                            open_loop_valid;
  chan_t                           open_loop_chan;
  logic                            open_loop_bit;
  logic          [NumChannels-1:0] open_sent;

  tb_open_loop_forward u_open_loop (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .open_loop_i(open_loop),
      .valid_o    (open_loop_valid),
      .chan_o     (open_loop_chan),
      .bit_o      (open_loop_bit),
      .sent_o     (open_sent)
  );

  host_loop_t host_loop;

  assign host_loop = '{
          start_valid: start_valid,
          start: start,
          ol_valid: ol_valid,
          ol: ol,
          open_loop_valid: open_loop_valid,
          open_loop_chan: open_loop_chan,
          open_loop: open_loop_bit
      };

  sched_cmd_write_t cmd_write;
  epoch_ack_write_t ack_write;
  loop_out_write_t  out_write;

  assign cmd_valid = cmd_write.valid;
  assign cmd       = cmd_write.cmd;
  assign ack_valid = ack_write.valid;
  assign ack       = ack_write.ack;
  assign out_valid = out_write.valid;
  assign out       = out_write.out;

  msl_loop_engine u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .mem_sleep_i     (mem_sleep),
      .rate_k_i        (rate_k),
      .rs_rate_k_i     ('0),
      .rs_scale_i      ('0),
      .rs_commit_i     (1'b0),
      .rescale_i       ('0),
      .rescale_ready_o (),
      .host_i          (host_loop),
      .start_ready_o   (start_ready),
      .rec_valid_i     (rec_valid),
      .rec_i           (rec),
      .status_i        (status),
      .cmd_o           (cmd_write),
      .cmd_ready_i     (cmd_ready),
      .ack_o           (ack_write),
      .rate_rd_chan_i  (rate_rd_chan),
      .rate_rd_data_o  (rate_rd_data),
      .out_o           (out_write),
      .reg_req_valid_i (1'b0),
      .reg_req_i       ('0),
      .reg_rsp_valid_o (reg_rsp_valid),
      .reg_rsp_o       (reg_rsp),
      .bit_sync_valid_i(1'b0),
      .bit_sync_i      ('0),
      .loss_of_lock_o  (loss_of_lock),
      .busy_o          (loop_busy)
  );

  // Scheduler view of each channel
  chan_state_e            state             [NumChannels];
  gen_t                   gen               [NumChannels];
  rates_t                 table_ref         [NumChannels];

  // Records posted and not yet acknowledged, and what came back
  bit                     outstanding       [NumChannels];
  epoch_rec_t             posted            [NumChannels];
  int unsigned            acks_seen         [NumChannels];
  epoch_out_t             last_out          [NumChannels];
  longint unsigned        last_ack_cycle    [NumChannels];

  // Start in progress
  bit                     command_expected;
  sched_cmd_t             expected_cmd;
  bit                     init_seen;
  bit                     init_accepted;
  longint unsigned        init_cycle;
  longint unsigned        start_taken_cycle;

  // Record of the old generation sent in the cycle after a restart
  bit                     stale_armed;
  bit                     stale_driving;
  bit                     stale_sent;
  int                     stale_chan;
  gen_t                   stale_gen;
  logic            [15:0] stale_epoch;

  int unsigned            passed;
  int unsigned            failed;
  longint unsigned        cycle;
  int unsigned            seed;
  int unsigned            late_updates;
  int unsigned            ready_percent;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic rates_t random_rates();
    return '{code_inc: tb_random(), carr_inc: tb_random()};
  endfunction

  function automatic epoch_rec_t make_record(int c, gen_t record_gen, logic [15:0] epoch);
    epoch_rec_t value;
    value              = '0;
    value.chan         = chan_t'(c);
    value.gen          = record_gen;
    value.epoch        = epoch;
    value.acc          = {tb_random(), tb_random(), tb_random(), tb_random()};
    value.cfg          = track_cfg_t'(tb_random() % (1 << $bits(track_cfg_t)));
    value.cfg_changed  = tb_random() % 2;
    value.latch_marker = 1'b0;
    return value;
  endfunction

  // A legal start: a code rate near 1.023 MHz at 40/7 MHz and spacing 0
  function automatic loop_start_t make_start(int c);
    loop_start_t value;
    value                 = '0;
    value.chan            = chan_t'(c);
    value.start_block     = tb_random();
    value.code_phase.chip = chip_t'(tb_random() % 1023);
    value.code_phase.frac = tb_random();
    value.carr_phase      = tb_random();
    value.carr_freq       = int'(tb_random() % 2_000_000) - 1_000_000;
    value.code_freq       = 261_888_000 + tb_random() % 4096;
    value.cfg.spacing_m1  = '0;
    value.cfg.int_len_m1  = IntLenW'(tb_random() % 32);
    value.cfg.profile     = ProfileW'(tb_random() % 4);
    return value;
  endfunction

  function automatic sched_cmd_t init_for(loop_start_t value);
    sched_cmd_t result;
    result = '{
        chan: value.chan,
        refuse: !tb_spacing_legal(tb_code_inc(value.code_freq, rate_k), value.cfg.spacing_m1),
        start_block: value.start_block,
        code_phase: value.code_phase,
        code_inc: tb_code_inc(value.code_freq, rate_k),
        carr_phase: value.carr_phase,
        carr_inc: tb_carr_inc(value.carr_freq, rate_k),
        cfg: value.cfg
    };
    return result;
  endfunction

  // Monitor and scheduler model; reads see the cycle that ends at this edge
  always @(posedge clk) begin
    if (rst_n) begin
      int c;
      cycle++;

      if (stale_driving) begin
        rec_valid <= 1'b0;
        stale_driving = 1'b0;
      end

      if (start_valid && start_ready) start_taken_cycle = cycle;

      check(ack_valid == out_valid, "ack and record out differ");
      if (ack_valid) begin
        c = int'(ack.chan);
        check(
            outstanding[c], $sformatf(
            "ack of channel %0d gen %0d epoch %0d with no record outstanding", c, ack.gen, ack.epoch
            ));
        if (outstanding[c]) begin
          check(ack.gen == posted[c].gen && ack.epoch == posted[c].epoch, $sformatf(
                "ack ch %0d gen %0d epoch %0d, expected gen %0d epoch %0d",
                c,
                ack.gen,
                ack.epoch,
                posted[c].gen,
                posted[c].epoch
                ));
          check(out.rec == posted[c], $sformatf("record of channel %0d altered", c));
        end
        outstanding[c] = 1'b0;
        acks_seen[c]++;
        last_out[c]       = out;
        last_ack_cycle[c] = cycle;

        // A stopping channel goes idle once its record is acknowledged
        if (state[c] == ChStopping) state[c] = ChIdle;
      end

      // The scheduler takes an Init only for an idle channel
      if (cmd_valid && cmd_ready) begin
        c = int'(cmd.chan);
        check(command_expected, "command without a start");
        check(cmd == expected_cmd, $sformatf("init command %p, expected %p", cmd, expected_cmd));
        init_seen     = 1'b1;
        init_cycle    = cycle;
        init_accepted = !cmd.refuse && state[c] == ChIdle;
        if (init_accepted) begin
          state[c]     = ChActive;
          gen[c]       = gen[c] + 1'b1;
          table_ref[c] = '{code_inc: expected_cmd.code_inc, carr_inc: expected_cmd.carr_inc};
          if (stale_armed && c == stale_chan) begin
            rec       <= make_record(c, stale_gen, stale_epoch);
            rec_valid <= 1'b1;
            stale_armed   = 1'b0;
            stale_driving = 1'b1;
            stale_sent    = 1'b1;
          end
        end
        command_expected = 1'b0;
      end

      cmd_ready <= (tb_random() % 100) < ready_percent;
      for (int i = 0; i < NumChannels; i++) begin
        status[i] <= '{
            state: state[i],
            gen: gen[i],
            cause: StopNone,
            refused: 1'b0,
            spacing_refused: 1'b0
        };
      end
    end
  end

  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  // Drives rec_valid for exactly one cycle; the caller's next drive lands in the cycle after
  task automatic post(int c, gen_t record_gen, logic [15:0] epoch, bit current);
    epoch_rec_t value;
    value = make_record(c, record_gen, epoch);
    if (current) begin
      check(!outstanding[c], $sformatf("test posts a second record of channel %0d", c));
      posted[c]      = value;
      outstanding[c] = 1'b1;
    end
    rec       <= value;
    rec_valid <= 1'b1;
    tick();
    rec_valid <= 1'b0;
  endtask

  task automatic update(int c, rates_t rates, logic [15:0] epoch);
    ol       <= '{chan: chan_t'(c), rates: rates, epoch: epoch};
    ol_valid <= 1'b1;
    tick();
    ol_valid <= 1'b0;
  endtask

  task automatic wait_ack(int c, string what);
    int unsigned waited = 0;
    while (outstanding[c] && waited < AckTimeout) begin
      tick();
      waited++;
    end
    check(!outstanding[c], $sformatf(
          "%s: record of channel %0d not acknowledged in %0d cycles", what, c, AckTimeout));
  endtask

  task automatic wait_init(string what);
    int unsigned waited = 0;
    while (!init_seen && waited < 200) begin
      tick();
      waited++;
    end
    check(init_seen, $sformatf("%s: no Init command", what));
  endtask

  // Raises start_valid now; the handshake is left to finish in the background
  task automatic begin_start(loop_start_t value);
    init_seen         = 1'b0;
    start_taken_cycle = 0;
    command_expected  = 1'b1;
    expected_cmd      = init_for(value);
    start       <= value;
    start_valid <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!(start_valid && start_ready));
        start_valid <= 1'b0;
      end
    join_none
  endtask

  task automatic check_table(int c, string what);
    rate_rd_chan <= chan_t'(c);
    tick(2);
    check(rate_rd_data == table_ref[c], $sformatf(
          "%s: rate table of ch %0d %h, expected %h", what, c, rate_rd_data, table_ref[c]));
  endtask

  // Start an idle channel and leave it active with its Init rates in the table
  task automatic bring_up(int c);
    loop_start_t value;
    value = make_start(c);
    begin_start(value);
    wait_init($sformatf("bring-up of ch %0d", c));
    check(init_accepted, $sformatf("bring-up start of ch %0d not accepted", c));
    tick(3);
    check_table(c, "after bring-up");
  endtask

  // Records ack once, with their own epoch and generation, and carry the table after them
  task automatic post_and_check(int c, logic [15:0] epoch, string what);
    int unsigned acks_before;
    acks_before = acks_seen[c];
    post(c, gen[c], epoch, 1'b1);
    wait_ack(c, what);
    tick(4);
    check(acks_seen[c] == acks_before + 1, $sformatf(
          "%s: %0d acks for one record", what, acks_seen[c] - acks_before));
    check(last_out[c].loop.rates == table_ref[c], $sformatf(
          "%s: record of ch %0d epoch %0d carries %h, expected %h",
          what,
          c,
          epoch,
          last_out[c].loop.rates,
          table_ref[c]
          ));
  endtask

  // Open-loop update issued d cycles after the record E-2 posts. The update must land exactly once, with
  // record E-2 when it arrives the cycle after the post, and with record E-2 or E-1 when it arrives while
  // record E-2 is in the engine.
  task automatic update_race(int c, int unsigned delay, logic [15:0] epoch);
    rates_t old_rates;
    rates_t new_rates;
    string  what;
    what      = $sformatf("update %0d cycles after record %0d of ch %0d", delay, epoch, c);
    old_rates = table_ref[c];
    new_rates = random_rates();
    post(c, gen[c], epoch, 1'b1);
    if (delay > 1) tick(delay - 1);
    if (outstanding[c]) begin
      update(c, new_rates, epoch + 16'd2);
    end else begin
      // The record already went out, so the update arrives after E-2 and lands with E-1
      update(c, new_rates, epoch + 16'd2);
      delay = 0;
    end
    wait_ack(c, what);
    tick(2);
    if (last_out[c].loop.rates == new_rates) begin
      table_ref[c] = new_rates;
    end else begin
      check(delay != 1, $sformatf(
            "%s: update arriving the cycle after the post missed its record", what));
      check(last_out[c].loop.rates == old_rates, $sformatf(
            "%s: record carries %h, neither old %h nor new %h",
            what,
            last_out[c].loop.rates,
            old_rates,
            new_rates
            ));
      late_updates++;
      table_ref[c] = old_rates;
      check_table(c, {what, ", update still armed"});
      table_ref[c] = new_rates;
    end
    post_and_check(c, epoch + 16'd1, {what, ", next record"});
    check_table(c, {what, ", after the next record"});
  endtask

  // Open-loop updates while the tracking memories sleep: more updates of one channel than a write
  // queue holds, a host write apart, and one of a second channel in the cycle in which the memories
  // wake. The newest update of each channel lands with its next record.
  task automatic sleep_updates(int first, int second, logic [15:0] epoch);
    rates_t first_rates;
    rates_t second_rates;
    second_rates = random_rates();
    mem_sleep <= 1'b1;
    tick(8);
    for (int i = 0; i < 6; i++) begin
      first_rates = random_rates();
      update(first, first_rates, epoch);
      tick(12);
    end
    tick(30);
    mem_sleep <= 1'b0;
    update(second, second_rates, epoch);
    tick(MemWakeCycles + 4);
    table_ref[first]  = first_rates;
    table_ref[second] = second_rates;
    post_and_check(first, epoch, $sformatf("update of ch %0d armed while asleep", first));
    post_and_check(second, epoch, $sformatf("update of ch %0d armed at the wake", second));
  endtask

  // A start of a running channel the cycle after its record posts: it waits behind the record, and
  // the scheduler refuses the Init because the channel is not idle, so the table keeps its entry
  task automatic start_running(int c, int unsigned delay, logic [15:0] epoch);
    loop_start_t value;
    string       what;
    rates_t      kept;
    what  = $sformatf("start %0d cycles after record %0d of running ch %0d", delay, epoch, c);
    kept  = table_ref[c];
    value = make_start(c);
    post(c, gen[c], epoch, 1'b1);
    if (delay > 1) tick(delay - 1);
    begin_start(value);
    wait_ack(c, what);
    wait_init(what);
    check(start_taken_cycle >= last_ack_cycle[c], $sformatf(
          "%s: start taken in cycle %0d before the record's ack in cycle %0d",
          what,
          start_taken_cycle,
          last_ack_cycle[c]
          ));
    check(!init_accepted && state[c] == ChActive, {what, ": scheduler took the Init"});
    check(last_out[c].loop.rates == kept, {what, ": record carries other rates"});
    tick(4);
    check_table(c, {what, ", table after the refused Init"});
    post_and_check(c, epoch + 16'd1, {what, ", next record"});
  endtask

  // The host stops the channel in the cycle its record posts (the loop engine sees only status_i) and
  // then starts it again with an update armed. The update lands with the old record, the restart
  // writes the Init rates, a record of the old generation in the cycle after the restart is dropped,
  // and the update is not applied again in the new run even though its epoch rule would hold there.
  task automatic stop_restart(int c, logic [15:0] epoch, bit idle_at_once);
    loop_start_t value;
    string       what;
    rates_t      update_rates;
    gen_t        old_gen;
    int unsigned acks_before;
    what = $sformatf("stop and restart of ch %0d at record %0d", c, epoch);
    if (idle_at_once) what = {what, " with status idle at once"};
    update_rates = random_rates();
    value        = make_start(c);
    old_gen      = gen[c];

    stale_armed  = 1'b1;
    stale_sent   = 1'b0;
    stale_chan   = c;
    stale_gen    = old_gen;
    stale_epoch  = epoch + 16'd1;
    acks_before  = acks_seen[c];

    state[c]     = idle_at_once ? ChIdle : ChStopping;
    post(c, gen[c], epoch, 1'b1);
    fork
      update(c, update_rates, epoch + 16'd2);
      begin_start(value);
    join
    wait_ack(c, what);
    check(last_out[c].loop.rates == update_rates, $sformatf(
          "%s: old record carries %h, expected the update %h",
          what,
          last_out[c].loop.rates,
          update_rates
          ));
    wait_init(what);
    check(start_taken_cycle >= last_ack_cycle[c], $sformatf(
          "%s: start taken in cycle %0d before the old record's ack in cycle %0d",
          what,
          start_taken_cycle,
          last_ack_cycle[c]
          ));
    check(init_accepted, {what, ": Init refused by a scheduler that reports the channel idle"});
    check(gen[c] == old_gen + 1'b1, {what, ": generation did not advance"});

    // The monitor sent a record of the old generation in the cycle after the Init handshake
    tick(AckTimeout);
    check(stale_sent, {what, ": stale record was never sent"});
    check(acks_seen[c] == acks_before + 1, $sformatf(
          "%s: %0d acks for one current and one stale record", what, acks_seen[c] - acks_before));
    check_table(c, {what, ", table after the restart"});

    // New run from epoch 0; the update of the old run must not come back
    post_and_check(c, 16'd0, {what, ", first record of the new run"});
    post_and_check(c, 16'd1, {what, ", second record of the new run"});
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_seed(int'(seed));
    ready_percent = 40 + seed * 13 % 61;
    rate_k        = RateK;
    start_valid   = 1'b0;
    start         = '0;
    ol_valid      = 1'b0;
    ol            = '0;
    rec_valid     = 1'b0;
    rec           = '0;
    cmd_ready     = 1'b0;
    rate_rd_chan  = '0;
    open_loop     = '1;
    for (int c = 0; c < NumChannels; c++) begin
      state[c] = ChIdle;
      gen[c] = gen_t'(tb_random());
      outstanding[c] = 1'b0;
      acks_seen[c] = 0;
      last_ack_cycle[c] = 0;
      table_ref[c] = '0;
      status[c] = '{
          state: ChIdle,
          gen: gen[c],
          cause: StopNone,
          refused: 1'b0,
          spacing_refused: 1'b0
      };
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    tick(2);
    wait (open_sent == open_loop);
    tick(2);

    // Updates racing their record, every arrival cycle from the post to past the ack
    for (int unsigned delay = 1; delay <= SweepDelays; delay++) begin
      int c;
      c = int'(5 + delay * 3 + seed) % NumChannels;
      bring_up(c);
      post_and_check(c, 16'h0100, "first record");
      update_race(c, delay, 16'h0101);
    end

    // Starts of running channels, the cycle after the post and later
    for (int unsigned delay = 1; delay <= SweepDelays; delay += 3) begin
      int c;
      c = int'(50 + delay + seed) % NumChannels;
      bring_up(c);
      post_and_check(c, 16'h7FFE, "first record");
      start_running(c, delay, 16'h7FFF);
    end

    // Stop and restart racing the record, with the update epoch reachable again from epoch 0
    for (int unsigned index = 0; index < 2; index++) begin
      int c;
      c = int'(30 + 3 * index + seed) % NumChannels;
      bring_up(c);
      post_and_check(c, 16'hFFEE, "first record");
      stop_restart(c, 16'hFFEF, index[0]);
    end

    // Updates while the memories sleep, on two channels that are still idle
    begin
      int sleepers[2];
      int found;
      found = 0;
      for (int i = 0; i < NumChannels && found < 2; i++) begin
        int c;
        c = int'(i + 60 + seed) % NumChannels;
        if (state[c] == ChIdle) begin
          sleepers[found] = c;
          found++;
        end
      end
      check(found == 2, "two idle channels for the sleep updates");
      if (found == 2) begin
        bring_up(sleepers[0]);
        bring_up(sleepers[1]);
        sleep_updates(sleepers[0], sleepers[1], 16'h2000);
        check_table(sleepers[0], "after the sleep updates");
        check_table(sleepers[1], "after the sleep updates");
      end
    end

    tick(AckTimeout);
    for (int c = 0; c < NumChannels; c++)
    check(!outstanding[c], $sformatf("ch %0d left a record unacknowledged", c));
    $display("seed %0d: %0d updates landed one record late, cmd_ready %0d %%", seed, late_updates,
             ready_percent);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS seed %0d", seed);
    $finish;
  end

endmodule
