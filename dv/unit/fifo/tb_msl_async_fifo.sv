// Unit testbench for msl_async_fifo: unrelated clocks, backpressure, one-sided resets and drops
`timescale 1ps / 1ps

module tb_msl_async_fifo;

  localparam int unsigned Width = 72;
  localparam int unsigned Depth = 16;
  localparam int unsigned SeqW = 64;
  localparam logic [Width-SeqW-1:0] Marker = 8'hA5;
  localparam int unsigned MinPeriod = 1000;
  localparam int unsigned MaxPeriod = 40000;
  localparam int unsigned MaxResetPeriods = 6;
  localparam int unsigned StallPeriods = 4000;
  localparam int unsigned MinPops = 2000;
  localparam int unsigned MinResets = 10;
  localparam int unsigned ResumePeriods = 25;
  localparam int unsigned DroppedW = $clog2(Depth) + 2;
  // Write edges the read reset needs to reach the write side's ready
  localparam int unsigned ReadDownEdges = 3;

  // Run settings
  int unsigned                 seed;
  int unsigned                 run_periods;
  int unsigned                 wr_period;
  int unsigned                 rd_period;
  int unsigned                 slow_period;
  int unsigned                 wr_valid_pct;
  int unsigned                 rd_ready_pct;

  logic                        wr_clk;
  logic                        rd_clk;
  logic                        wr_rst_pin_n;
  logic                        rd_rst_pin_n;
  logic                        wr_rst_n;
  logic                        rd_rst_n;

  logic                        wr_valid;
  logic            [Width-1:0] wr_data;
  logic                        wr_ready;
  logic                        wr_clearing;
  logic         [DroppedW-1:0] wr_dropped;
  logic                        rd_valid;
  logic            [Width-1:0] rd_data;
  logic                        rd_ready;
  logic                        rd_clearing;

  // Scoreboard state
  longint unsigned             next_seq;
  int unsigned                 wr_epoch;
  longint unsigned             epoch_first       [int unsigned];
  int unsigned                 epoch_of          [longint unsigned];
  longint unsigned             expect_seq;
  int unsigned                 expect_epoch;
  bit                          expect_reload;
  bit                          rd_clearing_seen;
  int unsigned                 errors;
  int unsigned                 pops;
  int unsigned                 pushes;
  int unsigned                 resumes;
  int unsigned                 wr_resets;
  int unsigned                 rd_resets;
  int unsigned                 wr_first_attempts;
  int unsigned                 rd_first_attempts;
  bit                          wr_after_reset;
  bit                          rd_after_reset;
  longint unsigned             last_pop_time;

  // Word accounts per write epoch
  // The reader registers every word it pops, as the ring does, and keeps it only if the next
  // read edge comes out of reset. A write epoch that a close ends must have every word it
  // pushed either kept or reported dropped.
  int unsigned                 epoch_pushed      [int unsigned];
  int unsigned                 epoch_kept        [int unsigned];
  int unsigned                 epoch_dropped     [int unsigned];
  bit                          epoch_abandoned   [int unsigned];
  bit                          rd_held;
  int unsigned                 rd_held_epoch;
  int unsigned                 rd_down_edges;
  int unsigned                 epochs_checked;
  int unsigned                 epochs_with_drops;
  int unsigned                 kept_in_reset;

  msl_sync_reset u_wr_reset (
      .clk_i      (wr_clk),
      .rst_ni     (wr_rst_pin_n),
      .test_mode_i(1'b0),
      .rst_no     (wr_rst_n)
  );

  msl_sync_reset u_rd_reset (
      .clk_i      (rd_clk),
      .rst_ni     (rd_rst_pin_n),
      .test_mode_i(1'b0),
      .rst_no     (rd_rst_n)
  );

  msl_async_fifo #(
      .WIDTH(Width),
      .DEPTH(Depth)
  ) u_dut (
      .wr_clk_i     (wr_clk),
      .wr_rst_ni    (wr_rst_n),
      .wr_valid_i   (wr_valid),
      .wr_data_i    (wr_data),
      .wr_ready_o   (wr_ready),
      .wr_clearing_o(wr_clearing),
      .wr_dropped_o (wr_dropped),
      .rd_clk_i     (rd_clk),
      .rd_gated_clk_i(1'b0),
      .rd_rst_ni    (rd_rst_n),
      .rd_valid_o   (rd_valid),
      .rd_data_o    (rd_data),
      .rd_ready_i   (rd_ready),
      .rd_clearing_o(rd_clearing),
      .test_mode_i  (1'b0)
  );

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR @%0t seed %0d: %s", $time, seed, message);
  endtask

  // Settings and clocks
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("periods=%d", run_periods)) run_periods = 20000;
    void'($urandom(seed));
    wr_period = 2 * pick(MinPeriod / 2, MaxPeriod / 2);
    rd_period = 2 * pick(MinPeriod / 2, MaxPeriod / 2);
    // Every other seed keeps the ratio near one, where the pointers race hardest
    if (seed % 2 == 0) rd_period = 2 * pick(wr_period * 9 / 20, wr_period * 11 / 20);
    slow_period  = (wr_period > rd_period) ? wr_period : rd_period;
    wr_valid_pct = pick(20, 100);
    rd_ready_pct = pick(20, 100);
    $display("seed %0d: write period %0d ps, read period %0d ps, valid %0d%%, ready %0d%%", seed,
             wr_period, rd_period, wr_valid_pct, rd_ready_pct);
  end

  initial begin
    wr_clk = 1'b0;
    #(pick(1, 5000));
    forever #(wr_period / 2) wr_clk = !wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    #(pick(1, 5000));
    forever #(rd_period / 2) rd_clk = !rd_clk;
  end

  // Epoch starts when the write side leaves its clear
  always @(negedge wr_clearing) begin
    if (wr_rst_n) begin
      check_epoch(wr_epoch);
      wr_epoch++;
      epoch_first[wr_epoch] = next_seq;
    end
  end

  function automatic int unsigned account(ref int unsigned counts[int unsigned],
                                          input int unsigned epoch);
    return counts.exists(epoch) ? counts[epoch] : 0;
  endfunction

  task automatic check_epoch(int unsigned epoch);
    int unsigned pushed, kept, dropped;
    if (epoch_abandoned.exists(epoch)) return;
    pushed  = account(epoch_pushed, epoch);
    kept    = account(epoch_kept, epoch);
    dropped = account(epoch_dropped, epoch);
    if (pushed != kept + dropped) begin
      fail($sformatf("epoch %0d: %0d words pushed, %0d kept by the reader, %0d reported dropped",
                     epoch, pushed, kept, dropped));
    end
    epochs_checked++;
    if (dropped != 0) epochs_with_drops++;
  endtask

  // Drops, and no write once the read reset has reached the write side
  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      epoch_abandoned[wr_epoch] = 1'b1;
    end else if (wr_dropped != 0) begin
      if (!wr_clearing) fail("drop reported outside a clear");
      epoch_dropped[wr_epoch] = account(epoch_dropped, wr_epoch) + int'(wr_dropped);
    end
    if (wr_rst_n && wr_valid && wr_ready && rd_down_edges >= ReadDownEdges) begin
      fail($sformatf("write accepted %0d write edges into a read reset", rd_down_edges));
    end
    rd_down_edges = rd_rst_n ? 0 : rd_down_edges + 1;
  end

  // Writer with a counter payload
  always @(posedge wr_clk) begin
    if (wr_valid && wr_ready) begin
      if (!wr_rst_n || wr_clearing) fail("write accepted in reset or clear");
      epoch_of[next_seq] = wr_epoch;
      epoch_pushed[wr_epoch] = account(epoch_pushed, wr_epoch) + 1;
      next_seq++;
      pushes++;
    end
    if (wr_after_reset && wr_rst_n) begin
      wr_after_reset <= 1'b0;
      if (wr_valid) wr_first_attempts++;
    end
    if (!wr_rst_n) begin
      wr_valid       <= 1'b1;
      wr_after_reset <= 1'b1;
    end else if (!(wr_valid && !wr_ready)) begin
      wr_valid <= pick(1, 100) <= wr_valid_pct;
    end
    wr_data <= {Marker, SeqW'(next_seq)};
  end

  // Reader and scoreboard
  always @(posedge rd_clk) begin
    if (rd_held && rd_rst_n) begin
      epoch_kept[rd_held_epoch] = account(epoch_kept, rd_held_epoch) + 1;
    end else if (rd_held) begin
      kept_in_reset++;
    end
    rd_held = 1'b0;
    if (rd_valid && rd_clearing) fail("valid while clearing");
    if (rd_clearing) begin
      expect_reload    = 1'b1;
      rd_clearing_seen = 1'b1;
    end else if (expect_reload) begin
      expect_reload = 1'b0;
      expect_epoch  = wr_epoch;
      expect_seq    = epoch_first.exists(wr_epoch) ? epoch_first[wr_epoch] : '1;
      resumes++;
    end
    if (rd_valid && rd_ready) begin
      if (!rd_rst_n) fail("read in reset");
      if (rd_data[Width-1:SeqW] != Marker) begin
        fail($sformatf("corrupt word %h", rd_data));
      end else if (rd_data[SeqW-1:0] != expect_seq) begin
        fail($sformatf(
             "read word %0d, expected %0d (epoch %0d)", rd_data[SeqW-1:0], expect_seq, expect_epoch
             ));
      end else if (!epoch_of.exists(expect_seq) || epoch_of[expect_seq] != expect_epoch) begin
        fail($sformatf("word %0d was not written in epoch %0d", expect_seq, expect_epoch));
      end
      if (epoch_of.exists(rd_data[SeqW-1:0])) begin
        rd_held       = 1'b1;
        rd_held_epoch = epoch_of[rd_data[SeqW-1:0]];
      end
      expect_seq++;
      pops++;
      last_pop_time = $time;
    end
    if (rd_after_reset && rd_rst_n) begin
      rd_after_reset <= 1'b0;
      if (rd_ready) rd_first_attempts++;
    end
    if (!rd_rst_n) begin
      rd_ready       <= 1'b1;
      rd_after_reset <= 1'b1;
    end else begin
      rd_ready <= pick(1, 100) <= rd_ready_pct;
    end
  end

  // One-sided resets at random phase
  initial begin
    wr_valid     = 1'b0;
    wr_data      = '0;
    rd_ready     = 1'b0;
    // Pins start high so that power-up gives a real falling edge
    wr_rst_pin_n = 1'b1;
    rd_rst_pin_n = 1'b1;
    #1;
    wr_rst_pin_n = 1'b0;
    rd_rst_pin_n = 1'b0;
    #(3 * MaxPeriod);
    if (pick(0, 1) == 1) begin
      wr_rst_pin_n = 1'b1;
      #(pick(1, 4 * MaxPeriod));
      rd_rst_pin_n = 1'b1;
    end else begin
      rd_rst_pin_n = 1'b1;
      #(pick(1, 4 * MaxPeriod));
      wr_rst_pin_n = 1'b1;
    end
    forever begin
      #(ResumePeriods * slow_period);
      if (wr_clearing || rd_clearing) fail("clear handshake did not finish after reset");
      #(pick(5, 600) * slow_period + pick(0, slow_period));
      if (pick(0, 1) == 1) begin
        wr_rst_pin_n = 1'b0;
        wr_resets++;
        #(pick(1, MaxResetPeriods * rd_period));
        wr_rst_pin_n = 1'b1;
      end else begin
        rd_rst_pin_n = 1'b0;
        rd_resets++;
        #(pick(1, MaxResetPeriods * wr_period));
        rd_rst_pin_n = 1'b1;
      end
    end
  end

  // Watchdog and closing checks
  initial begin
    last_pop_time = 0;
    for (int unsigned period = 0; period < run_periods; period++) begin
      #(slow_period);
      if ($time > last_pop_time + longint'(StallPeriods) * slow_period) begin
        fail("no word read for too long");
        break;
      end
    end
    if (pops < MinPops) fail($sformatf("only %0d words read", pops));
    if (wr_resets + rd_resets < MinResets) fail("too few resets");
    if (wr_resets == 0 || rd_resets == 0) fail("a domain was never reset alone");
    if (wr_first_attempts == 0 || rd_first_attempts == 0) fail("no access right after a reset");
    if (epochs_checked < MinResets) fail($sformatf("only %0d epochs checked", epochs_checked));
    $display(
        "seed %0d: %0d pushed, %0d read, %0d write resets, %0d read resets, %0d resumes, %0d errors",
        seed, pushes, pops, wr_resets, rd_resets, resumes, errors);
    $display("seed %0d: %0d epochs accounted, %0d with drops, %0d pops lost to a read reset",
             seed, epochs_checked, epochs_with_drops, kept_in_reset);
    if (errors == 0) begin
      $display("PASS seed %0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL seed %0d", seed);
    end
  end

endmodule
