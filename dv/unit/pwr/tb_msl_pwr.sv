// Unit testbench for msl_pwr against a cycle reference of the sequencer, registers and statistics
`timescale 1ns / 1ps

module tb_msl_pwr;
  import msl_pkg::*;
  import msl_pwr_pkg::*;

  import "DPI-C" function void tb_rng_seed(input int unsigned seed);
  import "DPI-C" function int unsigned tb_rng_below(input int unsigned bound);
  import "DPI-C" function int unsigned tb_rng_word();

  // The decision pipeline may show a decision this many cycles after the reference
  localparam int DecisionLag = 3;
  localparam int History = DecisionLag + 1;
  localparam int WakeGrantLimit = 40;
  localparam int MinBlockCycles = 6;
  localparam int FailPrintLimit = 30;

  // DUT connections
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic                             req_valid;
  unit_reg_req_t                    req;
  logic                             rsp_valid;
  unit_reg_rsp_t                    rsp;
  block_t                           write_block;
  logic                             fe_enable_cfg;
  logic                             fe_enable;
  logic                             meas_enable;
  sample_index_t                    latch_sample;
  sample_index_t                    latch_after;
  logic                             acq_busy;
  logic                             acq_access;
  logic                             rs_armed;
  pwr_sched_t                       sched;
  logic                             sched_asleep;
  logic                             sched_prop_done;
  logic                             sched_ring_wake;
  logic          [NumPwrCounts-1:1] clk_req;
  logic          [NumPwrCounts-1:1] clk_en;
  mem_sleep_t                       mem_sleep;
  mem_awake_t                       mem_settled;
  logic                             mem_wake_req;
  logic                             mem_awake;
  logic                             ring_write_hold;
  logic                             wake_irq;
  logic                             pwr_on;

  always #1 clk = ~clk;

  msl_pwr u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .test_mode_i      (1'b0),
      .reg_req_valid_i  (req_valid),
      .reg_req_i        (req),
      .reg_rsp_valid_o  (rsp_valid),
      .reg_rsp_o        (rsp),
      .write_block_i    (write_block),
      .fe_enable_cfg_i  (fe_enable_cfg),
      .fe_enable_o      (fe_enable),
      .meas_enable_i    (meas_enable),
      .latch_sample_i   (latch_sample),
      .latch_after_i    (latch_after),
      .acq_busy_i       (acq_busy),
      .acq_access_i     (acq_access),
      .rs_armed_i       (rs_armed),
      .sched_o          (sched),
      .sched_asleep_i   (sched_asleep),
      .units_idle_i     (1'b1),
      .sched_prop_done_i(sched_prop_done),
      .sched_ring_wake_i(sched_ring_wake),
      .clk_req_i        (clk_req),
      .clk_en_o         (clk_en),
      .force_clocks_o   (),
      .mem_sleep_o      (mem_sleep),
      .mem_settled_o    (mem_settled),
      .mem_wake_req_i   (mem_wake_req),
      .mem_awake_o      (mem_awake),
      .ring_write_hold_o(ring_write_hold),
      .wake_irq_o       (wake_irq),
      .on_o             (pwr_on)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= FailPrintLimit) begin
        $display("FAIL t=%0t %s", $time, what);
      end
    end
  endfunction

  // PWR_COUNT u: counters 0 to 6 from offset 0x20, the later ones from 0x60
  function automatic logic [7:0] counter_offset(int unsigned u);
    return (u < 7) ? 8'(32 + 8 * u) : 8'(96 + 8 * (u - 7));
  endfunction

  function automatic int unsigned rnd(int unsigned bound);
    return tb_rng_below(bound);
  endfunction

  // Stimulus state, driven at the falling edge
  longint          writer_block;
  int              block_timer;
  int              block_length;
  longint          sample_s;
  longint          sample_after;
  int              acq_timer;
  int              rs_timer;
  bit              channels_idle;
  int              mode_timer;
  int              asleep_delay;
  int              prop_delay;
  bit              channels_sleeping;
  int              wake_wait;
  int              wake_linger;
  bit              wake_granted;

  // Reference: settings
  bit              r_duty;
  bit              r_force;
  longint          r_on;
  longint          r_off;
  longint          r_wake;
  longint          r_guard;

  // Reference: sequencer
  pwr_state_e      r_state;
  longint          r_cand;
  longint          r_boff;
  longint          r_wblock;
  longint          r_bon;
  bit              r_waking;
  int              r_wake_count;
  bit              r_hold;
  bit              r_host_woken;
  bit              r_ring_woken;
  int              r_acq_idle;
  mem_sleep_t      r_sleep;
  bit              r_fe;
  bit              r_irq;
  longint          r_decided_at;
  longint          cycle;

  // Reference: statistics
  longint unsigned r_count           [NumPwrCounts];
  logic            r_count_en        [NumPwrCounts];
  longint unsigned r_hi_seen         [NumPwrCounts];
  int unsigned     r_on_count;
  int unsigned     r_off_count;
  int unsigned     r_unsure_count;
  longint          r_last_block;
  bit              r_block_seen;

  // Expected outputs per cycle, newest first
  typedef struct packed {
    pwr_state_e state;
    logic fe;
    logic ring;
    logic track;
    logic sleep;
    logic propagate;
    block_t off_block;
    block_t wake_block;
    logic irq;
    logic hold;
  } seq_view_t;

  seq_view_t        view_hist          [History];
  logic             acq_hist           [History];
  logic             on_hist            [History];
  logic             fe_on_hist         [History];

  // Expected register response
  bit               rsp_due;
  bit               rsp_error;
  logic      [31:0] rsp_rdata;
  bit               rsp_lagged;
  bit               rsp_ranged;
  logic      [31:0] rsp_max;
  logic      [15:0] rsp_addr;
  logic      [31:0] rsp_choices        [History];

  // Coverage
  int               cov_uncut;
  int               cov_cut;
  int               cov_none;
  int               cov_postpone;
  int               cov_postpone_rs;
  int               cov_window         [      3];
  int               cov_skip_reach;
  int               cov_clear_mid;
  int               cov_host_wake_off;
  int               cov_ring_wake_off;
  int               cov_late_hold;
  int               late_hold;
  int               cov_slverr;
  int               cov_stats_clear;
  int               cov_carry;
  int               cov_reset          [      4];
  int               cov_reset_deciding;
  int               cov_latch_after;
  int               cov_sample_changed;

  // Reference reset
  task automatic ref_reset();
    r_duty       = 1'b0;
    r_force      = 1'b0;
    r_on         = 100;
    r_off        = 890;
    r_wake       = 10;
    r_guard      = 67584;
    r_state      = PwrOn;
    r_cand       = 0;
    r_boff       = 0;
    r_wblock     = 0;
    r_bon        = 0;
    r_waking     = 1'b0;
    r_wake_count = 0;
    r_hold       = 1'b0;
    r_host_woken = 1'b0;
    r_ring_woken = 1'b0;
    r_acq_idle   = AcqIdleCycles - 1;
    r_sleep      = '0;
    r_fe         = 1'b0;
    r_irq        = 1'b0;
    r_decided_at = -100;
    for (int u = 0; u < NumPwrCounts; u++) begin
      r_count[u]    = 0;
      r_count_en[u] = 1'b0;
      r_hi_seen[u]  = 0;
    end
    r_on_count     = 0;
    r_off_count    = 0;
    r_unsure_count = 0;
    r_block_seen   = 1'b0;
    rsp_due        = 1'b0;
  endtask

  function automatic bit reached(longint writer, longint target);
    return writer >= target;
  endfunction

  // Decision of doc/power.rst at the cycle the writer reaches the candidate
  function automatic void ref_decide(output bit take, output longint next_cand);
    longint boff;
    longint wblock;
    longint start;
    longint latch;
    bit     in_window;
    longint cut;
    boff      = r_cand;
    wblock    = boff + r_off + r_wake;
    start     = boff * 1024 - r_guard;
    in_window = 1'b0;
    latch     = 0;
    take      = 1'b1;
    next_cand = r_cand;
    if (meas_enable) begin
      latch     = (sample_s >= start) ? sample_s : sample_after;
      in_window = (latch >= start) && (latch < wblock * 1024 + r_guard);
      if (sample_s < start && in_window) cov_latch_after++;
      // Where in the guarded window the latch lies: start, middle or end
      if (in_window) begin
        if (latch - start < 4096) cov_window[0]++;
        else if (wblock * 1024 + r_guard - latch <= 4096) cov_window[2]++;
        else cov_window[1]++;
      end
    end
    if (in_window) begin
      cut = (latch - r_guard) >>> 10;
      if (cut - r_wake - boff >= 1) begin
        wblock = cut;
        cov_cut++;
      end else begin
        take      = 1'b0;
        next_cand = ((latch + r_guard) >>> 10) + 1;
        cov_none++;
      end
    end else begin
      cov_uncut++;
    end
    if (take) begin
      r_boff   = boff;
      r_wblock = wblock;
      r_bon    = wblock - r_wake;
    end
  endfunction

  // Expected response of a register access, against the reference before this cycle's update
  function automatic void ref_access(input unit_reg_req_t access, output bit stats_clear,
                                     output bit duty_set);
    logic [7:0] offset;
    bit         known;
    bit         read_only;
    offset      = {access.addr[7:2], 2'b00};
    known       = 1'b1;
    read_only   = 1'b1;
    rsp_rdata   = '0;
    rsp_lagged  = 1'b0;
    rsp_ranged  = 1'b0;
    stats_clear = 1'b0;
    duty_set    = 1'b0;
    case (offset)
      RegCtrl: begin
        rsp_rdata = {30'b0, r_force, r_duty};
        read_only = 1'b0;
      end
      RegOnBlocks: begin
        rsp_rdata = 32'(r_on);
        read_only = 1'b0;
      end
      RegOffBlocks: begin
        rsp_rdata = 32'(r_off);
        read_only = 1'b0;
      end
      RegWakeBlocks: begin
        rsp_rdata = 32'(r_wake);
        read_only = 1'b0;
      end
      RegLatchGuard: begin
        rsp_rdata = 32'(r_guard);
        read_only = 1'b0;
      end
      RegStatus: begin
        rsp_lagged = 1'b1;
        for (int k = 0; k < History; k++) rsp_choices[k] = 32'(view_hist[k].state);
      end
      RegOffBlock: begin
        rsp_lagged = 1'b1;
        for (int k = 0; k < History; k++) rsp_choices[k] = view_hist[k].off_block;
      end
      RegWakeBlock: begin
        rsp_lagged = 1'b1;
        for (int k = 0; k < History; k++) rsp_choices[k] = view_hist[k].wake_block;
      end
      RegOnCount: begin
        rsp_rdata  = r_on_count;
        rsp_max    = r_on_count + r_unsure_count;
        rsp_ranged = 1'b1;
      end
      RegOffCount: begin
        rsp_rdata  = r_off_count;
        rsp_max    = r_off_count + r_unsure_count;
        rsp_ranged = 1'b1;
      end
      default: begin
        known = 1'b0;
        for (int u = 0; u < NumPwrCounts; u++) begin
          if (offset == counter_offset(u)) begin
            known     = 1'b1;
            rsp_rdata = r_count[u][31:0];
            if (!access.write) r_hi_seen[u] = r_count[u] >> 32;
          end else if (offset == counter_offset(u) + 8'd4) begin
            known     = 1'b1;
            rsp_rdata = r_hi_seen[u][31:0];
          end
        end
      end
    endcase
    rsp_error = !known || (access.write && read_only);
    if (rsp_error || access.write) begin
      rsp_rdata  = '0;
      rsp_lagged = 1'b0;
      rsp_ranged = 1'b0;
    end
    if (rsp_error) cov_slverr++;
    if (access.write && !rsp_error) begin
      case (offset)
        RegCtrl: begin
          duty_set    = access.wdata[0] && !r_duty;
          stats_clear = access.wdata[2];
          if (!access.wdata[0] && r_duty && r_state != PwrOn) cov_clear_mid++;
          r_duty  = access.wdata[0];
          r_force = access.wdata[1];
        end
        RegOnBlocks:   r_on = longint'(access.wdata[OnBlocksW-1:0]);
        RegOffBlocks:  r_off = longint'(access.wdata[OffBlocksW-1:0]);
        RegWakeBlocks: r_wake = longint'(access.wdata[WakeBlocksW-1:0]);
        RegLatchGuard: r_guard = longint'(access.wdata);
        default:       ;
      endcase
    end
  endfunction

  // One reference cycle, on the inputs of the cycle that ends at this edge. A register write
  // takes effect in the next cycle, so the sequencer and the counters see the settings from
  // before the access.
  task automatic ref_step();
    bit     stats_clear;
    bit     duty_set;
    bit     duty_now;
    bit     force_now;
    longint on_now;
    longint off_now;
    longint wake_now;
    longint guard_now;
    longint on_new;
    longint off_new;
    longint wake_new;
    longint guard_new;
    bit     fe_now;
    duty_now    = r_duty;
    force_now   = r_force;
    on_now      = r_on;
    off_now     = r_off;
    wake_now    = r_wake;
    guard_now   = r_guard;
    fe_now      = view_hist[0].fe;
    stats_clear = 1'b0;
    duty_set    = 1'b0;
    rsp_due     = req_valid;
    rsp_addr    = req.addr;
    if (req_valid) ref_access(req, stats_clear, duty_set);

    // Sequencer on this cycle's settings
    on_new    = r_on;
    off_new   = r_off;
    wake_new  = r_wake;
    guard_new = r_guard;
    r_on      = on_now;
    r_off     = off_now;
    r_wake    = wake_now;
    r_guard   = guard_now;
    ref_sequence(duty_set, duty_now);
    r_on    = on_new;
    r_off   = off_new;
    r_wake  = wake_new;
    r_guard = guard_new;

    // Statistics, one count per edge of an enabled cycle
    for (int u = 0; u < NumPwrCounts; u++) begin
      r_count_en[u] = (u == 0) || clk_req[u] || force_now;
      if (stats_clear) begin
        r_count[u]   = 0;
        r_hi_seen[u] = 0;
      end else begin
        r_count[u] += longint'(r_count_en[u]);
      end
    end
    // A block that starts while the enable is still moving through the decision latency may
    // count either way
    if (stats_clear) begin
      r_on_count     = 0;
      r_off_count    = 0;
      r_unsure_count = 0;
      cov_stats_clear++;
    end else if (r_block_seen && (writer_block != r_last_block)) begin
      bit settled;
      settled = 1'b1;
      for (int k = 0; k < History; k++) begin
        if ((k > 0 && view_hist[k].fe != fe_now) || fe_on_hist[k] != fe_now) settled = 1'b0;
      end
      if (!settled) r_unsure_count++;
      else if (fe_now) r_on_count++;
      else r_off_count++;
    end
    r_last_block = writer_block;
    r_block_seen = 1'b1;
  endtask

  // Sequencer step, settings as they were during the cycle
  task automatic ref_sequence(bit duty_set, bit duty_enable);
    bit         take;
    longint     next_cand;
    pwr_state_e state_d;
    longint     cand_d;
    bit         waking_d;
    int         wake_count_d;
    bit         host_woken_d;
    bit         ring_woken_d;
    mem_sleep_t sleep_d;
    bit         on_reach;
    bit         acq_idle;
    seq_view_t  view;

    state_d      = r_state;
    cand_d       = r_cand;
    waking_d     = 1'b0;
    wake_count_d = 0;
    if (duty_set) cand_d = writer_block + r_on;
    r_irq = 1'b0;

    case (r_state)
      PwrOn: begin
        // One decision at a time: a candidate reached while one is in the pipeline waits for it
        if (duty_enable && reached(
                writer_block, r_cand
            ) && (cycle - r_decided_at > DecisionLag)) begin
          if (writer_block > r_cand) cov_skip_reach++;
          if (acq_busy || rs_armed) begin
            cand_d = r_cand + 1;
            if (acq_busy) cov_postpone++;
            else cov_postpone_rs++;
          end else begin
            ref_decide(take, next_cand);
            r_decided_at = cycle;
            if (take) state_d = PwrSleep;
            else cand_d = next_cand;
          end
        end
      end
      PwrSleep: begin
        if (sched_asleep) state_d = PwrOff;
      end
      PwrOff: begin
        if (r_waking) begin
          if (r_wake_count == 0) begin
            state_d = PwrWake;
          end else begin
            waking_d     = 1'b1;
            wake_count_d = r_wake_count - 1;
          end
        end else if (reached(writer_block, r_bon)) begin
          waking_d     = 1'b1;
          wake_count_d = MemWakeCycles - 1;
        end
      end
      PwrWake: begin
        if (sched_prop_done) begin
          state_d = PwrOn;
          cand_d  = r_wblock + r_on;
          r_irq   = 1'b1;
        end
      end
      default: ;
    endcase

    // Memory groups
    on_reach     = reached(writer_block, r_bon);
    ring_woken_d = (r_state == PwrOff) && (state_d == PwrOff) && (r_ring_woken || sched_ring_wake);
    if (sched_ring_wake && r_state == PwrOff && state_d == PwrOff) cov_ring_wake_off++;
    host_woken_d = (state_d != PwrOn) && (r_host_woken || mem_wake_req || ring_woken_d);
    if (mem_wake_req && state_d == PwrOff) cov_host_wake_off++;
    acq_idle      = !acq_busy && !acq_access && (r_acq_idle == 0);
    sleep_d.ring  = (state_d == PwrOff) && !waking_d && !on_reach && !ring_woken_d;
    sleep_d.track = sleep_d.ring && sched_asleep && !host_woken_d;
    sleep_d.acq   = acq_idle && !host_woken_d;
    if (acq_busy || acq_access) r_acq_idle = AcqIdleCycles - 1;
    else if (r_acq_idle != 0) r_acq_idle--;

    // Ring hold from OFF entry until the writer reaches Bon + 1
    if (r_state == PwrSleep && state_d == PwrOff) r_hold = 1'b1;
    else if (reached(writer_block, r_bon + 1)) r_hold = 1'b0;

    r_fe         = fe_enable_cfg && (state_d == PwrOn || state_d == PwrWake
                                     || ((r_state == PwrSleep || r_state == PwrOff) && on_reach));
    r_state = state_d;
    r_cand = cand_d;
    r_waking = waking_d;
    r_wake_count = wake_count_d;
    r_host_woken = host_woken_d;
    r_ring_woken = ring_woken_d;
    r_sleep = sleep_d;

    // Expected view of the next cycle
    for (int k = History - 1; k > 0; k--) begin
      view_hist[k]  = view_hist[k-1];
      acq_hist[k]   = acq_hist[k-1];
      on_hist[k]    = on_hist[k-1];
      fe_on_hist[k] = fe_on_hist[k-1];
    end
    view.state      = r_state;
    view.fe         = r_fe;
    view.ring       = r_sleep.ring;
    view.track      = r_sleep.track;
    view.sleep      = r_state != PwrOn;
    view.propagate  = r_state == PwrWake;
    view.off_block  = block_t'(r_boff);
    view.wake_block = block_t'(r_wblock);
    view.irq        = r_irq;
    view.hold       = r_hold;
    view_hist[0]    = view;
    acq_hist[0]     = r_sleep.acq;
    on_hist[0]      = (r_state == PwrOn) && sched_prop_done;
    // While a decision is in the pipeline the sequencer is still in ON, where the enable follows
    // FE_CFG, so a change of FE_CFG in those cycles shows even when the interval is taken
    fe_on_hist[0]   = (cycle - r_decided_at <= DecisionLag) ? fe_enable_cfg : r_fe;
  endtask

  int track_awake_seen;
  int acq_awake_seen;
  int ring_awake_seen;

  // Compare the DUT against the reference window
  task automatic check_outputs();
    seq_view_t seen;
    bit        match;
    bit        hold_ok;
    seen.state      = pwr_state_e'(u_dut.state);
    seen.fe         = 1'b0;
    seen.ring       = mem_sleep.ring;
    seen.track      = mem_sleep.track;
    seen.sleep      = sched.sleep;
    seen.propagate  = sched.propagate;
    seen.off_block  = sched.off_block;
    seen.wake_block = sched.wake_block;
    seen.irq        = 1'b0;
    seen.hold       = 1'b0;

    // The hold output follows the live writer block
    match           = 1'b0;
    for (int k = 0; k < History; k++) begin
      seq_view_t expect_view;
      expect_view      = view_hist[k];
      hold_ok          = expect_view.hold && !reached(writer_block, r_bon + 1);
      expect_view.hold = 1'b0;
      expect_view.irq  = 1'b0;
      expect_view.fe   = 1'b0;
      if ((expect_view == seen) && (hold_ok == ring_write_hold)) match = 1'b1;
    end
    check(match, $sformatf(
          "sequencer view: state %0d fe %0b sleep r%0b t%0b sched %0b/%0b blocks %0d/%0d irq %0b hold %0b, reference state %0d fe %0b sleep r%0b t%0b blocks %0d/%0d hold %0b",
          seen.state,
          seen.fe,
          seen.ring,
          seen.track,
          seen.sleep,
          seen.propagate,
          seen.off_block,
          seen.wake_block,
          seen.irq,
          ring_write_hold,
          view_hist[0].state,
          view_hist[0].fe,
          view_hist[0].ring,
          view_hist[0].track,
          view_hist[0].off_block,
          view_hist[0].wake_block,
          view_hist[0].hold
          ));

    // FE_CFG changes reach fe_enable_o without the decision latency, so the enable has its own
    // window; the assertions in msl_pwr tie it to the state
    match = 1'b0;
    for (int k = 0; k < History; k++) begin
      if (view_hist[k].fe == fe_enable || fe_on_hist[k] == fe_enable) match = 1'b1;
    end
    check(match, $sformatf("fe_enable_o %0b, reference %0b", fe_enable, view_hist[0].fe));

    match = 1'b0;
    for (int k = 0; k < History; k++) if (view_hist[k].irq == wake_irq) match = 1'b1;
    check(match, $sformatf("wake_irq %0b, reference %0b", wake_irq, view_hist[0].irq));

    match = 1'b0;
    for (int k = 0; k < History; k++) if (acq_hist[k] == mem_sleep.acq) match = 1'b1;
    check(match, $sformatf("acquisition sleep %0b, reference %0b", mem_sleep.acq, acq_hist[0]));

    // The grant follows the groups as they are seen at the ports: the tracking group, and outside
    // ON the acquisition group, must have been awake for MemWakeCycles
    check(
        mem_awake == (!mem_sleep.track && (track_awake_seen >= MemWakeCycles) &&
                        ((u_dut.state == PwrOn) ||
                         (!mem_sleep.acq && (acq_awake_seen >= MemWakeCycles)))),
        $sformatf(
        "mem_awake %0b, tracking awake %0d cycles, acquisition %0d, state %0d",
        mem_awake,
        track_awake_seen,
        acq_awake_seen,
        u_dut.state
        ));

    // Each settled level follows its own group's sleep bit
    check(mem_settled.ring == (!mem_sleep.ring && (ring_awake_seen >= MemWakeCycles)), $sformatf(
          "ring settled %0b after %0d awake cycles", mem_settled.ring, ring_awake_seen));
    check(mem_settled.track == (!mem_sleep.track && (track_awake_seen >= MemWakeCycles)), $sformatf(
          "tracking settled %0b after %0d awake cycles", mem_settled.track, track_awake_seen));
    check(mem_settled.acq == (!mem_sleep.acq && (acq_awake_seen >= MemWakeCycles)), $sformatf(
          "acquisition settled %0b after %0d awake cycles", mem_settled.acq, acq_awake_seen));

    track_awake_seen = mem_sleep.track ? 0 : track_awake_seen + 1;
    acq_awake_seen   = mem_sleep.acq ? 0 : acq_awake_seen + 1;
    ring_awake_seen  = mem_sleep.ring ? 0 : ring_awake_seen + 1;

    // on_o may also drop while a decision is in the pipeline
    if (pwr_on) begin
      check(on_hist[0], "on_o high outside ON");
    end else begin
      match = 1'b0;
      for (int k = 0; k < History; k++) if (!on_hist[k]) match = 1'b1;
      check(match || (cycle - r_decided_at <= DecisionLag + 1), "on_o low in ON");
    end

    // Clock enables
    check(clk_en == (clk_req | {(NumPwrCounts - 1) {r_force}}), "clock enables");

    // Register response
    if (rsp_due) begin
      bit ok;
      ok = rsp_valid && (rsp.error == rsp_error);
      if (rsp_lagged) begin
        bit any;
        any = 1'b0;
        for (int k = 0; k < History; k++) if (rsp.rdata == rsp_choices[k]) any = 1'b1;
        ok = ok && any;
      end else if (rsp_ranged) begin
        ok = ok && (rsp.rdata >= rsp_rdata) && (rsp.rdata <= rsp_max);
      end else begin
        ok = ok && (rsp.rdata == rsp_rdata);
      end
      check(ok, $sformatf(
            "register response at %h valid %0b error %0b rdata %h, expected error %0b rdata %h",
            rsp_addr,
            rsp_valid,
            rsp.error,
            rsp.rdata,
            rsp_error,
            rsp_rdata
            ));
    end else begin
      check(!rsp_valid, "response without request");
    end
  endtask

  // Latch positions around the next guarded window
  task automatic plan_latch();
    longint start;
    longint stop;
    longint span;
    int     pick;
    start        = r_cand * 1024 - r_guard;
    stop         = (r_cand + r_off + r_wake) * 1024 + r_guard;
    span         = stop - start;
    pick         = int'(rnd(12));
    meas_enable  = pick != 0;
    sample_after = 0;
    case (pick)
      1:           sample_s = start;
      2:           sample_s = start + longint'(rnd(32'(span)));
      3:           sample_s = stop - 1;
      4:           sample_s = stop;
      5:           sample_s = start + longint'(rnd(3000));
      6:           sample_s = stop - 1 - longint'(rnd(3000));
      7, 8, 9, 10: sample_s = start - 1 - longint'(rnd(100000));
      default:     sample_s = start + longint'(rnd(1 << 30)) * 1024;
    endcase
    case (pick)
      7:       sample_after = start + longint'(rnd(3000));
      8:       sample_after = start + longint'(rnd(32'(span)));
      9:       sample_after = stop - 1 - longint'(rnd(3000));
      10:      sample_after = stop + longint'(rnd(3));
      default: sample_after = sample_s + 1 + longint'(rnd(200000));
    endcase
    if (sample_s < 0) sample_s = 0;
    if (sample_after < sample_s) sample_after = sample_s;
  endtask

  // Register traffic
  task automatic drive_request();
    int          pick;
    logic [31:0] wdata;
    logic [ 7:0] offset;
    req_valid = 1'b0;
    if (rsp_due || req_valid_last) return;
    if (directed_reads.size() != 0) begin
      req.write = 1'b0;
      req.addr  = {8'h05, directed_reads.pop_front()};
      req_valid = 1'b1;
      return;
    end
    if (presetting || rnd(12) != 0) return;
    pick      = int'(rnd(100));
    req.addr  = 16'h0500;
    req.wdata = tb_rng_word();
    req.write = 1'b0;
    if (pick < 45) begin
      offset        = 8'(rnd(64) * 4);
      req.addr      = {8'h05, offset};
      req.addr[1:0] = 2'(rnd(4));
    end else if (pick < 60) begin
      offset   = counter_offset(rnd(NumPwrCounts)) + 8'(4 * rnd(2));
      req.addr = {8'h05, offset};
    end else if (pick < 68) begin
      wdata    = '0;
      wdata[0] = rnd(20) != 0;
      wdata[1] = rnd(4) == 0;
      wdata[2] = rnd(10) == 0;
      if (rnd(6) == 0) wdata = wdata | (tb_rng_word() & 32'hFFFF_FFF8);
      req.write = 1'b1;
      req.addr  = 16'h0500;
      req.wdata = wdata;
    end else if (pick < 80) begin
      req.write = 1'b1;
      case (rnd(
          4
      ))
        0: begin
          req.addr  = 16'h0504;
          req.wdata = 2 + rnd(12);
        end
        1: begin
          req.addr  = 16'h0508;
          req.wdata = 1 + rnd(40);
        end
        2: begin
          req.addr  = 16'h0510;
          req.wdata = 1 + rnd(6);
        end
        default: begin
          req.addr  = 16'h0514;
          req.wdata = (rnd(4) == 0) ? 32'd65536 : 2048 + rnd((rnd(3) == 0) ? 120000 : 20000);
        end
      endcase
      if (rnd(8) == 0) req.wdata = req.wdata | (tb_rng_word() & 32'hFFE0_0000);
    end else begin
      req.write = 1'b1;
      offset    = 8'(rnd(64) * 4);
      req.addr  = {8'h05, offset};
    end
    req_valid = 1'b1;
  endtask

  bit req_valid_last;

  // Writer, latch, acquisition, rate switch and clock requests
  task automatic drive_stimulus();
    // Writer: one block every few cycles, now and then a skip
    block_timer++;
    if (block_timer >= block_length) begin
      block_timer  = 0;
      block_length = MinBlockCycles + int'(rnd(24));
      writer_block += (rnd(30) == 0) ? longint'(2 + rnd(3)) : 1;
      if ((writer_block == r_cand - 1) || (rnd(40) == 0)) plan_latch();
    end else if ((block_timer <= DecisionLag + 1) && (rnd(3) == 0)) begin
      // Values that change right after the candidate is reached must not matter
      sample_s += longint'(rnd(5000));
      sample_after += longint'(rnd(5000));
      cov_sample_changed++;
    end
    write_block  = block_t'(writer_block);
    latch_sample = sample_index_t'(sample_s);
    latch_after  = sample_index_t'(sample_after);

    // Acquisition searches and rate switches
    if (acq_timer > 0) acq_timer--;
    else if (rnd(4000) == 0) acq_timer = 50 + int'(rnd(1500));
    acq_busy   = acq_timer > 0;
    acq_access = rnd(150) == 0;
    if (rs_timer > 0) rs_timer--;
    else if (rnd(9000) == 0) rs_timer = 50 + int'(rnd(800));
    rs_armed = rs_timer > 0;

    if (rnd(20000) == 0) fe_enable_cfg = !fe_enable_cfg;
    clk_req = (NumPwrCounts - 1)'(tb_rng_word());
  endtask

  // Scheduler stand-in answering on the DUT's own sleep and propagate outputs
  task automatic drive_scheduler();
    if (mode_timer > 0) begin
      mode_timer--;
    end else begin
      mode_timer    = 5000 + int'(rnd(20000));
      channels_idle = rnd(3) == 0;
    end
    if (channels_idle) begin
      sched_asleep      = 1'b1;
      channels_sleeping = 1'b0;
    end else if (!sched.sleep) begin
      sched_asleep      = 1'b0;
      channels_sleeping = 1'b0;
      asleep_delay      = int'(rnd(60));
      prop_delay        = int'(rnd(80));
      // Now and then a channel held inside the last interval waits for propagation in ON
      if (late_hold == 0 && rnd(4000) == 0) begin
        late_hold = 1 + int'(rnd(40));
        cov_late_hold++;
      end
    end else begin
      if (!sched_asleep) begin
        if (asleep_delay == 0) begin
          sched_asleep      = 1'b1;
          channels_sleeping = 1'b1;
        end else begin
          asleep_delay--;
        end
      end else if (!sched.propagate && rnd(400) == 0) begin
        // A command waits for a context, which the scheduler reports as not asleep
        sched_asleep = 1'b0;
        asleep_delay = int'(rnd(6));
      end
      if (sched.propagate && channels_sleeping) begin
        if (prop_delay == 0) channels_sleeping = 1'b0;
        else prop_delay--;
      end
    end
    sched_prop_done = !channels_sleeping && (late_hold == 0);
    if (late_hold > 0) late_hold--;

    // A start before Boff taken while the sequencer sleeps
    sched_ring_wake = sched.sleep && (rnd(3000) == 0);
  endtask

  // Host wake requests, held until granted
  task automatic drive_host_wake();
    if (mem_wake_req) begin
      if (wake_granted) begin
        if (wake_linger == 0) mem_wake_req = 1'b0;
        else wake_linger--;
      end else begin
        wake_wait++;
        check(wake_wait <= WakeGrantLimit, "host wake not granted");
        if (mem_awake) begin
          wake_granted = 1'b1;
          wake_linger  = int'(rnd(3));
        end
        if (wake_wait > WakeGrantLimit) mem_wake_req = 1'b0;
      end
    end else if (rnd((r_state == PwrOff) ? 150 : 600) == 0) begin
      mem_wake_req = 1'b1;
      wake_wait    = 0;
      wake_granted = 1'b0;
    end
  endtask

  // Counter carry: preset a low half close to its wrap
  task automatic preset_counter(int u);
    logic [31:0] value;
    // All ones would also raise the carry while forced
    value      = 32'hFFFF_FFFE - 32'(rnd(40));
    presetting = 1'b1;
    @(negedge clk);
    case (u)
      0: begin
        force u_dut.u_regs.cycle_upper_q = value[31:4];
        force u_dut.u_regs.cycle_prescale_q = value[3:0];
      end
      1:       force u_dut.u_regs.count_lo_q[1] = value;
      2:       force u_dut.u_regs.count_lo_q[2] = value;
      3:       force u_dut.u_regs.count_lo_q[3] = value;
      4:       force u_dut.u_regs.count_lo_q[4] = value;
      5:       force u_dut.u_regs.count_lo_q[5] = value;
      6:       force u_dut.u_regs.count_lo_q[6] = value;
      7:       force u_dut.u_regs.count_lo_q[7] = value;
      8:       force u_dut.u_regs.count_lo_q[8] = value;
      9:       force u_dut.u_regs.count_lo_q[9] = value;
      default: force u_dut.u_regs.count_lo_q[10] = value;
    endcase
    preset_index = u;
    preset_value = value;
    @(negedge clk);
    case (u)
      0: begin
        release u_dut.u_regs.cycle_upper_q;
        release u_dut.u_regs.cycle_prescale_q;
      end
      1:       release u_dut.u_regs.count_lo_q[1];
      2:       release u_dut.u_regs.count_lo_q[2];
      3:       release u_dut.u_regs.count_lo_q[3];
      4:       release u_dut.u_regs.count_lo_q[4];
      5:       release u_dut.u_regs.count_lo_q[5];
      6:       release u_dut.u_regs.count_lo_q[6];
      7:       release u_dut.u_regs.count_lo_q[7];
      8:       release u_dut.u_regs.count_lo_q[8];
      9:       release u_dut.u_regs.count_lo_q[9];
      default: release u_dut.u_regs.count_lo_q[10];
    endcase
    // Read the pair once the low half has wrapped
    repeat (60) @(negedge clk);
    directed_reads.push_back(counter_offset(u));
    directed_reads.push_back(counter_offset(u) + 8'd4);
    wait (directed_reads.size() == 0);
    repeat (4) @(negedge clk);
    presetting = 1'b0;
    cov_carry++;
  endtask

  logic [ 7:0] directed_reads    [$];

  bit          presetting = 1'b0;

  int          preset_index = -1;
  logic [31:0] preset_value;

  // Reference at the rising edge
  always @(posedge clk) begin
    if (!rst_n) begin
      ref_reset();
      for (int k = 0; k < History; k++) begin
        view_hist[k]  = '{state: PwrOn, default: '0};
        acq_hist[k]   = 1'b0;
        on_hist[k]    = 1'b1;
        fe_on_hist[k] = 1'b0;
      end
    end else begin
      ref_step();
      if (preset_index >= 0) begin
        // The forced low half holds through this edge
        r_count[preset_index] = {r_count[preset_index][63:32], preset_value};
        if (stats_clear_edge()) r_count[preset_index] = {32'b0, preset_value};
        preset_index = -1;
      end
    end
    cycle++;
  end

  function automatic bit stats_clear_edge();
    return req_valid && req.write && (req.addr[7:0] == 8'h00) && req.wdata[2];
  endfunction

  // Resets, each aimed at a state of the sequencer
  int     reset_target;
  int     reset_wait;
  int     reset_hold;
  longint next_reset;

  task automatic drive_reset();
    if (reset_hold > 0) begin
      reset_hold--;
      rst_n = reset_hold == 0;
      return;
    end
    if (cycle < next_reset || presetting) return;
    if ((reset_target < 4 && int'(r_state) == reset_target && rnd(
            8
        ) == 0) || (reset_target == 4 && (cycle - r_decided_at) <= DecisionLag) ||
            (cycle > next_reset + 40000)) begin
      if (reset_target < 4) cov_reset[int'(r_state)]++;
      else cov_reset_deciding++;
      rst_n            = 1'b0;
      track_awake_seen = MemWakeCycles;
      acq_awake_seen   = MemWakeCycles;
      ring_awake_seen  = MemWakeCycles;
      reset_hold       = 1 + int'(rnd(4));
      reset_target     = int'(rnd(5));
      next_reset       = cycle + 8000 + longint'(rnd(30000));
    end
  endtask

  // Stimulus and checks at the falling edge
  int unsigned seed;
  int          cycles;
  longint      trace_from = -1;
  longint      trace_to = -1;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 1500000;
    tb_rng_seed(seed);
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));

    case (seed % 4)
      0:       writer_block = longint'(tb_rng_word()) << 8;
      1:       writer_block = 1000;
      2:       writer_block = 64'h1_0000_0000 - 3000;
      default: writer_block = (longint'(rnd(1024)) << 32) - 500;
    endcase
    block_timer       = 0;
    block_length      = MinBlockCycles;
    sample_s          = writer_block * 1024 + 500000;
    sample_after      = sample_s + 100000;
    meas_enable       = 1'b0;
    acq_timer         = 0;
    rs_timer          = 0;
    channels_idle     = 1'b0;
    mode_timer        = 0;
    channels_sleeping = 1'b0;
    sched_asleep      = 1'b0;
    sched_prop_done   = 1'b1;
    sched_ring_wake   = 1'b0;
    late_hold         = 0;
    mem_wake_req      = 1'b0;
    fe_enable_cfg     = 1'b1;
    req_valid         = 1'b0;
    req_valid_last    = 1'b0;
    req               = '0;
    clk_req           = '0;
    acq_busy          = 1'b0;
    acq_access        = 1'b0;
    rs_armed          = 1'b0;
    write_block       = block_t'(writer_block);
    latch_sample      = sample_index_t'(sample_s);
    latch_after       = sample_index_t'(sample_after);
    cycle             = 0;
    reset_target      = int'(rnd(5));
    reset_hold        = 0;
    next_reset        = 20000;

    track_awake_seen  = MemWakeCycles;
    ring_awake_seen   = MemWakeCycles;
    acq_awake_seen    = MemWakeCycles;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    fork
      begin
        for (int n = 0; n < cycles; n++) begin
          @(negedge clk);
          if (cycle >= trace_from && cycle <= trace_to) begin
            $display(
                "trace %0d w %0d cand %0d/%0d state %0d/%0d valid %b duty %0b/%0b busy %0b rs %0b req %0b rst %0b wake %0b awake %0b sleep %b/%b acc %0b",
                cycle, write_block, block_t'(r_cand), u_dut.u_seq.candidate_q, u_dut.state, r_state,
                u_dut.u_seq.stage_valid_q, u_dut.cfg.duty_enable, r_duty, acq_busy, rs_armed,
                req_valid, rst_n, mem_wake_req, mem_awake, mem_sleep, r_sleep, acq_access);
          end
          if (rst_n) check_outputs();
          drive_reset();
          req_valid_last = req_valid;
          if (rst_n) begin
            drive_request();
          end else begin
            req_valid = 1'b0;
          end
          drive_stimulus();
          drive_scheduler();
          if (rst_n) drive_host_wake();
          else mem_wake_req = 1'b0;
        end
      end
      begin
        for (int u = 0; u < 6; u++) begin
          repeat (100000 + rnd(100000)) @(negedge clk);
          wait (rst_n);
          preset_counter(int'(rnd(NumPwrCounts)));
        end
      end
    join_any

    // Coverage that every run must reach
    $display("seed %0d: uncut %0d cut %0d none %0d postponed %0d skipped-reach %0d", seed,
             cov_uncut, cov_cut, cov_none, cov_postpone, cov_skip_reach);
    $display(
        "seed %0d: latch-after %0d clear-mid %0d host-wake-off %0d ring-wake-off %0d held-in-on %0d slverr %0d stats-clear %0d carry %0d",
        seed, cov_latch_after, cov_clear_mid, cov_host_wake_off, cov_ring_wake_off, cov_late_hold,
        cov_slverr, cov_stats_clear, cov_carry);
    $display("seed %0d: latch at window start %0d middle %0d end %0d, rate-switch postponed %0d",
             seed, cov_window[0], cov_window[1], cov_window[2], cov_postpone_rs);
    check(cov_window[0] > 0 && cov_window[1] > 0 && cov_window[2] > 0 && cov_postpone_rs > 0,
          "window and rate-switch coverage");
    $display("seed %0d: resets on %0d sleep %0d off %0d wake %0d deciding %0d", seed, cov_reset[0],
             cov_reset[1], cov_reset[2], cov_reset[3], cov_reset_deciding);
    check(cov_uncut > 0 && cov_cut > 0 && cov_none > 0 && cov_postpone > 0, "decision coverage");
    check(cov_skip_reach > 0 && cov_latch_after > 0 && cov_clear_mid > 0,
          "decision corner coverage");
    check(cov_host_wake_off > 0 && cov_ring_wake_off > 0 && cov_late_hold > 0,
          "host wake and held channel coverage");
    check(cov_slverr > 0 && cov_stats_clear > 0 && cov_carry > 0, "host and register coverage");
    check((cov_reset[0] + cov_reset[1] + cov_reset[2] + cov_reset[3] + cov_reset_deciding) >= 3,
          "reset coverage");

    if (failed == 0) $display("PASS seed %0d", seed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
