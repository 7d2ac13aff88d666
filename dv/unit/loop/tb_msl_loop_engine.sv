// Unit testbench for msl_loop_engine: random record streams, starts and open-loop updates
`timescale 1ns / 1ps

module tb_msl_loop_engine;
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

  localparam int unsigned RunCycles = 120_000;
  localparam int unsigned DrainCycles = 2_000;
  // Record to acknowledgement: intake, the proven grant bound of 4N + 4 and the pipeline
  localparam int unsigned LatencyBound = 4 * NumChannels + 4 + 6;
  localparam int unsigned ExampleRateK = 788_129_935;
  localparam int unsigned ExampleCodeFreq = 261_888_000;
  localparam int unsigned ExampleCodeInc = 768_906_520;
  localparam int unsigned MinAcks = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT connections
  logic         [           31:0] rate_k;
  logic                           start_valid;
  logic                           start_ready;
  loop_start_t                    start;
  logic                           ol_valid;
  ol_update_t                     ol;
  logic         [NumChannels-1:0] open_loop;
  logic                           rec_valid;
  epoch_rec_t                     rec;
  chan_status_t [NumChannels-1:0] status;
  logic                           cmd_valid;
  logic                           cmd_ready;
  sched_cmd_t                     cmd;
  logic                           ack_valid;
  epoch_ack_t                     ack;
  chan_t                          rate_rd_chan;
  rates_t                         rate_rd_data;
  logic                           out_valid;
  epoch_out_t                     out;

  msl_loop_engine u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rate_k_i      (rate_k),
      .code_gen_cfg_i('0),
      .start_valid_i (start_valid),
      .start_ready_o (start_ready),
      .start_i       (start),
      .ol_valid_i    (ol_valid),
      .ol_i          (ol),
      .open_loop_i   (open_loop),
      .rec_valid_i   (rec_valid),
      .rec_i         (rec),
      .status_i      (status),
      .cmd_valid_o   (cmd_valid),
      .cmd_ready_i   (cmd_ready),
      .cmd_o         (cmd),
      .ack_valid_o   (ack_valid),
      .ack_o         (ack),
      .rate_rd_chan_i(rate_rd_chan),
      .rate_rd_data_o(rate_rd_data),
      .out_valid_o   (out_valid),
      .out_o         (out)
  );

  // Scheduler and host model
  chan_state_e                       state               [NumChannels];
  gen_t                              gen                 [NumChannels];
  logic            [EpochCountW-1:0] next_epoch          [NumChannels];
  bit                                outstanding         [NumChannels];
  epoch_rec_t                        posted              [NumChannels];
  longint unsigned                   posted_cycle        [NumChannels];
  rates_t                            table_model         [NumChannels];
  bit                                armed               [NumChannels];
  rates_t                            armed_rates         [NumChannels];
  logic            [EpochCountW-1:0] armed_epoch         [NumChannels];
  bit                                start_busy;
  bit                                command_expected;
  sched_cmd_t                        expected_cmd;
  bit                                started_idle;

  // Results
  int unsigned                       passed;
  int unsigned                       failed;
  longint unsigned                   cycle;
  int unsigned                       acks;
  int unsigned                       max_latency;
  int unsigned                       stale_posted;
  int unsigned                       starts_accepted;
  int unsigned                       starts_refused_busy;
  int unsigned                       starts_illegal;
  int unsigned                       updates_armed;
  int unsigned                       updates_applied;
  int unsigned                       updates_early_seen;
  int unsigned                       wraps;
  int unsigned                       seed;
  bit                                posting;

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

  // 16-bit wrapping "at or after"
  function automatic bit epoch_reached(logic [15:0] epoch, logic [15:0] first);
    logic [15:0] difference;
    difference = epoch - first;
    return !difference[15];
  endfunction

  function automatic loop_start_t random_start(chan_t chan);
    loop_start_t value;
    int unsigned choice;
    value.chan            = chan;
    value.start_block     = tb_random();
    value.code_phase.chip = chip_t'(pick(1023));
    value.code_phase.frac = tb_random();
    value.carr_phase      = tb_random();
    value.carr_freq       = tb_random();
    // Code rates around the spacing limit and across the whole range
    choice                = pick(3);
    unique case (choice)
      0:       value.code_freq = ExampleCodeFreq + pick(1 << 20) - (1 << 19);
      1:       value.code_freq = tb_random();
      default: value.code_freq = tb_random() >> pick(8);
    endcase
    value.cfg.spacing_m1 = SpacingW'(pick(8));
    value.cfg.int_len_m1 = IntLenW'(pick(32));
    value.cfg.profile    = ProfileW'(pick(4));
    return value;
  endfunction

  function automatic epoch_rec_t random_record(int c, gen_t record_gen, logic [15:0] epoch);
    epoch_rec_t value;
    value              = '0;
    value.chan         = chan_t'(c);
    value.gen          = record_gen;
    value.epoch        = epoch;
    value.acc          = {tb_random(), tb_random(), tb_random(), tb_random()};
    value.cfg          = track_cfg_t'(pick(1 << $bits(track_cfg_t)));
    value.cfg_changed  = chance(10);
    value.latch_marker = chance(10);
    return value;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_seed(int'(seed));
    rate_k       = 32'h0800_0000;
    start_valid  = 1'b0;
    start        = '0;
    ol_valid     = 1'b0;
    ol           = '0;
    rec_valid    = 1'b0;
    rec          = '0;
    cmd_ready    = 1'b0;
    rate_rd_chan = '0;
    for (int c = 0; c < NumChannels; c++) begin
      state[c] = ChIdle;
      gen[c] = gen_t'(pick(4));
      next_epoch[c] = '0;
      outstanding[c] = 1'b0;
      table_model[c] = '0;
      armed[c] = 1'b0;
      open_loop[c] = chance(85);
      status[c] = '{
          state: ChIdle,
          gen: gen[c],
          cause: StopNone,
          refused: 1'b0,
          spacing_refused: 1'b0
      };
    end
    posting = 1'b1;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
  end

  // Per-cycle model. Reads see the values of the cycle that ends at this edge; inputs for the next
  // cycle are driven with nonblocking assignments.
  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned c;
      int unsigned choice;
      bit          rec_driven;
      bit          ol_driven;

      cycle++;

      // Starts taken this cycle
      if (start_valid && start_ready) begin
        c                = int'(start.chan);
        start_busy       = 1'b0;
        command_expected = 1'b1;
        started_idle     = state[c] == ChIdle;
        if (started_idle) armed[c] = 1'b0;
        expected_cmd = '{
            op: SchedCmdInit,
            chan: start.chan,
            refuse: !tb_spacing_legal(tb_code_inc(start.code_freq, rate_k), start.cfg.spacing_m1),
            start_block: start.start_block,
            code_phase: start.code_phase,
            code_inc: tb_code_inc(start.code_freq, rate_k),
            carr_phase: start.carr_phase,
            carr_inc: tb_carr_inc(start.carr_freq, rate_k),
            cfg: start.cfg
        };
        if (start.code_freq == ExampleCodeFreq && rate_k == ExampleRateK) begin
          check(expected_cmd.code_inc == ExampleCodeInc, "reference misses the numerics example");
        end
      end

      // Acknowledgements and records out
      check(ack_valid == out_valid, "ack and record out differ");
      if (ack_valid) begin
        c = int'(ack.chan);
        acks++;
        check(outstanding[c], $sformatf("ack of channel %0d with no record outstanding", c));
        check(ack.gen == posted[c].gen && ack.epoch == posted[c].epoch, $sformatf(
              "ack ch %0d gen %0d epoch %0d, expected gen %0d epoch %0d",
              c,
              ack.gen,
              ack.epoch,
              posted[c].gen,
              posted[c].epoch
              ));
        check(out.rec == posted[c], $sformatf("record of channel %0d altered", c));
        if (armed[c] && open_loop[c]) begin
          if (epoch_reached(posted[c].epoch, armed_epoch[c] - 16'd2)) begin
            table_model[c] = armed_rates[c];
            armed[c]       = 1'b0;
            updates_applied++;
          end else begin
            updates_early_seen++;
          end
        end
        check(out.loop.mode == LoopOpen && !out.loop.lock && out.loop.cn0 == '0,
              "loop fields of an open-loop record");
        check(out.loop.rates == table_model[c], $sformatf(
              "ch %0d rates %h, expected %h", c, out.loop.rates, table_model[c]));
        if (cycle - posted_cycle[c] > max_latency) max_latency = int'(cycle - posted_cycle[c]);
        check(cycle - posted_cycle[c] <= LatencyBound, $sformatf(
              "ch %0d acknowledged after %0d cycles", c, cycle - posted_cycle[c]));
        outstanding[c] = 1'b0;
      end

      // Rate table read port
      check(
          rate_rd_data == table_model[rate_rd_chan], $sformatf(
          "table read ch %0d %h, expected %h", rate_rd_chan, rate_rd_data, table_model[rate_rd_chan]
          ));

      // Init command
      if (cmd_valid && cmd_ready) begin
        check(command_expected, "command without a start");
        check(cmd == expected_cmd, $sformatf("init command %p, expected %p", cmd, expected_cmd));
        c = int'(cmd.chan);
        if (expected_cmd.refuse) begin
          starts_illegal++;
        end else if (state[c] == ChIdle) begin
          state[c]       = ChActive;
          gen[c]         = gen[c] + 1'b1;
          table_model[c] = '{code_inc: expected_cmd.code_inc, carr_inc: expected_cmd.carr_inc};
          next_epoch[c]  = pick(4) == 0 ? 16'hFFF8 + 16'(pick(8)) : 16'(pick(1 << 16));
          starts_accepted++;
        end else begin
          starts_refused_busy++;
        end
        command_expected = 1'b0;
      end

      // Host stop of a channel with nothing outstanding
      c = pick(NumChannels);
      if (state[c] == ChActive && !outstanding[c] && chance(1) && chance(20)) begin
        state[c] = ChIdle;
      end

      // Next start
      if (!start_busy && !command_expected && chance(2)) begin
        c = pick(NumChannels);
        if (chance(80)) begin
          for (int i = 0; i < NumChannels; i++) begin
            if (state[(c+i)%NumChannels] == ChIdle) begin
              c = (c + i) % NumChannels;
              break;
            end
          end
        end
        start_busy = 1'b1;
        rate_k <= chance(30) ? ExampleRateK : (chance(50) ? 32'h0800_0000 : tb_random() >> 2);
        start  <= random_start(chan_t'(c));
        if (chance(20)) begin
          start.code_freq <= ExampleCodeFreq;
          rate_k          <= ExampleRateK;
        end
      end
      start_valid <= start_busy;
      cmd_ready   <= chance(60);

      // Records, at most one a cycle, in bursts so that many channels are pending at once
      rec_driven = 1'b0;
      if (posting && chance((cycle / 2000) % 2 == 0 ? 70 : 20)) begin
        c = pick(NumChannels);
        if (state[c] != ChIdle && !outstanding[c]) begin
          rec <= random_record(c, gen[c], next_epoch[c]);
          posted[c] = random_record(c, gen[c], next_epoch[c]);
          rec <= posted[c];
          if (next_epoch[c] == 16'hFFFF) wraps++;
          next_epoch[c]   = next_epoch[c] + 1'b1;
          outstanding[c]  = 1'b1;
          posted_cycle[c] = cycle + 1;
          rec_driven      = 1'b1;
        end else if (!outstanding[c] && chance(30)) begin
          rec <= random_record(c, gen[c] + gen_t'(1 + pick(3)), next_epoch[c]);
          stale_posted++;
          rec_driven = 1'b1;
        end
      end
      rec_valid <= rec_driven;

      // Open-loop updates for channels with no record in flight
      ol_driven = 1'b0;
      c         = pick(NumChannels);
      if (state[c] == ChActive && !outstanding[c] && !armed[c] && chance(15)) begin
        armed[c]       = 1'b1;
        armed_rates[c] = '{code_inc: tb_random(), carr_inc: tb_random()};
        // Near, past, far ahead, and both sides of the half-range point of the 16-bit compare
        choice         = pick(6);
        unique case (choice)
          0:       armed_epoch[c] = next_epoch[c] - 16'(pick(6));
          1:       armed_epoch[c] = next_epoch[c] + 16'd40;
          2:       armed_epoch[c] = next_epoch[c] + 16'h4000 + 16'(pick(16'h3FF0));
          3:       armed_epoch[c] = next_epoch[c] - 16'h4000 - 16'(pick(16'h3FF0));
          default: armed_epoch[c] = next_epoch[c] + 16'd2 + 16'(pick(4));
        endcase
        ol <= '{chan: chan_t'(c), rates: armed_rates[c], epoch: armed_epoch[c]};
        ol_driven = 1'b1;
        updates_armed++;
      end
      ol_valid <= ol_driven;

      // Channel closed-loop flag changes only while the channel is idle
      c = pick(NumChannels);
      if (state[c] == ChIdle && chance(5)) open_loop[c] <= !open_loop[c];

      rate_rd_chan <= chan_t'(pick(NumChannels));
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

  initial begin
    int unsigned left;
    wait (rst_n);
    repeat (RunCycles) @(posedge clk);
    posting = 1'b0;
    repeat (DrainCycles) @(posedge clk);
    left = 0;
    for (int c = 0; c < NumChannels; c++) if (outstanding[c]) left++;
    check(left == 0, $sformatf("%0d records never acknowledged", left));
    check(acks >= MinAcks, $sformatf("only %0d acks", acks));
    check(stale_posted > 100, "too few stale records");
    check(starts_accepted > 50 && starts_refused_busy > 5 && starts_illegal > 5, $sformatf(
          "start mix %0d accepted %0d busy %0d illegal",
          starts_accepted,
          starts_refused_busy,
          starts_illegal
          ));
    check(updates_applied > 100 && updates_early_seen > 100, "too few open-loop updates");
    check(wraps > 0, "no epoch wrap");
    $display("seed %0d: %0d acks, max latency %0d (bound %0d), %0d stale, starts %0d/%0d/%0d,",
             seed, acks, max_latency, LatencyBound, stale_posted, starts_accepted,
             starts_refused_busy, starts_illegal);
    $display("seed %0d: updates %0d armed %0d applied %0d held, %0d wraps", seed, updates_armed,
             updates_applied, updates_early_seen, wraps);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS seed %0d", seed);
    $finish;
  end

endmodule
