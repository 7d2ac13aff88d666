// Loop engine framework: mailboxes, round-robin grant, open-loop rates and channel starts
//
// Every lane record is parked in its channel's mailbox and flagged pending. The round-robin
// arbiter grants pending channels into a pipeline that reads the mailbox, applies an armed
// open-loop update to the rate table, and then acknowledges the record and sends it out with the
// table entry. Host starts are turned into NCO increments by a shared multiplier, checked against
// the spacing rule and sent to the scheduler as Init commands.
`include "msl_assert.svh"

module msl_loop_engine
  import msl_pkg::*;
#(
    // The formal proof narrows the channel count, so the package constant is shadowed here
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumChannels = msl_pkg::NumChannels
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic          [           31:0] rate_k_i,
    input  code_gen_cfg_t                   code_gen_cfg_i,
    input  logic                            start_valid_i,
    output logic                            start_ready_o,
    input  loop_start_t                     start_i,
    input  logic                            ol_valid_i,
    input  ol_update_t                      ol_i,
    input  logic          [NumChannels-1:0] open_loop_i,
    input  logic                            rec_valid_i,
    input  epoch_rec_t                      rec_i,
    input  chan_status_t  [NumChannels-1:0] status_i,
    output logic                            cmd_valid_o,
    input  logic                            cmd_ready_i,
    output sched_cmd_t                      cmd_o,
    output logic                            ack_valid_o,
    output epoch_ack_t                      ack_o,
    input  chan_t                           rate_rd_chan_i,
    output rates_t                          rate_rd_data_o,
    output logic                            out_valid_o,
    output epoch_out_t                      out_o
);

  localparam int unsigned IndexW = $clog2(NumChannels);
  localparam int unsigned MailboxW = 256;
  localparam int unsigned RecW = $bits(epoch_rec_t);
  localparam logic [EpochCountW-1:0] OpenLoopLead = EpochCountW'(2);
  localparam int unsigned ScaledW = NcoW + 4;
  localparam int unsigned SpacingShift = 29;
  localparam int unsigned SpacingSteps = 32;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [NumChannels-1:0] mask_t;

  typedef struct packed {
    rates_t rates;
    logic [EpochCountW-1:0] first_epoch;
  } armed_t;

  function automatic mask_t one_hot(index_t index);
    mask_t mask;
    mask        = '0;
    mask[index] = 1'b1;
    return mask;
  endfunction

  // Record intake
  index_t     rec_index;
  logic       rec_current;
  logic       intake_valid_q;
  epoch_rec_t intake_rec_q;
  index_t     intake_index;

  assign rec_index    = rec_i.chan[IndexW-1:0];
  assign rec_current  = rec_valid_i && (rec_i.gen == status_i[rec_index].gen);
  assign intake_index = intake_rec_q.chan[IndexW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_valid_q <= 1'b0;
    end else begin
      intake_valid_q <= rec_current;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_current) begin
      intake_rec_q <= rec_i;
    end
  end

  // Pending and busy flags
  mask_t  pending_q;
  mask_t  busy_q;
  logic   grant_valid;
  index_t grant_index;
  logic   grant_ready;
  logic   loop_valid_q;
  index_t loop_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      busy_q    <= '0;
    end else begin
      pending_q <= (pending_q | (intake_valid_q ? one_hot(
          intake_index
      ) : '0)) & ~(grant_valid ? one_hot(
          grant_index
      ) : '0);
      busy_q <= (busy_q | (grant_valid ? one_hot(
          grant_index
      ) : '0)) & ~(loop_valid_q ? one_hot(
          loop_index_q
      ) : '0);
    end
  end

  // Grant
  msl_loop_arbiter #(
      .NumChannels(NumChannels)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (pending_q & ~busy_q),
      .ready_i      (grant_ready),
      .grant_valid_o(grant_valid),
      .grant_index_o(grant_index)
  );

  // Mailbox read request
  logic   read_valid_q;
  index_t read_index_q;
  logic   read_issue;

  // The intake write owns the RAM port, so a read waits one cycle when they meet
  assign read_issue  = read_valid_q && !intake_valid_q;
  assign grant_ready = !read_valid_q || read_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_index_q <= '0;
    end else if (grant_ready) begin
      read_valid_q <= grant_valid;
      if (grant_valid) begin
        read_index_q <= grant_index;
      end
    end
  end

  // Mailboxes
  logic [MailboxW-1:0] mailbox_rdata;

  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(MailboxW),
      .MACRO("fakeram7_64x256")
  ) u_mailbox (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(1'b0),
      .ce_i   (intake_valid_q || read_issue),
      .we_i   (intake_valid_q),
      .addr_i (intake_valid_q ? intake_index : read_index_q),
      .wdata_i(MailboxW'(intake_rec_q)),
      .rdata_o(mailbox_rdata)
  );

  // Mailbox data and channel state
  logic   data_valid_q;
  index_t data_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_index_q <= '0;
    end else begin
      data_valid_q <= read_issue;
      if (read_issue) begin
        data_index_q <= read_index_q;
      end
    end
  end

  // Open-loop updates
  logic   [NumChannels-1:0] armed_q;
  armed_t [NumChannels-1:0] armed_update_q;
  index_t                   ol_index;
  logic                     start_accept;
  logic                     start_idle;
  index_t                   start_index;
  logic                     apply;
  logic                     loop_overwritten_q;

  assign ol_index = ol_i.chan[IndexW-1:0];

  // A start of an idle channel drops an update left over from its last run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (ol_valid_i && (ol_index == index_t'(c))) begin
          armed_q[c] <= 1'b1;
        end else if (apply && !loop_overwritten_q && (loop_index_q == index_t'(c))) begin
          armed_q[c] <= 1'b0;
        end else if (start_accept && start_idle && (start_index == index_t'(c))) begin
          armed_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ol_valid_i) begin
      armed_update_q[ol_index] <= '{rates: ol_i.rates, first_epoch: ol_i.epoch - OpenLoopLead};
    end
  end

  // Rate table
  // This is a flop array with a combinational read, not msl_ram_1r1w, because the scheduler reads
  // an entry in the same cycle as it presents the channel's job.
  rates_t [NumChannels-1:0] rate_table_q;
  logic                     init_write;
  rates_t                   init_rates;
  rates_t                   rates_after;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_table_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (init_write && (start_index == index_t'(c))) begin
          rate_table_q[c] <= init_rates;
        end else if (apply && (loop_index_q == index_t'(c))) begin
          rate_table_q[c] <= rates_after;
        end
      end
    end
  end

  assign rate_rd_data_o = rate_table_q[rate_rd_chan_i[IndexW-1:0]];

  // Loop stage inputs
  epoch_rec_t loop_rec_q;
  logic       loop_armed_q;
  logic       loop_open_q;
  armed_t     loop_update_q;
  rates_t     loop_rates_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_valid_q <= 1'b0;
      loop_index_q <= '0;
    end else begin
      loop_valid_q <= data_valid_q;
      if (data_valid_q) begin
        loop_index_q <= data_index_q;
      end
    end
  end

  // An update written while this record was read is newer than the copy taken here, so it must
  // stay armed after the copy is applied.
  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      loop_rec_q         <= epoch_rec_t'(mailbox_rdata[RecW-1:0]);
      loop_armed_q       <= armed_q[data_index_q];
      loop_open_q        <= open_loop_i[data_index_q];
      loop_update_q      <= armed_update_q[data_index_q];
      loop_rates_q       <= rate_table_q[data_index_q];
      loop_overwritten_q <= ol_valid_i && (ol_index == data_index_q);
    end
  end

  // Open loop
  // Discriminators and loop filters go in front of this stage. In open loop the record passes
  // through and only an armed update can change the table.
  logic [EpochCountW-1:0] epochs_past;

  assign epochs_past = loop_rec_q.epoch - loop_update_q.first_epoch;
  assign apply       = loop_valid_q && loop_open_q && loop_armed_q && !epochs_past[EpochCountW-1];
  assign rates_after = apply ? loop_update_q.rates : loop_rates_q;

  // Acknowledgement and record out
  logic       out_valid_q;
  epoch_out_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= loop_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (loop_valid_q) begin
      out_q.rec  <= loop_rec_q;
      out_q.loop <= '{mode: LoopOpen, lock: 1'b0, cn0: '0, rates: rates_after};
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;
  assign ack_valid_o = out_valid_q;
  assign ack_o       = '{chan: out_q.rec.chan, gen: out_q.rec.gen, epoch: out_q.rec.epoch};

  // Start sequencing
  typedef enum logic [2:0] {
    StartIdle,
    StartCode,
    StartCarrier,
    StartProducts,
    StartScale,
    StartCompare,
    StartCommand
  } start_state_e;

  start_state_e               start_state_q;
  loop_start_t                start_q;
  logic         [       31:0] rate_k_q;
  logic                       code_done_q;
  logic         [   NcoW-1:0] code_inc_q;
  logic         [   NcoW-1:0] carr_inc_q;
  logic         [ScaledW-1:0] scaled_q;
  logic                       legal_q;
  logic                       product_valid;
  logic         [   NcoW-1:0] product_inc;
  logic                       start_blocked;

  assign start_index = start_i.chan[IndexW-1:0];
  assign start_blocked = pending_q[start_index] || busy_q[start_index]
      || (intake_valid_q && (intake_index == start_index));
  assign start_ready_o = (start_state_q == StartIdle) && !start_blocked;
  assign start_accept = start_valid_i && start_ready_o;
  assign start_idle = status_i[start_index].state == ChIdle;

  msl_loop_rate_mul u_rate_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i ((start_state_q == StartCode) || (start_state_q == StartCarrier)),
      .signed_i(start_state_q == StartCarrier),
      .freq_i  ((start_state_q == StartCarrier) ? start_q.carr_freq : start_q.code_freq),
      .rate_k_i(rate_k_q),
      .valid_o (product_valid),
      .inc_o   (product_inc)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_state_q <= StartIdle;
      code_done_q   <= 1'b0;
    end else begin
      unique case (start_state_q)
        StartIdle: begin
          if (start_accept) begin
            start_state_q <= StartCode;
          end
        end
        StartCode:    start_state_q <= StartCarrier;
        StartCarrier: start_state_q <= StartProducts;
        StartProducts: begin
          if (product_valid) begin
            code_done_q <= !code_done_q;
            if (code_done_q) begin
              start_state_q <= StartScale;
            end
          end
        end
        StartScale:   start_state_q <= StartCompare;
        StartCompare: start_state_q <= StartCommand;
        StartCommand: begin
          if (cmd_ready_i) begin
            start_state_q <= StartIdle;
          end
        end
        default:      start_state_q <= StartIdle;
      endcase
    end
  end

  // 15 * code_inc + (spacing + 1) * 2^29 < 2^34, with the spacing term moved to the right
  always_ff @(posedge clk_i) begin
    if (start_accept) begin
      start_q  <= start_i;
      rate_k_q <= rate_k_i;
    end
    if (product_valid && !code_done_q) begin
      code_inc_q <= product_inc;
    end
    if (product_valid && code_done_q) begin
      carr_inc_q <= product_inc;
    end
    if (start_state_q == StartScale) begin
      scaled_q <= {code_inc_q, 4'b0000} - ScaledW'(code_inc_q);
    end
    if (start_state_q == StartCompare) begin
      legal_q <= scaled_q
          < ((ScaledW'(SpacingSteps - 1) - ScaledW'(start_q.cfg.spacing_m1)) << SpacingShift);
    end
  end

  // Init command
  assign cmd_valid_o = start_state_q == StartCommand;
  assign cmd_o = '{
          op: SchedCmdInit,
          chan: start_q.chan,
          refuse: !legal_q || start_q.refuse,
          start_block: start_q.start_block,
          code_phase: start_q.code_phase,
          code_inc: code_inc_q,
          carr_phase: start_q.carr_phase,
          carr_inc: carr_inc_q,
          cfg: start_q.cfg
      };
  assign init_rates = '{code_inc: code_inc_q, carr_inc: carr_inc_q};

  // The scheduler accepts an Init only for a channel that is idle in status_i in the handshake
  // cycle. We write the table under the same condition, so a refused start never overwrites the
  // rates of a running channel.
  assign init_write = cmd_valid_o && cmd_ready_i && legal_q && !start_q.refuse
      && (status_i[start_q.chan[IndexW-1:0]].state == ChIdle);

  // Reserved
  logic unused_inputs;

  assign unused_inputs = ^{
      code_gen_cfg_i, rate_rd_chan_i, rec_i.chan, ol_i.chan, start_i.chan, mailbox_rdata[MailboxW-1:RecW]
  };

  // Assertions
  `MSL_ASSERT(
      OneRecordPerChannel,
      rec_current |-> !pending_q[rec_index] && !busy_q[rec_index] && !(intake_valid_q && intake_index == rec_index),
      clk_i, rst_ni)
  `MSL_ASSERT(RecordChannelInRange, rec_valid_i |-> 32'(rec_i.chan) < NumChannels, clk_i, rst_ni)
  `MSL_ASSERT(UpdateChannelInRange, ol_valid_i |-> 32'(ol_i.chan) < NumChannels, clk_i, rst_ni)
  `MSL_ASSERT(StartChannelInRange, start_valid_i |-> 32'(start_i.chan) < NumChannels, clk_i, rst_ni)
  `MSL_ASSERT(GrantNotBusy, grant_valid |-> !busy_q[grant_index] && pending_q[grant_index], clk_i,
              rst_ni)
  `MSL_ASSERT(ReadHoldsBusy, read_valid_q |-> busy_q[read_index_q], clk_i, rst_ni)
  `MSL_ASSERT(DataHoldsBusy, data_valid_q |-> busy_q[data_index_q], clk_i, rst_ni)
  `MSL_ASSERT(LoopHoldsBusy, loop_valid_q |-> busy_q[loop_index_q], clk_i, rst_ni)
  `MSL_ASSERT(
      OneInFlight,
      !(read_valid_q && data_valid_q && read_index_q == data_index_q) && !(read_valid_q && loop_valid_q && read_index_q == loop_index_q) && !(data_valid_q && loop_valid_q && data_index_q == loop_index_q),
      clk_i, rst_ni)
  `MSL_ASSERT(MailboxMatchesChannel, loop_valid_q |-> loop_rec_q.chan[IndexW-1:0] == loop_index_q,
              clk_i, rst_ni)
  `MSL_ASSERT(TableWritesApart, !(init_write && apply && start_q.chan[IndexW-1:0] == loop_index_q),
              clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(CmdHandshake, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(StartHandshake, start_valid_i, start_ready_o, start_i, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(StrobesKnown, {rec_valid_i, ol_valid_i, start_valid_i, cmd_ready_i}, clk_i,
                    rst_ni)

`ifdef FORMAL
  // Every pending channel is granted within GrantBound cycles
  localparam int unsigned GrantBound = 4 * NumChannels + 4;
  localparam int unsigned WaitW = $clog2(GrantBound + 2);

  logic [WaitW-1:0] f_wait_q              [NumChannels];
  logic             f_past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    f_past_valid_q <= 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      if (!rst_ni || !pending_q[c] || (grant_valid && grant_index == index_t'(c))) begin
        f_wait_q[c] <= '0;
      end else if (f_wait_q[c] <= WaitW'(GrantBound)) begin
        f_wait_q[c] <= f_wait_q[c] + 1'b1;
      end
    end
  end

  always_comb begin
    if (!f_past_valid_q) begin
      assume (!rst_ni);
    end
    if (rec_valid_i) begin
      assume (32'(rec_i.chan) < NumChannels);
    end
    if (rec_current) begin
      assume (!pending_q[rec_index] && !busy_q[rec_index]
              && !(intake_valid_q && intake_index == rec_index));
    end
    if (ol_valid_i) begin
      assume (32'(ol_i.chan) < NumChannels);
    end
    if (start_valid_i) begin
      assume (32'(start_i.chan) < NumChannels);
    end
    if (rst_ni && f_past_valid_q) begin
      for (int c = 0; c < NumChannels; c++) begin
        assert (f_wait_q[c] <= WaitW'(GrantBound));
        assert (busy_q[c] == ((read_valid_q && read_index_q == index_t'(c))
                || (data_valid_q && data_index_q == index_t'(c))
                || (loop_valid_q && loop_index_q == index_t'(c))));
      end
      assert (!(read_valid_q && data_valid_q && read_index_q == data_index_q));
      assert (!(read_valid_q && loop_valid_q && read_index_q == loop_index_q));
      assert (!(data_valid_q && loop_valid_q && data_index_q == loop_index_q));
      if (grant_valid) begin
        assert (!busy_q[grant_index]);
      end
    end
  end
`endif

endmodule
