// Unit testbench for msl_rate_switch against a reference written from the rate-switch rules
`timescale 1ns / 1ps

module tb_msl_rate_switch;
  import msl_pkg::*;
  import msl_rs_pkg::*;

  localparam logic [15:0] Base = 16'h00C0;
  localparam int unsigned BlockCycles = 24;
  localparam int unsigned RandomSwitches = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT connections
  logic                 reg_req_valid;
  unit_reg_req_t        reg_req;
  logic                 reg_rsp_valid;
  unit_reg_rsp_t        reg_rsp;
  block_t               write_block;
  block_t               stream_start;
  logic                 clearing;
  logic                 stream_break;
  logic                 pwr_on;
  logic                 acq_busy;
  logic                 fe_arm;
  rs_target_t           fe_target;
  rs_event_e            fe_event;
  rs_sched_t            sched;
  logic                 sched_done;
  logic                 commit;
  logic          [31:0] rate_k;
  logic          [31:0] period_int;
  logic          [15:0] period_frac;
  logic                 armed;
  logic                 irq;
  rs_host_t             host;

  assign commit      = host.commit;
  assign rate_k      = host.rate_k;
  assign period_int  = host.period_int;
  assign period_frac = host.period_frac;
  assign armed       = host.armed;
  assign irq         = host.irq;
  rs_meas_t   meas;

  rs_fe_arm_t fe_arm_bus;

  assign fe_arm    = fe_arm_bus.arm;
  assign fe_target = fe_arm_bus.target;

  msl_rate_switch u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .test_mode_i         (1'b0),
      .clk_force_i         (1'b0),
      .reg_req_valid_i     (reg_req_valid),
      .reg_req_i           (reg_req),
      .reg_rsp_valid_o     (reg_rsp_valid),
      .reg_rsp_o           (reg_rsp),
      .write_block_i       (write_block),
      .stream_start_block_i(stream_start),
      .clearing_i          (clearing),
      .stream_break_i      (stream_break),
      .pwr_on_i            (pwr_on),
      .acq_busy_i          (acq_busy),
      .fe_arm_o            (fe_arm_bus),
      .fe_event_i          (fe_event),
      .sched_o             (sched),
      .sched_done_i        (sched_done),
      .host_o              (host),
      .meas_o              (meas)
  );

  int unsigned passed;
  int unsigned failed;
  int unsigned seed;
  bit          ref_strobed;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // Reference dead interval: X = M x RS_CORE_RATIO, Y = RS_RATIO x 2^8, D = (X - Y) >> 24 when
  // X > Y, else 0
  function automatic logic [31:0] dead_ref(logic [31:0] cycles, logic [31:0] core_ratio,
                                           logic [31:0] ratio);
    longint unsigned x;
    longint unsigned y;
    longint unsigned d;
    x = longint'(cycles) * longint'(core_ratio);
    y = longint'(ratio) << 8;
    if (x <= y) return '0;
    d = (x - y) >> 24;
    return (d > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : d[31:0];
  endfunction

  // Register access: one request strobe, one response within 15 cycles
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit error);
    int unsigned waited;
    bit          strobed;
    @(negedge clk);
    reg_req_valid = 1'b1;
    reg_req       = '{write: write, addr: addr, wdata: wdata};
    strobed       = ref_strobed;
    @(negedge clk);
    reg_req_valid = 1'b0;
    waited        = 0;
    while (!reg_rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 15) begin
        check(1'b0, $sformatf("no response to %h", addr));
        break;
      end
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    if (!write && addr[7:2] == Base[7:2]) begin
      check(rdata[CtrlStrobed] == strobed, $sformatf(
            "STROBED %0d, expected %0d", rdata[CtrlStrobed], strobed));
    end
    check(!write || rdata == '0, $sformatf("write of %h returned data", addr));
    check(!error || rdata == '0, $sformatf("error response of %h with data", addr));
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit          error;
    access (1'b1, addr, wdata, rdata, error);
    check(!error, $sformatf("write %h answered SLVERR", addr));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected, string what);
    logic [31:0] rdata;
    bit          error;
    access (1'b0, addr, '0, rdata, error);
    check(!error && rdata == expected, $sformatf(
          "%s: read %h gave %h error %0d, expected %h", what, addr, rdata, error, expected));
  endtask

  // Writer model: the block advances every BlockCycles cycles while the stream runs
  int unsigned block_phase;
  bit          writer_run;

  always @(negedge clk) begin
    if (writer_run && !clearing) begin
      block_phase++;
      if (block_phase == BlockCycles) begin
        block_phase = 0;
        write_block = write_block + 1'b1;
      end
    end
  end

  // Front-end model: once armed it reports the last old sample after a delay, and the first new
  // sample plan_cycles core cycles later
  int unsigned plan_cycles;
  int unsigned plan_delay;
  bit          fe_saw_arm;
  bit          fe_returning;
  rs_target_t  fe_seen_target;
  block_t      fe_seen_start;
  longint      fe_last_cycle;
  longint      cycle;

  always @(posedge clk) cycle++;

  initial begin
    fe_event     = RsEventNone;
    fe_saw_arm   = 1'b0;
    fe_returning = 1'b0;
    forever begin
      @(negedge clk);
      if (fe_arm && fe_event == RsEventNone && !fe_saw_arm) begin
        fe_saw_arm     = 1'b1;
        fe_seen_target = fe_target;
        fe_seen_start  = stream_start;
        repeat (plan_delay) begin
          @(negedge clk);
          if (!fe_arm) break;
        end
        if (fe_arm) begin
          fe_event = RsEventLast;
          repeat (plan_cycles) begin
            @(negedge clk);
            if (!fe_arm) break;
          end
          if (fe_arm) fe_event = RsEventFirst;
        end
        while (fe_arm) @(negedge clk);
        repeat (3) @(negedge clk);
        // Both bits fall together, and the synchronizer may resolve one of them a cycle late
        if (fe_event == RsEventFirst) begin
          fe_returning = 1'b1;
          fe_event     = RsEventLast;
          @(negedge clk);
        end
        fe_event     = RsEventNone;
        fe_returning = 1'b0;
      end
    end
  end

  // Reference of the arming rule: after an ARM write taken while not armed, B is the writer's
  // block plus 4 in the first cycle with the sequencer on and no acquisition search. STROBED
  // follows the port's last-old event of an armed switch, is kept by a cancel and cleared by the
  // commit and the next ARM.
  bit     ref_armed;
  bit     ref_waiting;
  block_t ref_block;

  always @(posedge clk) begin
    if (rst_n && ref_armed && fe_event == RsEventLast && !fe_returning) ref_strobed = 1'b1;
    if (!rst_n) begin
      ref_armed   = 1'b0;
      ref_waiting = 1'b0;
      ref_strobed = 1'b0;
    end else if (stream_break && ref_armed) begin
      ref_armed   = 1'b0;
      ref_waiting = 1'b0;
    end else if (commit) begin
      ref_armed   = 1'b0;
      ref_strobed = 1'b0;
    end else if (ref_waiting && pwr_on && !acq_busy) begin
      ref_block   = write_block + block_t'(SwitchLead);
      ref_waiting = 1'b0;
    end else if (reg_req_valid && reg_req.write && reg_req.addr[7:2] == 6'(Base[7:2])
                 && reg_req.wdata[0] && !ref_armed) begin
      ref_armed   = 1'b1;
      ref_waiting = 1'b1;
      ref_strobed = 1'b0;
    end
  end

  // Commit, interrupt and scheduler outputs are watched every cycle
  int unsigned commits;
  int unsigned irqs;
  bit          go_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (commit) commits++;
      if (irq) irqs++;
      check(irq == commit, "interrupt pulse differs from commit");
      check(!commit || sched.go, "commit outside go");
      check(!sched.go || sched.armed, "go without armed");
      check(meas.go == sched.go && meas.block == sched.block, "latch view differs");
    end
  end

  // One switch
  typedef struct {
    logic [31:0] rate_k;
    logic [31:0] ratio;
    logic [31:0] period_int;
    logic [15:0] period_frac;
    logic [31:0] core_ratio;
    logic [31:0] inc_scale;
  } constants_t;

  function automatic constants_t random_constants();
    constants_t k;
    k.rate_k      = $urandom();
    k.ratio       = $urandom_range(32'h0400_0000, 32'h0040_0000);
    k.period_int  = $urandom();
    k.period_frac = 16'($urandom());
    k.core_ratio  = $urandom_range(32'h4000_0000, 32'h0100_0000);
    k.inc_scale   = $urandom();
    return k;
  endfunction

  task automatic load_constants(constants_t k);
    write_ok(Base + 16'h04, k.rate_k);
    write_ok(Base + 16'h08, k.ratio);
    write_ok(Base + 16'h0C, k.period_int);
    write_ok(Base + 16'h10, {16'hFFFF, k.period_frac});
    write_ok(Base + 16'h14, k.core_ratio);
    write_ok(Base + 16'h20, k.inc_scale);
    read_expect(Base + 16'h10, {16'h0000, k.period_frac}, "RS_PERIOD_FRAC keeps 16 bits");
  endtask

  // Arms, holds the sequencer off for a while, checks B, the crossing, M, D and the commit
  task automatic run_switch(constants_t k, int unsigned cycles, int unsigned hold, bit clear_first,
                            int unsigned done_delay);
    logic        [31:0] rdata;
    bit                 error;
    block_t             expected_block;
    logic        [31:0] expected_dead;
    int unsigned        commits_before;

    load_constants(k);
    plan_cycles = cycles;
    plan_delay  = $urandom_range(40, 2);
    fe_saw_arm  = 1'b0;
    sched_done  = 1'b0;
    @(negedge clk);
    pwr_on   = 1'b0;
    acq_busy = $urandom_range(1, 0);
    if (clear_first) clearing = 1'b1;
    write_ok(Base, 32'h1);
    read_expect(Base, 32'h2, "ARMED after ARM");

    // A second ARM is refused and changes nothing, including W1C bits in the same write
    access (1'b1, Base, 32'hD, rdata, error);
    check(error, "ARM while ARMED not refused");
    read_expect(Base, 32'h2, "ARMED after refused ARM");

    // Waiting for the sequencer and acquisition
    repeat (hold) @(negedge clk);
    check(sched.armed && armed && !fe_arm, "port armed before the sequencer is on");
    if ($urandom_range(1, 0)) begin
      pwr_on = 1'b1;
      repeat (5) @(negedge clk);
      check(clear_first || (acq_busy ? !fe_arm : fe_arm), "acquisition busy ignored");
    end
    pwr_on   = 1'b1;
    acq_busy = 1'b0;
    @(negedge clk);
    check(!ref_waiting, "reference still waiting");
    expected_block = ref_block;
    check(sched.armed && sched.block == expected_block, $sformatf(
          "switch block %0d armed %0d, expected %0d", sched.block, sched.armed, expected_block));
    read_expect(Base + 16'h18, expected_block, "RS_BLOCK");

    // During a clear the port is not armed; the stream restarts at a later block
    if (clear_first) begin
      repeat (10) @(negedge clk);
      check(!fe_arm, "port armed during a clear");
      stream_start = write_block + block_t'($urandom_range(2, 1));
      write_block  = stream_start;
      clearing     = 1'b0;
      @(negedge clk);
      check(!fe_arm, "port armed in the first cycle after a clear");
    end

    wait (fe_saw_arm);
    check(fe_seen_target == rs_target_t'(expected_block - fe_seen_start), $sformatf(
          "target %0d, expected %0d", fe_seen_target, rs_target_t'(expected_block - fe_seen_start)
          ));

    // Dead interval
    expected_dead = dead_ref(cycles, k.core_ratio, k.ratio);
    wait (sched.go);
    @(negedge clk);
    check(sched.scale.inc_scale == k.inc_scale && sched.scale.dead == expected_dead, $sformatf(
          "scale %h dead %0d for M %0d, expected %h %0d",
          sched.scale.inc_scale,
          sched.scale.dead,
          cycles,
          k.inc_scale,
          expected_dead
          ));
    check(
        meas.ratio == k.ratio && meas.dead == expected_dead && meas.period_int == k.period_int
            && meas.period_frac == k.period_frac,
        "latch constants");
    read_expect(Base + 16'h1C, expected_dead, "RS_DEAD");
    read_expect(Base + 16'h24, cycles, "RS_CYCLES");
    read_expect(Base, 32'h12, "ARMED and STROBED during go");

    // Constants written during the switch do not reach it
    write_ok(Base + 16'h20, ~k.inc_scale);
    write_ok(Base + 16'h04, ~k.rate_k);
    check(sched.scale.inc_scale == k.inc_scale, "scale moved during go");

    // Completion
    repeat (done_delay) @(negedge clk);
    check(sched.go && !commit, "completion before the scheduler is done");
    commits_before = commits;
    sched_done     = 1'b1;
    #0.5;
    check(
        commit && rate_k == k.rate_k && period_int == k.period_int && period_frac == k.period_frac,
        "commit values");
    @(negedge clk);
    sched_done = 1'b0;
    check(commits == commits_before + 1, "one commit");
    check(!sched.go && !sched.armed && !armed, "still armed after commit");
    read_expect(Base, 32'h4, "DONE after commit");
    write_ok(Base, 32'h4);
    read_expect(Base, 32'h0, "DONE cleared");
    repeat (6) @(negedge clk);
    check(!fe_arm, "port still armed after commit");
    wait (fe_event == RsEventNone);
    read_expect(Base, 32'h0, "STROBED set by the event's return");
  endtask

  // A stream break in one of the phases cancels
  task automatic run_cancel(int unsigned phase);
    constants_t  k;
    int unsigned commits_before;
    bit          strobed;
    k = random_constants();
    load_constants(k);
    plan_cycles    = 200;
    plan_delay     = 20;
    fe_saw_arm     = 1'b0;
    sched_done     = 1'b0;
    commits_before = commits;
    pwr_on         = (phase != 0);
    acq_busy       = 1'b0;
    write_ok(Base, 32'h1);
    unique case (phase)
      0: repeat (8) @(negedge clk);
      1: wait (fe_arm);
      2: wait (fe_event == RsEventLast);
      default: begin
        wait (sched.go);
        sched_done = 1'b0;
      end
    endcase
    @(negedge clk);
    stream_break = 1'b1;
    @(negedge clk);
    stream_break = 1'b0;
    pwr_on       = 1'b1;
    check(!armed && !sched.armed && !sched.go, $sformatf("armed after a break in phase %0d", phase
          ));
    strobed = phase >= 2;
    read_expect(Base, {strobed, 4'h8}, $sformatf("CANCELLED after a break in phase %0d", phase));
    repeat (300) @(negedge clk);
    check(commits == commits_before && !fe_arm, "cancelled switch went on");
    write_ok(Base, 32'h8);
    read_expect(Base, {strobed, 4'h0}, "CANCELLED cleared");
    wait (fe_event == RsEventNone);

    // The next ARM clears STROBED, and a break before the strobe leaves it clear
    write_ok(Base, 32'h1);
    read_expect(Base, 32'h2, "ARMED after a cancelled switch");
    stream_break = 1'b1;
    @(negedge clk);
    stream_break = 1'b0;
    read_expect(Base, 32'h8, "CANCELLED before the strobe");
    write_ok(Base, 32'h8);
    repeat (300) @(negedge clk);
    check(commits == commits_before && !fe_arm, "second cancelled switch went on");
    wait (fe_event == RsEventNone);
  endtask

  // Register map
  task automatic check_registers();
    logic [31:0] rdata;
    bit          error;
    for (int offset = 'hC0; offset < 'h100; offset += 4) begin
      bit is_reg;
      bit is_ro;
      is_reg = offset <= 'hE4;
      is_ro  = offset inside {'hD8, 'hDC, 'hE4};
      access (1'b0, 16'(offset) | 16'($urandom_range(3, 0)), '0, rdata, error);
      check(error == !is_reg, $sformatf("read of %h answered error %0d", offset, error));
      if (!is_reg) check(rdata == '0, "hole read data");
      if (offset != 'hC0) begin
        access (1'b1, 16'(offset), 32'h0, rdata, error);
        check(error == (!is_reg || is_ro), $sformatf("write of %h answered error %0d", offset, error
              ));
      end
    end
    read_expect(Base, 32'h0, "RS_CTRL reset");
    read_expect(Base + 16'h18, 32'h0, "RS_BLOCK reset");
    read_expect(Base + 16'h1C, 32'h0, "RS_DEAD reset");
    read_expect(Base + 16'h24, 32'h0, "RS_CYCLES reset");
  endtask

  initial begin
    constants_t k;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    reg_req_valid = 1'b0;
    reg_req       = '0;
    write_block   = block_t'($urandom());
    stream_start  = write_block - block_t'($urandom_range(1000, 0));
    clearing      = 1'b0;
    stream_break  = 1'b0;
    pwr_on        = 1'b1;
    acq_busy      = 1'b0;
    sched_done    = 1'b0;
    writer_run    = 1'b1;
    plan_cycles   = 10;
    plan_delay    = 4;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    check_registers();

    // 16 to 32 MHz at 450 MHz: nominal M is about 28 cycles, where X and Y meet
    k = '{
        rate_k: 32'd140_737_488,
        ratio: 32'h0200_0000,
        period_int: 32'd32_000_000,
        period_frac: 16'd0,
        core_ratio: 32'd305_419_897,
        inc_scale: 32'h0080_0000
    };
    for (int m = 24; m <= 34; m++) begin
      run_switch(k, m, $urandom_range(30, 1), 1'b0, $urandom_range(20, 0));
    end
    run_switch(k, 1, 3, 1'b0, 0);
    run_switch(k, 2278, 3, 1'b0, 5);

    // X equal to Y gives 0, one cycle more gives 2^28 >> 24
    k.ratio      = 32'h0100_0000;
    k.core_ratio = 32'h1000_0000;
    run_switch(k, 16, 5, 1'b0, 1);
    run_switch(k, 17, 5, 1'b1, 1);

    for (int i = 0; i < RandomSwitches; i++) begin
      run_switch(random_constants(), $urandom_range(3000, 1), $urandom_range(50, 0), $urandom_range(
                 3, 0) == 0, $urandom_range(50, 0));
    end

    for (int phase = 0; phase < 4; phase++) run_cancel(phase);

    // A switch after the cancels still completes
    run_switch(random_constants(), 40, 2, 1'b0, 2);

    check(commits == irqs, "commit and interrupt counts");
    $display("seed %0d: %0d commits", seed, commits);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS seed %0d", seed);
    $finish;
  end

  initial begin
    #4_000_000;
    $display("ERROR time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
