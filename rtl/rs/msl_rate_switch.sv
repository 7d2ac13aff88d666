// Sample-rate switch: registers, switch block, dead-interval timer and completion
//
// An ARM write latches the new constants, and once the sequencer is on and no search runs we
// take B four blocks past the writer and send it to the front-end port relative to the stream
// start. We count the core cycles M between the port's last old and first new sample and turn
// them into the dead interval D, and the scheduler rescales every channel while go is high.
// Its done signal commits the switch, and a stream break at any point cancels it. We run on our
// own gated clock, held open from the ARM until D is known so that B and M see every cycle, and
// opened otherwise by register accesses, the commit and the cancel.
`include "msl_assert.svh"

module msl_rate_switch
  import msl_pkg::*;
  import msl_rs_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          test_mode_i,
    input  logic          clk_force_i,
    output logic          clk_en_o,
    // unit register port
    input  logic          reg_req_valid_i,
    input  unit_reg_req_t reg_req_i,
    output logic          reg_rsp_valid_o,
    output unit_reg_rsp_t reg_rsp_o,
    // time base and stream
    input  block_t        write_block_i,
    input  block_t        stream_start_block_i,
    input  logic          clearing_i,
    input  logic          stream_break_i,
    input  logic          pwr_on_i,
    input  logic          acq_busy_i,
    // front-end port
    output rs_fe_arm_t    fe_arm_o,
    input  rs_event_e     fe_event_i,
    // scheduler
    output rs_sched_t     sched_o,
    input  logic          sched_done_i,
    // host
    output rs_host_t      host_o,
    // measurement latch
    output rs_meas_t      meas_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned ProductW = 64;

  typedef logic [WordW-1:0] word_t;

  rs_state_e state_q;
  logic      commit;
  logic      cancel;

  // Clock gate
  logic      gated_clk;
  logic      clk_req;
  logic      clk_en;

  assign clk_en   = clk_req || clk_force_i || !rst_ni;
  assign clk_en_o = clk_en;

  msl_clock_gate u_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en),
      .test_mode_i(test_mode_i),
      .clk_o      (gated_clk)
  );

  // Register decode
  logic [UnitOffsetW-1:0] offset;
  logic                   reg_write;
  logic                   reg_read;
  logic                   arm_write;
  logic                   arm_refused;
  logic                   arm_taken;
  logic                   clear_done;
  logic                   clear_cancelled;

  assign offset = {reg_req_i.addr[UnitOffsetW-1:2], 2'b00};
  assign reg_write = reg_req_valid_i && reg_req_i.write;
  assign reg_read = reg_req_valid_i && !reg_req_i.write;
  assign arm_write = reg_write && (offset == RegRsCtrl) && reg_req_i.wdata[CtrlArm];
  assign arm_refused = arm_write && (state_q != StIdle);
  assign arm_taken = arm_write && (state_q == StIdle);
  assign clear_done      = reg_write && (offset == RegRsCtrl) && !arm_refused
      && reg_req_i.wdata[CtrlDone];
  assign clear_cancelled = reg_write && (offset == RegRsCtrl) && !arm_refused
      && reg_req_i.wdata[CtrlCancelled];

  // Constants
  word_t                   rate_k_q;
  word_t                   ratio_q;
  word_t                   period_int_q;
  logic  [PeriodFracW-1:0] period_frac_q;
  word_t                   core_ratio_q;
  word_t                   inc_scale_q;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_k_q      <= '0;
      ratio_q       <= '0;
      period_int_q  <= '0;
      period_frac_q <= '0;
      core_ratio_q  <= '0;
      inc_scale_q   <= '0;
    end else if (reg_write) begin
      unique case (offset)
        RegRsRateK:      rate_k_q <= reg_req_i.wdata;
        RegRsRatio:      ratio_q <= reg_req_i.wdata;
        RegRsPeriodInt:  period_int_q <= reg_req_i.wdata;
        RegRsPeriodFrac: period_frac_q <= reg_req_i.wdata[PeriodFracW-1:0];
        RegRsCoreRatio:  core_ratio_q <= reg_req_i.wdata;
        RegRsIncScale:   inc_scale_q <= reg_req_i.wdata;
        default:         ;
      endcase
    end
  end

  // Working copies
  // The switch runs on copies taken at ARM, so that a register write during a switch cannot
  // change the scale the scheduler holds while go is high.
  word_t                   run_rate_k_q;
  word_t                   run_ratio_q;
  word_t                   run_period_int_q;
  logic  [PeriodFracW-1:0] run_period_frac_q;
  word_t                   run_core_ratio_q;
  word_t                   run_inc_scale_q;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      run_rate_k_q      <= '0;
      run_ratio_q       <= '0;
      run_period_int_q  <= '0;
      run_period_frac_q <= '0;
      run_core_ratio_q  <= '0;
      run_inc_scale_q   <= '0;
    end else if (arm_taken) begin
      run_rate_k_q      <= rate_k_q;
      run_ratio_q       <= ratio_q;
      run_period_int_q  <= period_int_q;
      run_period_frac_q <= period_frac_q;
      run_core_ratio_q  <= core_ratio_q;
      run_inc_scale_q   <= inc_scale_q;
    end
  end

  // Sequence
  logic       stream_running;
  logic       clearing_q;
  block_t     block_q;
  rs_target_t target_q;
  word_t      cycles_q;
  logic       dead_valid;
  word_t      dead;

  // The ring takes the stream's first block one cycle after the clear ends.
  assign stream_running = !clearing_i && !clearing_q;
  assign commit         = (state_q == StGo) && sched_done_i && clk_en;
  assign cancel         = (state_q != StIdle) && stream_break_i && !commit;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      clearing_q <= 1'b1;
      block_q    <= '0;
      target_q   <= '0;
      cycles_q   <= '0;
    end else begin
      clearing_q <= clearing_i;
      if (cancel) begin
        state_q <= StIdle;
      end else begin
        unique case (state_q)
          StIdle: begin
            if (arm_taken) begin
              state_q <= StWaitOn;
            end
          end
          StWaitOn: begin
            if (pwr_on_i && !acq_busy_i) begin
              block_q <= write_block_i + BlockW'(SwitchLead);
              state_q <= StWaitStream;
            end
          end
          StWaitStream: begin
            if (stream_running && (fe_event_i == RsEventNone)) begin
              target_q <= RsTargetW'(block_q - stream_start_block_i);
              state_q  <= StWaitLast;
            end
          end
          StWaitLast: begin
            if (fe_event_i == RsEventLast) begin
              cycles_q <= word_t'(1);
              state_q  <= StTiming;
            end
          end
          StTiming: begin
            if (fe_event_i == RsEventFirst) begin
              state_q <= StCompute;
            end else if (cycles_q != '1) begin
              cycles_q <= cycles_q + 1'b1;
            end
          end
          StCompute: begin
            if (dead_valid) begin
              state_q <= StGo;
            end
          end
          StGo: begin
            if (commit) begin
              state_q <= StIdle;
            end
          end
          default: state_q <= StIdle;
        endcase
      end
    end
  end

  // The port is armed one cycle after the target is set, so the target is stable whenever the
  // port sees the level.
  logic fe_arm_q;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_arm_q <= 1'b0;
    end else begin
      fe_arm_q <= (state_q inside {StWaitLast, StTiming, StCompute, StGo}) && !cancel && !commit;
    end
  end

  assign fe_arm_o.arm    = fe_arm_q;
  assign fe_arm_o.target = target_q;

  // Dead interval
  // X = M x RS_CORE_RATIO and Y = RS_RATIO x 2^8, both in 2^-32 sample. We subtract in two
  // 32-bit halves and saturate D at the width of RS_DEAD.
  logic                         product_valid;
  logic [         ProductW-1:0] product;
  logic                         low_valid_q;
  logic [              WordW:0] low_diff_q;
  logic [            WordW-1:0] high_x_q;
  logic                         high_valid_q;
  logic [              WordW:0] high_diff_q;
  logic [WordW-RsDeadShift-1:0] low_top_q;
  logic [            WordW-1:0] ratio_high;
  logic                         product_start;
  logic                         product_pending_q;

  // A cancel can leave a product in the multiplier, which then drains before the gate shuts.
  assign product_start = (state_q == StTiming) && (fe_event_i == RsEventFirst) && !cancel;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      product_pending_q <= 1'b0;
    end else if (product_start) begin
      product_pending_q <= 1'b1;
    end else if (product_valid) begin
      product_pending_q <= 1'b0;
    end
  end

  msl_mul32 u_dead_mul (
      .clk_i     (gated_clk),
      .rst_ni    (rst_ni),
      .valid_i   (product_start),
      .a_signed_i(1'b0),
      .a_i       (cycles_q),
      .b_i       (run_core_ratio_q),
      .valid_o   (product_valid),
      .product_o (product)
  );

  assign ratio_high = WordW'(run_ratio_q >> (WordW - RsRatioShift));

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q  <= 1'b0;
      high_valid_q <= 1'b0;
    end else begin
      low_valid_q  <= product_valid && (state_q == StCompute);
      high_valid_q <= low_valid_q && (state_q == StCompute);
    end
  end

  always_ff @(posedge gated_clk) begin
    if (product_valid) begin
      low_diff_q <= {1'b0, product[WordW-1:0]} - {1'b0, run_ratio_q[WordW-RsRatioShift-1:0],
                                                  RsRatioShift'(0)};
      high_x_q <= product[ProductW-1:WordW];
    end
    if (low_valid_q) begin
      high_diff_q <= {1'b0, high_x_q} - {1'b0, ratio_high} - (WordW + 1)'(low_diff_q[WordW]);
      low_top_q   <= low_diff_q[WordW-1:RsDeadShift];
    end
  end

  // A borrow out of the high half means X < Y, and a zero difference gives D = 0 as well.
  always_comb begin
    dead = {high_diff_q[RsDeadShift-1:0], low_top_q};
    if (high_diff_q[WordW]) begin
      dead = '0;
    end else if (high_diff_q[WordW-1:RsDeadShift] != '0) begin
      dead = '1;
    end
  end

  assign dead_valid = high_valid_q;

  // Results
  word_t  dead_q;
  word_t  cycles_shown_q;
  block_t block_shown_q;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q         <= '0;
      cycles_shown_q <= '0;
      block_shown_q  <= '0;
    end else begin
      if ((state_q == StWaitOn) && pwr_on_i && !acq_busy_i && !cancel) begin
        block_shown_q <= write_block_i + BlockW'(SwitchLead);
      end
      if ((state_q == StTiming) && (fe_event_i == RsEventFirst) && !cancel) begin
        cycles_shown_q <= cycles_q;
      end
      if ((state_q == StCompute) && dead_valid && !cancel) begin
        dead_q <= dead;
      end
    end
  end

  // Status bits
  // STROBED is taken only in StWaitLast. The port's return from RsEventFirst to RsEventNone
  // changes both bits, so the synchronizer may show RsEventLast for a cycle after a switch.
  logic done_q;
  logic cancelled_q;
  logic strobed_q;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= 1'b0;
      cancelled_q <= 1'b0;
      strobed_q   <= 1'b0;
    end else begin
      if (commit || arm_taken) begin
        strobed_q <= 1'b0;
      end else if ((state_q == StWaitLast) && (fe_event_i == RsEventLast)) begin
        strobed_q <= 1'b1;
      end
      if (commit) begin
        done_q <= 1'b1;
      end else if (clear_done) begin
        done_q <= 1'b0;
      end
      if (cancel) begin
        cancelled_q <= 1'b1;
      end else if (clear_cancelled) begin
        cancelled_q <= 1'b0;
      end
    end
  end

  // Register response
  logic          rsp_valid_q;
  unit_reg_rsp_t rsp_q;
  logic          read_hit;
  word_t         read_data;
  logic          write_hit;

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    unique case (offset)
      RegRsCtrl: begin
        read_data[CtrlArmed]     = state_q != StIdle;
        read_data[CtrlDone]      = done_q;
        read_data[CtrlCancelled] = cancelled_q;
        read_data[CtrlStrobed]   = strobed_q;
      end
      RegRsRateK:      read_data = rate_k_q;
      RegRsRatio:      read_data = ratio_q;
      RegRsPeriodInt:  read_data = period_int_q;
      RegRsPeriodFrac: read_data = WordW'(period_frac_q);
      RegRsCoreRatio:  read_data = core_ratio_q;
      RegRsBlock:      read_data = block_shown_q;
      RegRsDead:       read_data = dead_q;
      RegRsIncScale:   read_data = inc_scale_q;
      RegRsCycles:     read_data = cycles_shown_q;
      default:         read_hit = 1'b0;
    endcase
  end

  assign write_hit = (offset inside {RegRsCtrl, RegRsRateK, RegRsRatio, RegRsPeriodInt,
                                     RegRsPeriodFrac, RegRsCoreRatio, RegRsIncScale})
      && !arm_refused;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= reg_req_valid_i;
      if (reg_read) begin
        rsp_q <= '{error: !read_hit, rdata: read_hit ? read_data : '0};
      end else if (reg_write) begin
        rsp_q <= '{error: !write_hit, rdata: '0};
      end
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o = rsp_q;

  // Scheduler, host and latch
  assign sched_o = '{
          armed: state_q != StIdle,
          go: state_q == StGo,
          block: block_q,
          scale: '{inc_scale: run_inc_scale_q, dead: dead_q}
      };

  // Commit is taken straight from the scheduler's done, so the host loads FE_RATE_K and
  // MEAS_PERIOD at the same edge at which go falls.
  assign host_o.commit = commit;
  assign host_o.irq = commit;
  assign host_o.rate_k = run_rate_k_q;
  assign host_o.period_int = run_period_int_q;
  assign host_o.period_frac = run_period_frac_q;
  assign host_o.armed = state_q != StIdle;

  assign meas_o = '{
          go: state_q == StGo,
          block: block_q,
          ratio: run_ratio_q,
          dead: dead_q,
          period_int: run_period_int_q,
          period_frac: run_period_frac_q
      };

  // Clock request
  // From the ARM to the end of the dead-interval computation every cycle counts, so the gate
  // stays open. Otherwise a register access and its response, a commit, a cancel and a change
  // of the clear level that we keep a copy of open it.
  assign clk_req = (state_q inside {StWaitOn, StWaitStream, StWaitLast, StTiming, StCompute})
      || product_pending_q || low_valid_q || high_valid_q
      || reg_req_valid_i || rsp_valid_q || ((state_q == StGo) && sched_done_i)
      || ((state_q != StIdle) && stream_break_i) || (clearing_i != clearing_q);

  // Reserved
  logic unused_addr;

  assign unused_addr = ^{reg_req_i.addr[AxilAddrW-1:UnitOffsetW], reg_req_i.addr[1:0]};

  // Assertions
  `MSL_ASSERT(GoHoldsScale, sched_o.go && $past(sched_o.go) |-> $stable(sched_o.scale), clk_i,
              rst_ni)
  `MSL_ASSERT(GoHoldsBlock, sched_o.go && $past(sched_o.armed) |-> $stable(sched_o.block), clk_i,
              rst_ni)
  `MSL_ASSERT(CommitPulse, host_o.commit |=> !host_o.commit, clk_i, rst_ni)
  `MSL_ASSERT(CommitDuringGo, host_o.commit |-> sched_o.go, clk_i, rst_ni)
  `MSL_ASSERT(ArmHoldsTarget, fe_arm_o.arm |-> $stable(fe_arm_o.target), clk_i, rst_ni)
  `MSL_ASSERT(StrobedPastLast, state_q inside {StTiming, StCompute, StGo} |-> strobed_q, clk_i,
              rst_ni)
  `MSL_ASSERT(DeadAfterTiming, low_valid_q |-> $past(state_q) == StCompute || !host_o.armed, clk_i,
              rst_ni)
  `MSL_ASSERT(StillWithoutRequest, !clk_req |=> $stable({state_q, fe_arm_q, done_q, cancelled_q,
                                                         strobed_q, rsp_valid_q, rsp_q}), clk_i,
              rst_ni)
  `MSL_ASSERT(CommitThroughOpenGate, host_o.commit |-> clk_en && clk_req, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(RequestKnown, reg_req_valid_i, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(EventKnown, {fe_event_i, stream_break_i, sched_done_i}, clk_i, rst_ni)

endmodule
