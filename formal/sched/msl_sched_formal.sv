// Scheduler proof harness at four channels with a lane model and free host, records, acks,
// sequencer, rate switch and loop-engine rescale port

module msl_sched_formal
  import msl_pkg::*;
#(
    parameter int unsigned Channels = 4
) (
    input logic            clk_i,
    input logic            rst_ni,
    input block_t          write_block_i,
    input block_t          stream_start_block_i,
    input logic            stream_break_i,
    input logic            break_i,
    input chip_t           code_length_i,
    input logic            cmd_valid_i,
    input sched_cmd_t      cmd_i,
    input logic            stop_valid_i,
    input chan_t           stop_chan_i,
    input rates_t          rate_rd_data_i,
    input logic            job_ready_i,
    input logic            wb_valid_i,
    input lane_writeback_t wb_i,
    input logic            rec_valid_i,
    input epoch_rec_t      rec_i,
    input logic            spacing_refused_i,
    input chan_t           spacing_refused_chan_i,
    input logic            ack_valid_i,
    input epoch_ack_t      ack_i,
    input pwr_sched_t      pwr_i,
    input logic            mem_sleep_i,
    input rs_sched_t       rs_i,
    input logic            rescale_ready_i,
    input chan_settings_t  set_rd_data_i
);

  logic                        cmd_ready;
  chan_t                       rate_rd_chan;
  logic                        job_valid;
  lane_job_t                   job;
  chan_status_t [Channels-1:0] status;
  logic         [Channels-1:0] active;
  logic         [Channels-1:0] stopped;
  logic                        refused;
  logic                        asleep;
  logic                        prop_done;
  logic                        rs_done;
  logic                        rescale_valid;
  rescale_req_t                rescale;

  // Settled-awake level of the contexts, as the power controller derives it
  localparam int unsigned AwakeW = $clog2(MemWakeCycles + 2);

  logic [AwakeW-1:0] awake_count_q;
  logic              awake;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_count_q <= AwakeW'(MemWakeCycles);
    end else if (mem_sleep_i) begin
      awake_count_q <= '0;
    end else if (awake_count_q < AwakeW'(MemWakeCycles)) begin
      awake_count_q <= awake_count_q + AwakeW'(1);
    end
  end

  assign awake = !mem_sleep_i && (awake_count_q >= AwakeW'(MemWakeCycles));

  msl_sched #(
      .NumChannels(Channels)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .write_block_i         (write_block_i),
      .stream_start_block_i  (stream_start_block_i),
      .stream_break_i        (stream_break_i),
      .break_i               (break_i),
      .code_length_i         (code_length_i),
      .cmd_valid_i           (cmd_valid_i),
      .cmd_ready_o           (cmd_ready),
      .cmd_i                 (cmd_i),
      .stop_valid_i          (stop_valid_i),
      .stop_chan_i           (stop_chan_i),
      .set_rd_valid_o        (),
      .set_rd_chan_o         (),
      .set_rd_data_i         (set_rd_data_i),
      .rate_rd_chan_o        (rate_rd_chan),
      .rate_rd_data_i        (rate_rd_data_i),
      .job_valid_o           (job_valid),
      .job_ready_i           (job_ready_i),
      .job_o                 (job),
      .wb_valid_i            (wb_valid_i),
      .wb_i                  (wb_i),
      .rec_valid_i           (rec_valid_i),
      .rec_i                 (rec_i),
      .spacing_refused_i     (spacing_refused_i),
      .spacing_refused_chan_i(spacing_refused_chan_i),
      .ack_valid_i           (ack_valid_i),
      .ack_i                 (ack_i),
      .status_o              (status),
      .active_o              (active),
      .stopped_o             (stopped),
      .refused_o             (refused),
      .pwr_i                 (pwr_i),
      .asleep_o              (asleep),
      .prop_done_o           (prop_done),
      .ring_wake_o           (),
      .mem_sleep_i           (mem_sleep_i),
      .awake_i               (awake),
      .clk_req_o             (),
      .rs_i                  (rs_i),
      .rs_done_o             (rs_done),
      .rescale_valid_o       (rescale_valid),
      .rescale_ready_i       (rescale_ready_i),
      .rescale_o             (rescale)
  );

  // Lane model
  // The lane may hold blocks of several channels and returns each one after any delay.
  logic                job_take;
  logic [Channels-1:0] lane_holds_q;
  gen_t                lane_gen_q   [Channels];

  assign job_take = job_valid && job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_holds_q <= '0;
      for (int chan = 0; chan < Channels; chan++) begin
        lane_gen_q[chan] <= '0;
      end
    end else begin
      if (wb_valid_i) begin
        lane_holds_q[wb_i.chan] <= 1'b0;
      end
      if (job_take) begin
        lane_holds_q[job.chan] <= 1'b1;
        lane_gen_q[job.chan]   <= job.gen;
      end
    end
  end

  // Environment
  // Reset in the first cycle only. The writer moves on by at most one block a cycle, and every
  // channel number is in range. Write-backs come only for blocks the lane holds. The sequencer
  // and the rate switch hold their blocks while they drive them, propagation runs only while
  // the channels sleep, the switch ends only once it is done or a stream break cancels it, and
  // the contexts go to sleep only when the scheduler is asleep.
  logic       past_valid_q;
  block_t     write_block_q;
  pwr_sched_t pwr_q;
  rs_sched_t  rs_q;
  logic       mem_sleep_q;
  logic       asleep_q;
  logic       rs_done_q;

  initial past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q  <= 1'b1;
    write_block_q <= write_block_i;
    pwr_q         <= pwr_i;
    rs_q          <= rs_i;
    mem_sleep_q   <= mem_sleep_i;
    asleep_q      <= asleep;
    rs_done_q     <= rs_done;
  end

  always_comb begin
    assume (rst_ni == past_valid_q);
    if (past_valid_q) begin
      assume ((write_block_i == write_block_q) || (write_block_i == write_block_q + BlockW'(1)));
    end
    assume (32'(cmd_i.chan) < Channels);
    assume (32'(stop_chan_i) < Channels);
    assume (32'(wb_i.chan) < Channels);
    assume (32'(rec_i.chan) < Channels);
    assume (32'(ack_i.chan) < Channels);
    assume (32'(spacing_refused_chan_i) < Channels);
    if (wb_valid_i) begin
      assume (lane_holds_q[wb_i.chan] && (wb_i.gen == lane_gen_q[wb_i.chan]));
    end
    if (pwr_i.propagate) begin
      assume (pwr_i.sleep);
    end
    if (rs_i.go) begin
      assume (rs_i.armed);
    end
    if (past_valid_q) begin
      if (pwr_q.sleep && pwr_i.sleep) begin
        assume ((pwr_i.off_block == pwr_q.off_block) && (pwr_i.wake_block == pwr_q.wake_block));
      end
      if (pwr_q.propagate && pwr_i.sleep) begin
        assume (pwr_i.propagate);
      end
      if (rs_q.go) begin
        assume (rs_i.go || rs_done_q || break_i);
      end
      if (rs_q.go && rs_i.go) begin
        assume ((rs_i.block == rs_q.block) && (rs_i.scale == rs_q.scale));
      end
      if (mem_sleep_i && !mem_sleep_q) begin
        assume (asleep_q && asleep);
      end
    end
  end

  // Lane view of the jobs
  always_comb begin
    if (rst_ni) begin
      assert (32'(u_dut.cmd_chan) < Channels);
      assert (32'(u_dut.wb_pending_chan) < Channels);
      if (job_take) begin
        assert (!lane_holds_q[job.chan]);
      end
      assert (lane_holds_q == u_dut.in_flight_q);
      for (int chan = 0; chan < Channels; chan++) begin
        if (lane_holds_q[chan]) begin
          assert (lane_gen_q[chan] == u_dut.gen_q[chan]);
        end
      end
    end
  end

  // A propagation has been written back before
  logic wake_written_q;

  initial wake_written_q = 1'b0;

  always_ff @(posedge clk_i) begin
    wake_written_q <= rst_ni && (wake_written_q || u_dut.prop_write_wake);
  end

  // Channel that came late to the tree
  // A channel that became eligible inside the tree latency, and is older than the winner, is
  // outside the ordering checks. The cover shows that such a pick happens at all.
  logic late_older;

  always_comb begin
    late_older = 1'b0;
    for (int chan = 0; chan < Channels; chan++) begin
      if (u_dut.eligible_d[chan] && !u_dut.steady[chan] && (u_dut.pick_chan != chan_t'(chan)) &&
          (block_t'(write_block_i - u_dut.next_block_q[chan]) >
           block_t'(write_block_i - u_dut.next_block_q[u_dut.pick_chan]))) begin
        late_older = 1'b1;
      end
    end
  end

  // Reachability
  // A commit that passes over two lower channels with younger blocks, a commit of the channel
  // in the lane, a wait that ends in a job and one that ends in a drop, a forwarded context,
  // and a commit that passes over an older channel the tree has not seen yet
  always_comb begin
    if (rst_ni) begin
      cover (u_dut.can_pick && (u_dut.pick_chan == chan_t'(2)) && u_dut.steady[0] && u_dut.steady[1]);
      cover (u_dut.u_job.commit_wait);
      cover (u_dut.wait_done && u_dut.wait_ok);
      cover (u_dut.abort);
      cover (u_dut.can_pick && u_dut.forward_hit);
      cover (u_dut.prop_write_wake);
      cover (u_dut.prop_write_rescale && u_dut.loop_told_q[u_dut.prop_rsp.chan]);
      cover (u_dut.prop_write_wake && wake_written_q);
      cover (u_dut.can_pick && late_older);
    end
  end

endmodule
