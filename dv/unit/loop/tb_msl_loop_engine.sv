// Unit testbench for msl_loop_engine: random record streams, starts, open-loop updates and the
// closed loops against the C++ reference in tb_loop_dpi.cpp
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
  import "DPI-C" function void tb_loop_profile(
    int p,
    int dll,
    int k1,
    int k2,
    int fll,
    int assist,
    int start,
    int wake,
    int pll_threshold,
    int fll_threshold,
    int count,
    int shift
  );
  import "DPI-C" function void tb_loop_globals(
    int          intermediate,
    int unsigned nominal
  );
  import "DPI-C" function void tb_loop_start(
    int chan,
    int carr_freq
  );
  import "DPI-C" function void tb_loop_sync(
    int chan,
    int epoch,
    int edge_pos
  );
  import "DPI-C" function void tb_loop_record(
           int          chan,
           int          epoch,
           int          early_i,
           int          early_q,
           int          prompt_i,
           int          prompt_q,
           int          late_i,
           int          late_q,
           int          int_len_m1,
           int          profile,
           int          cfg_changed,
           int unsigned rate_k_a,
           int unsigned rate_k_b,
    output int unsigned result     [24]
  );

  localparam int unsigned RunCycles = 240_000;
  localparam int unsigned DrainCycles = 2_000;
  // Record to acknowledgement: intake with one cycle held behind a read, the proven grant bound of
  // GrantInterval N, the control stages and the closed-loop datapath
  localparam int unsigned LatencyBound = msl_loop_pkg::GrantInterval * NumChannels + 7
      + msl_loop_pkg::DatapathLatency;
  localparam int unsigned ResultW = 24;
  localparam int unsigned ExampleRateK = 788_129_935;
  localparam int unsigned ExampleCodeFreq = 261_888_000;
  localparam int unsigned ExampleCodeInc = 768_906_520;
  localparam int unsigned MinAcks = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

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
  logic                            reg_req_valid;
  unit_reg_req_t                   reg_req;
  logic                            reg_rsp_valid;
  unit_reg_rsp_t                   reg_rsp;
  logic                            bit_sync_valid;
  bit_sync_t                       bit_sync;
  logic                            loss_of_lock;
  logic          [           31:0] rs_rate_k;
  rs_scale_t                       rs_scale;
  logic                            rs_commit;
  logic                            rescale_valid;
  logic                            rescale_ready;
  rescale_req_t                    rescale;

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
      .mem_sleep_i     (1'b0),
      .rate_k_i        (rate_k),
      .rs_rate_k_i     (rs_rate_k),
      .rs_scale_i      (rs_scale),
      .rs_commit_i     (rs_commit),
      .rescale_i       ('{valid: rescale_valid, req: rescale}),
      .rescale_ready_o (rescale_ready),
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
      .reg_req_valid_i (reg_req_valid),
      .reg_req_i       (reg_req),
      .reg_rsp_valid_o (reg_rsp_valid),
      .reg_rsp_o       (reg_rsp),
      .bit_sync_valid_i(bit_sync_valid),
      .bit_sync_i      (bit_sync),
      .loss_of_lock_o  (loss_of_lock),
      .busy_o          (loop_busy)
  );

  // Scheduler and host model
  chan_state_e                       state                     [NumChannels];
  gen_t                              gen                       [NumChannels];
  logic            [EpochCountW-1:0] next_epoch                [NumChannels];
  bit                                outstanding               [NumChannels];
  epoch_rec_t                        posted                    [NumChannels];
  longint unsigned                   posted_cycle              [NumChannels];
  rates_t                            table_model               [NumChannels];
  bit                                armed                     [NumChannels];
  rates_t                            armed_rates               [NumChannels];
  logic            [EpochCountW-1:0] armed_epoch               [NumChannels];
  bit                                start_busy;
  bit                                command_expected;
  sched_cmd_t                        expected_cmd;
  bit                                started_idle;
  int                                start_carr;
  int                                loop_if;
  track_cfg_t                        chan_cfg                  [NumChannels];
  bit                                lol                       [NumChannels];
  logic            [           31:0] rate_k_posted             [NumChannels];
  bit                                configured;
  bit                                rate_changed;
  logic            [           31:0] start_rate_k;
  int unsigned                       closed_checks;
  int unsigned                       closed_updates;
  int unsigned                       nu_valids;
  int unsigned                       handoffs;
  int unsigned                       losses;
  int unsigned                       wakes;
  int unsigned                       syncs_applied;
  int unsigned                       tau_saturated;
  int unsigned                       doppler_saturated;
  int unsigned                       zero_windows;
  int unsigned                       cn0_cells;
  int unsigned                       gaps;
  loop_mode_e                        last_mode                 [NumChannels];
  int unsigned                       result                    [    ResultW];
  bit                                last_synced               [NumChannels];
  bit                                switched                  [NumChannels];
  bit                                rescale_busy;
  int unsigned                       rescale_quiet;
  int unsigned                       rescales;
  int unsigned                       rescales_switched_checked;
  int unsigned                       commits;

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
  int unsigned                       synced_wraps;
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

  // Rate-switch increment scale, (x * R + 2^23) >> 24 on 32 bits, code unsigned, carrier signed
  function automatic logic [31:0] scale_code(logic [31:0] x, logic [31:0] r);
    longint unsigned product;
    product = longint'(x) * longint'(r) + 64'd8_388_608;
    return product[55:24];
  endfunction

  function automatic logic [31:0] scale_carr(logic [31:0] x, logic [31:0] r);
    longint product;
    product = longint'($signed(x)) * longint'({32'd0, r}) + 64'sd8_388_608;
    return product[55:24];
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
    value                 = '0;
    value.chan            = chan;
    value.start_block     = tb_random();
    value.code_phase.chip = chip_t'(pick(1023));
    value.code_phase.frac = tb_random();
    value.carr_phase      = tb_random();
    // Half of the carrier frequencies near LOOP_IF, so that the initial Doppler is not always
    // clamped
    value.carr_freq       = chance(50) ? loop_if + int'(pick(1 << 25)) - (1 << 24) : tb_random();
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

  // Closed-loop records keep the channel's configuration, change it now and then with the flag,
  // and sometimes carry extreme sums for the saturation and divider corners
  function automatic epoch_rec_t shape_closed_record(int c, epoch_rec_t record);
    epoch_rec_t  value;
    int unsigned choice;
    value             = record;
    value.cfg_changed = 1'b0;
    if (chance(2)) begin
      chan_cfg[c]       = random_cfg();
      value.cfg_changed = 1'b1;
    end
    value.cfg = chan_cfg[c];
    if (chance(6)) begin
      choice = pick(4);
      unique case (choice)
        0: value.acc = '0;
        1:
        value.acc = '{
            early: '{i: acc_t'(19'h7FFFF), q: acc_t'(19'h7FFFF)},
            prompt: '{i: acc_t'(20'h80000), q: acc_t'(20'h80000)},
            late: '{i: acc_t'(19'h7FFFF), q: acc_t'(19'h7FFFF)}
        };
        2: begin
          value.acc.late     = '0;
          value.acc.prompt.q = '0;
        end
        default: begin
          value.acc.early    = '0;
          value.acc.prompt.i = '0;
        end
      endcase
    end
    return value;
  endfunction

  function automatic track_cfg_t random_cfg();
    track_cfg_t  value;
    int unsigned choice;
    value.spacing_m1 = SpacingW'(pick(8));
    value.profile    = ProfileW'(pick(4));
    choice           = pick(5);
    unique case (choice)
      0:       value.int_len_m1 = 5'd0;
      1:       value.int_len_m1 = 5'd4;
      2:       value.int_len_m1 = 5'd19;
      3:       value.int_len_m1 = 5'd0;
      default: value.int_len_m1 = IntLenW'(pick(32));
    endcase
    return value;
  endfunction

  function automatic void check_closed(int c);
    loop_trace_t trace;
    rates_t      candidate_a;
    rates_t      candidate_b;
    tb_loop_record(
        c, int'(posted[c].epoch), int'(posted[c].acc.early.i), int'(posted[c].acc.early.q),
        int'(posted[c].acc.prompt.i), int'(posted[c].acc.prompt.q), int'(posted[c].acc.late.i),
        int'(posted[c].acc.late.q), int'(posted[c].cfg.int_len_m1), int'(posted[c].cfg.profile),
        int'(posted[c].cfg_changed), rate_k_posted[c], rate_k_posted[c], result);
    closed_checks++;
    trace = out.loop.trace;
    check(
        out.loop.mode == loop_mode_e'(result[0]) && out.loop.lock == result[1][0]
          && out.loop.cn0 == result[2][15:0],
        $sformatf(
        "ch %0d epoch %0d mode/lock/cn0 %0d %0d %0d, expected %0d %0d %0d",
        c,
        posted[c].epoch,
        out.loop.mode,
        out.loop.lock,
        out.loop.cn0,
        result[0],
        result[1],
        result[2]
        ));
    check(
        trace.update == result[3][0] && trace.nu_valid == result[8][0]
          && trace.fll_lock == result[9][0] && trace.pll_lock == result[10][0]
          && trace.loss == result[11][0] && trace.bit_sync == result[12][0]
          && trace.wake == result[13][0] && trace.grid == result[14][4:0]
          && trace.pll_count == result[15][4:0] && trace.fll_count == result[16][4:0],
        $sformatf("ch %0d epoch %0d flags %p, expected %p", c, posted[c].epoch, trace, result));
    check(
        trace.tau == result[17][15:0] && trace.phi == result[18][15:0]
          && trace.nu == result[19][15:0] && trace.cn0_ratio == result[20][15:0],
        $sformatf(
        "ch %0d epoch %0d tau %h phi %h nu %h q %h, expected %h %h %h %h",
        c,
        posted[c].epoch,
        trace.tau,
        trace.phi,
        trace.nu,
        trace.cn0_ratio,
        result[17],
        result[18],
        result[19],
        result[20]
        ));
    check(
        trace.doppler == result[21] && trace.code_freq == result[22]
          && trace.carr_freq == result[23],
        $sformatf(
        "ch %0d epoch %0d doppler %h code %h carrier %h, expected %h %h %h",
        c,
        posted[c].epoch,
        trace.doppler,
        trace.code_freq,
        trace.carr_freq,
        result[21],
        result[22],
        result[23]
        ));
    if (result[3][0]) begin
      candidate_a = '{code_inc: result[4], carr_inc: result[5]};
      candidate_b = '{code_inc: result[6], carr_inc: result[7]};
      check(
          out.loop.rates == candidate_a || out.loop.rates == candidate_b, $sformatf(
          "ch %0d epoch %0d rates %h, expected %h", c, posted[c].epoch, out.loop.rates, candidate_a
          ));
      table_model[c] = candidate_a;
      closed_updates++;
    end
    if (result[8][0]) nu_valids++;
    if (last_mode[c] == LoopFll && loop_mode_e'(result[0]) == LoopPll) handoffs++;
    if (result[12][0] && !last_synced[c]) syncs_applied++;
    last_mode[c]   = loop_mode_e'(result[0]);
    last_synced[c] = result[12][0];
    if (result[11][0]) begin
      losses++;
      lol[c] = 1'b1;
    end
    if (result[3][0] && (result[17] == 32'h7FFF || result[17] == 32'h8001)) tau_saturated++;
    if (result[21] == 32'h7FFF_FFFF || result[21] == 32'h8000_0000) doppler_saturated++;
    if (result[3][0] && result[17] == 0 && result[18] == 0) zero_windows++;
    if (result[20] != 0) cn0_cells++;
  endfunction

  task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    reg_req_valid <= 1'b1;
    reg_req       <= '{write: write, addr: addr, wdata: wdata};
    @(posedge clk);
    reg_req_valid <= 1'b0;
    do @(posedge clk); while (!reg_rsp_valid);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic reg_write_check(input logic [15:0] addr, input logic [31:0] wdata,
                                 input logic [31:0] expected);
    logic [31:0] rdata;
    bit          error;
    reg_access(1'b1, addr, wdata, rdata, error);
    check(!error && rdata == '0, $sformatf("write of %h answered error %0d", addr, error));
    reg_access(1'b0, addr, '0, rdata, error);
    check(!error && rdata == expected, $sformatf(
          "read of %h gave %h, expected %h", addr, rdata, expected));
  endtask

  // Random profiles, biased so that locks, handoffs and losses all happen
  task automatic configure();
    logic        [31:0] rdata;
    bit                 error;
    int unsigned        gain          [4];
    int unsigned        assist;
    int unsigned        handoff_start;
    int unsigned        handoff_wake;
    int unsigned        pll_threshold;
    int unsigned        fll_threshold;
    int unsigned        count;
    int unsigned        shift;
    int                 intermediate;
    int unsigned        nominal;
    logic        [15:0] base;

    // Reset values
    reg_access(1'b0, 16'h0200, '0, rdata, error);
    check(!error && rdata == 32'd2048, "LOOP_DLL_GAIN reset");
    reg_access(1'b0, 16'h0214, '0, rdata, error);
    check(!error && rdata == 32'h0014_6060, "LOOP_LOCK reset");
    reg_access(1'b0, 16'h0304, '0, rdata, error);
    check(!error && rdata == 32'd261_888_000, "LOOP_CODE_FREQ reset");

    for (int p = 0; p < NumProfiles; p++) begin
      for (int g = 0; g < 4; g++) begin
        gain[g] = chance(10) ? 32'h7FFF : (chance(50) ? pick(8192) : pick(32768));
      end
      assist        = pick(2);
      handoff_start = pick(30);
      handoff_wake  = pick(10);
      pll_threshold = chance(40) ? 255 : pick(256);
      fll_threshold = chance(60) ? 255 : pick(256);
      count         = pick(6);
      shift         = pick(8);
      base          = 16'h0200 + 16'(p * 'h40);
      reg_write_check(base + 16'h00, gain[0] | 32'hFFFF_8000, gain[0]);
      reg_write_check(base + 16'h04, gain[1], gain[1]);
      reg_write_check(base + 16'h08, gain[2], gain[2]);
      reg_write_check(base + 16'h0C, gain[3] | (assist << 16), gain[3] | (assist << 16));
      reg_write_check(base + 16'h10, handoff_start | (handoff_wake << 16),
                      handoff_start | (handoff_wake << 16));
      reg_write_check(base + 16'h14, pll_threshold | (fll_threshold << 8) | (count << 16),
                      pll_threshold | (fll_threshold << 8) | (count << 16));
      reg_write_check(base + 16'h18, shift | 32'hFFF8, shift);
      tb_loop_profile(p, int'(gain[0]), int'(gain[1]), int'(gain[2]), int'(gain[3]), int'(assist),
                      int'(handoff_start), int'(handoff_wake), int'(pll_threshold),
                      int'(fll_threshold), int'(count), int'(shift));
      // Holes in the profile block
      reg_access(1'b0, base + 16'h1C, '0, rdata, error);
      check(error && rdata == '0, "profile hole answered");
    end
    intermediate = int'(tb_random()) >>> 4;
    nominal      = 32'd261_888_000 + pick(1 << 16) - (1 << 15);
    reg_write_check(16'h0300, intermediate, intermediate);
    reg_write_check(16'h0304, nominal, nominal);
    tb_loop_globals(intermediate, nominal);
    loop_if = intermediate;
    reg_access(1'b1, 16'h0310, 32'hFFFF_FFFF, rdata, error);
    check(error, "global hole write answered");
    reg_access(1'b0, 16'h03FC, '0, rdata, error);
    check(error && rdata == '0, "global hole read answered");
  endtask

  initial begin
    configured     = 1'b0;
    reg_req_valid  = 1'b0;
    reg_req        = '0;
    bit_sync_valid = 1'b0;
    bit_sync       = '0;
    wait (rst_n);
    @(posedge clk);
    configure();
    wait (open_sent == open_loop);
    configured = 1'b1;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_seed(int'(seed));
    rate_k        = 32'h0800_0000;
    start_valid   = 1'b0;
    start         = '0;
    ol_valid      = 1'b0;
    ol            = '0;
    rec_valid     = 1'b0;
    rec           = '0;
    cmd_ready     = 1'b0;
    rate_rd_chan  = '0;
    rs_rate_k     = 32'h0400_0000;
    rs_scale      = '{inc_scale: 32'h0080_0000, dead: '0};
    rs_commit     = 1'b0;
    rescale_valid = 1'b0;
    rescale       = '0;
    rescale_busy  = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      switched[c] = 1'b0;
      state[c] = ChIdle;
      gen[c] = gen_t'(pick(4));
      next_epoch[c] = '0;
      outstanding[c] = 1'b0;
      table_model[c] = '0;
      armed[c] = 1'b0;
      open_loop[c] = chance(60);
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
    if (rst_n && configured) begin
      int unsigned c;
      int unsigned choice;
      bit          rec_driven;
      bit          ol_driven;
      bit          closed_outstanding;

      cycle++;

      // Starts taken this cycle
      if (start_valid && start_ready) begin
        c                = int'(start.chan);
        start_carr       = start.carr_freq;
        start_busy       = 1'b0;
        command_expected = 1'b1;
        started_idle     = state[c] == ChIdle;
        if (started_idle) armed[c] = 1'b0;
        start_rate_k = switched[c] ? rs_rate_k : rate_k;
        expected_cmd = '{
            chan: start.chan,
            refuse:
            !
            tb_spacing_legal
            (
              tb_code_inc(start.code_freq, start_rate_k), start.cfg.spacing_m1
            ),
            start_block: start.start_block,
            code_phase: start.code_phase,
            code_inc: tb_code_inc(start.code_freq, start_rate_k),
            carr_phase: start.carr_phase,
            carr_inc: tb_carr_inc(start.carr_freq, start_rate_k),
            cfg: start.cfg
        };
        if (start.code_freq == ExampleCodeFreq && start_rate_k == ExampleRateK) begin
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
        if (open_loop[c]) begin
          check(
              out.loop.mode == LoopOpen && !out.loop.lock && out.loop.cn0 == '0
                && out.loop.trace == '0,
              "loop fields of an open-loop record");
        end else begin
          check_closed(c);
        end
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

      // Rescale taken at this edge; the scaled entry is read from the next cycle on
      if (rescale_valid && rescale_ready) begin
        c = int'(rescale.chan);
        if (rescale.gen == gen[c]) begin
          table_model[c] = '{
              code_inc: scale_code(table_model[c].code_inc, rs_scale.inc_scale),
              carr_inc: scale_carr(table_model[c].carr_inc, rs_scale.inc_scale)
          };
          switched[c] = 1'b1;
        end
        rescales++;
        rescale_busy  = 1'b0;
        rescale_quiet = 0;
      end else if (!rescale_busy) begin
        rescale_quiet++;
      end

      // Commit clears every switched bit and loads FE_RATE_K in the same cycle
      if (rs_commit) begin
        for (int i = 0; i < NumChannels; i++) switched[i] = 1'b0;
        commits++;
      end

      // Init command
      if (cmd_valid && cmd_ready) begin
        check(command_expected, "command without a start");
        check(cmd == expected_cmd, $sformatf("init command %p, expected %p", cmd, expected_cmd));
        c = int'(cmd.chan);
        if (expected_cmd.refuse) begin
          starts_illegal++;
        end else if (state[c] == ChIdle) begin
          tb_loop_start(c, start_carr);
          lol[c]         = 1'b0;
          last_mode[c]   = LoopFll;
          last_synced[c] = 1'b0;
          chan_cfg[c]    = expected_cmd.cfg;
          state[c]       = ChActive;
          gen[c]         = gen[c] + 1'b1;
          table_model[c] = '{code_inc: expected_cmd.code_inc, carr_inc: expected_cmd.carr_inc};
          switched[c]    = 1'b0;
          next_epoch[c]  = pick(4) == 0 ? 16'hFFF8 + 16'(pick(8)) : 16'(pick(1 << 16));
          starts_accepted++;
        end else begin
          starts_refused_busy++;
        end
        command_expected = 1'b0;
      end

      // Host stop of a channel with nothing outstanding
      c = pick(NumChannels);
      if (state[c] == ChActive && !outstanding[c] && chance(
              1
          ) && chance(
              20
          ) && !(rescale_busy && rescale.chan == chan_t'(c))) begin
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
        start_busy         = 1'b1;
        // FE_RATE_K only moves while no closed-loop record is in flight, because the datapath
        // samples it on the way
        closed_outstanding = 1'b0;
        for (int i = 0; i < NumChannels; i++) begin
          if (outstanding[i] && !open_loop[i]) closed_outstanding = 1'b1;
        end
        if (!closed_outstanding) begin
          rate_changed = 1'b1;
          rate_k <= chance(30) ? ExampleRateK : (chance(50) ? 32'h0800_0000 : tb_random() >> 2);
        end
        start <= random_start(chan_t'(c));
        if (chance(20) && !closed_outstanding) begin
          start.code_freq <= ExampleCodeFreq;
          rate_k          <= ExampleRateK;
        end
      end
      start_valid <= start_busy;
      cmd_ready   <= chance(60);

      // Records, at most one every other cycle as the lane posts them, in bursts so that many
      // channels are pending at once
      rec_driven = 1'b0;
      if (posting && !rec_valid && chance((cycle / 2000) % 2 == 0 ? 70 : 20)) begin
        c = pick(NumChannels);
        if (state[c] != ChIdle && !outstanding[c] && !(rate_changed && !open_loop[c])
            && !(rescale_busy && rescale.chan == chan_t'(c))) begin
          if (!open_loop[c] && chance(3)) begin
            next_epoch[c] = next_epoch[c] + 16'(1 + pick(chance(50) ? 4 : 60));
            gaps++;
          end
          posted[c] = random_record(c, gen[c], next_epoch[c]);
          if (!open_loop[c]) posted[c] = shape_closed_record(c, posted[c]);
          rate_k_posted[c] = switched[c] ? rs_rate_k : rate_k;
          if (switched[c] && !open_loop[c]) rescales_switched_checked++;
          rec <= posted[c];
          if (next_epoch[c] == 16'hFFFF) wraps++;
          if (next_epoch[c] == 16'hFFFF && last_synced[c]) synced_wraps++;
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
      rate_changed = 1'b0;

      // Rescales of channels with nothing outstanding, and now and then a commit. The scale and
      // both constants move only while no rescale runs and no closed-loop record is in flight.
      c            = pick(NumChannels);
      if (!rescale_busy && state[c] == ChActive && !outstanding[c] && !rec_driven && chance(
              4
          )) begin
        rescale_busy = 1'b1;
        rescale <= '{chan: chan_t'(c), gen: gen[c]};
      end
      rescale_valid <= rescale_busy;
      rs_commit     <= 1'b0;
      closed_outstanding = 1'b0;
      for (int i = 0; i < NumChannels; i++) begin
        if (outstanding[i] && !open_loop[i]) closed_outstanding = 1'b1;
      end
      if (!rescale_busy && rescale_quiet > 8 && !closed_outstanding && !rec_driven && chance(
              2
          )) begin
        rs_commit <= 1'b1;
        rate_k    <= rs_rate_k;
        rs_rate_k <= chance(30) ? ExampleRateK : tb_random() >> 2;
        rate_changed = 1'b1;
        unique case (pick(
            4
        ))
          0:       rs_scale.inc_scale <= 32'h0100_0000;
          1:       rs_scale.inc_scale <= 32'h0080_0000;
          2:       rs_scale.inc_scale <= 32'h0200_0000;
          default: rs_scale.inc_scale <= tb_random();
        endcase
      end

      // Loss-of-lock strobe goes out with its record
      check(loss_of_lock == (ack_valid && !open_loop[ack.chan] && out.loop.trace.loss),
            "loss-of-lock strobe");

      // Bit sync for the record just acknowledged, so it always meets the latency bound
      bit_sync_valid <= 1'b0;
      if (ack_valid && !open_loop[ack.chan] && chance(5)) begin
        choice = pick(BitEpochs);
        bit_sync_valid <= 1'b1;
        bit_sync <= '{
            chan: ack.chan,
            gen: ack.gen,
            epoch: ack.epoch,
            edge_pos: BitEdgeW'(choice)
        };
        tb_loop_sync(int'(ack.chan), int'(ack.epoch), int'(choice));
      end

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
    int unsigned        left;
    logic        [31:0] lol_low;
    logic        [31:0] lol_high;
    bit                 error;
    wait (configured);
    repeat (RunCycles) @(posedge clk);
    posting = 1'b0;
    repeat (DrainCycles) @(posedge clk);
    reg_access(1'b0, 16'h0308, '0, lol_low, error);
    reg_access(1'b0, 16'h030C, '0, lol_high, error);
    for (int c = 0; c < NumChannels; c++) begin
      check(((c < 32) ? lol_low[c%32] : lol_high[c%32]) == lol[c], $sformatf(
            "LOOP_LOL bit of channel %0d", c));
    end
    check(closed_checks > 1000 && closed_updates > 300 && nu_valids > 50, $sformatf(
          "closed-loop mix %0d records %0d updates %0d nu", closed_checks, closed_updates, nu_valids
          ));
    check(
        handoffs > 3 && losses > 1 && gaps > 20 && syncs_applied > 3, $sformatf(
        "mode mix %0d handoffs %0d losses %0d gaps %0d syncs", handoffs, losses, gaps, syncs_applied
        ));
    check(tau_saturated > 0 && doppler_saturated > 0 && zero_windows > 0 && cn0_cells > 0,
          $sformatf(
          "corners %0d tau %0d doppler %0d zero %0d cn0",
          tau_saturated,
          doppler_saturated,
          zero_windows,
          cn0_cells
          ));
    $display("seed %0d: closed %0d records %0d updates %0d nu %0d handoffs %0d losses %0d gaps",
             seed, closed_checks, closed_updates, nu_valids, handoffs, losses, gaps);
    $display("seed %0d: %0d syncs, corners %0d tau %0d doppler %0d zero %0d cn0", seed,
             syncs_applied, tau_saturated, doppler_saturated, zero_windows, cn0_cells);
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
    check(rescales > 100 && commits > 10 && rescales_switched_checked > 20, $sformatf(
          "rate-switch mix %0d rescales %0d commits %0d switched records",
          rescales,
          commits,
          rescales_switched_checked
          ));
    $display("seed %0d: %0d rescales, %0d commits, %0d closed records of switched channels", seed,
             rescales, commits, rescales_switched_checked);
    $display("seed %0d: %0d acks, max latency %0d (bound %0d), %0d stale, starts %0d/%0d/%0d,",
             seed, acks, max_latency, LatencyBound, stale_posted, starts_accepted,
             starts_refused_busy, starts_illegal);
    $display("seed %0d: updates %0d armed %0d applied %0d held, %0d wraps, %0d with bit sync",
             seed, updates_armed, updates_applied, updates_early_seen, wraps, synced_wraps);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS seed %0d", seed);
    $finish;
  end

endmodule
