// Loop engine: mailboxes, round-robin grant, tracking loops, rate table and channel starts
//
// Every lane record is parked in its channel's mailbox and flagged pending. The round-robin
// arbiter grants pending channels into a pipeline that reads the mailbox and the channel's loop
// state, runs the closed-loop datapath, and then writes the rate table and the state back and
// sends the record out. Open-loop channels only apply armed host updates. Host starts are turned
// into NCO increments by a shared multiplier, checked against the spacing rule and sent to the
// scheduler as Init commands.
`include "msl_assert.svh"

module msl_loop_engine
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    // The formal proof narrows the channel count, so the package constant is shadowed here
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumChannels = msl_pkg::NumChannels
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            mem_sleep_i,
    input  logic          [           31:0] rate_k_i,
    input  logic          [           31:0] rs_rate_k_i,
    input  rs_scale_t                       rs_scale_i,
    input  logic                            rs_commit_i,
    input  logic                            rescale_valid_i,
    output logic                            rescale_ready_o,
    input  rescale_req_t                    rescale_i,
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
    output epoch_out_t                      out_o,
    input  logic                            reg_req_valid_i,
    input  unit_reg_req_t                   reg_req_i,
    output logic                            reg_rsp_valid_o,
    output unit_reg_rsp_t                   reg_rsp_o,
    input  logic                            bit_sync_valid_i,
    input  bit_sync_t                       bit_sync_i,
    output logic                            loss_of_lock_o,
    output logic                            busy_o
);

  localparam int unsigned IndexW = $clog2(NumChannels);
  localparam int unsigned MailboxW = 256;
  localparam int unsigned RecW = $bits(epoch_rec_t);
  localparam logic [EpochCountW-1:0] OpenLoopLead = EpochCountW'(2);
  localparam int unsigned ScaledW = NcoW + 4;
  localparam int unsigned SpacingShift = 29;
  localparam int unsigned SpacingSteps = 32;
`ifdef FORMAL
  // The proof stands the datapath in with a shorter delay, since no property depends on its length
  localparam int unsigned DatapathLatency = 4;
`else
  localparam int unsigned DatapathLatency = 53;
`endif
  localparam logic [FreqW:0] DopplerLimit = (FreqW + 1)'(1) << (FreqW - 9);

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
      .sleep_i(mem_sleep_i),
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

  // Rescale state
  typedef enum logic [2:0] {
    RescaleIdle,
    RescaleCode,
    RescaleCarrier,
    RescaleWait,
    RescaleReady
  } rescale_state_e;

  rescale_state_e                   rescale_state_q;
  index_t                           rescale_index;
  rates_t                           rescale_entry_q;
  rates_t                           rescale_rates;
  logic           [       NcoW-1:0] rescale_code_q;
  logic           [       NcoW-1:0] rescale_carr_q;
  logic                             rescale_code_done_q;
  logic                             rescale_stale_q;
  logic                             rescale_hit;
  logic                             rescale_accept;
  logic                             rescale_write;
  logic                             rescale_product_valid;
  logic           [       NcoW-1:0] rescale_product;
  mask_t                            switched_q;

  // Rate table
  // This is a flop array with a combinational read, not msl_ram_1r1w, because the scheduler reads
  // an entry in the same cycle as it presents the channel's job.
  rates_t         [NumChannels-1:0] rate_table_q;
  logic                             init_write;
  rates_t                           init_rates;
  index_t                           init_index;
  rates_t                           rates_after;
  logic                             table_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_table_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (init_write && (init_index == index_t'(c))) begin
          rate_table_q[c] <= init_rates;
        end else if (table_write && (loop_index_q == index_t'(c))) begin
          rate_table_q[c] <= rates_after;
        end else if (rescale_write && (rescale_index == index_t'(c))) begin
          rate_table_q[c] <= rescale_rates;
        end
      end
    end
  end

  assign rate_rd_data_o = rate_table_q[rate_rd_chan_i[IndexW-1:0]];

  // Rescale
  // We scale the entry while the request waits and raise ready only once both increments are
  // done, so the table takes the scaled entry at the handshake edge. A table write to the same
  // channel in between makes the result stale, and it is computed again.


  assign rescale_index = rescale_i.chan[IndexW-1:0];
  assign rescale_hit = (init_write && (init_index == rescale_index))
      || (table_write && (loop_index_q == rescale_index));
  assign rescale_ready_o = (rescale_state_q == RescaleReady) && !rescale_stale_q && !rescale_hit;
  assign rescale_accept = rescale_valid_i && rescale_ready_o;
  assign rescale_write = rescale_accept && (rescale_i.gen == status_i[rescale_index].gen);
  assign rescale_rates = '{code_inc: rescale_code_q, carr_inc: rescale_carr_q};

  msl_loop_rate_mul #(
      .ROUND_SHIFT(24)
  ) u_rescale_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i((rescale_state_q == RescaleCode) || (rescale_state_q == RescaleCarrier)),
      .signed_i(rescale_state_q == RescaleCarrier),
      .freq_i  ((rescale_state_q == RescaleCarrier) ? rescale_entry_q.carr_inc
                                                     : rescale_entry_q.code_inc),
      .rate_k_i(rs_scale_i.inc_scale),
      .valid_o(rescale_product_valid),
      .inc_o(rescale_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescale_state_q     <= RescaleIdle;
      rescale_code_done_q <= 1'b0;
      rescale_stale_q     <= 1'b0;
    end else begin
      if (rescale_state_q == RescaleIdle) begin
        rescale_stale_q <= rescale_hit;
      end else if (rescale_hit) begin
        rescale_stale_q <= 1'b1;
      end

      unique case (rescale_state_q)
        RescaleIdle: begin
          if (rescale_valid_i) begin
            rescale_state_q <= RescaleCode;
          end
        end
        RescaleCode:    rescale_state_q <= RescaleCarrier;
        RescaleCarrier: rescale_state_q <= RescaleWait;
        RescaleWait: begin
          if (rescale_product_valid) begin
            rescale_code_done_q <= !rescale_code_done_q;
            if (rescale_code_done_q) begin
              rescale_state_q <= RescaleReady;
            end
          end
        end
        RescaleReady: begin
          if (rescale_accept || rescale_stale_q || !rescale_valid_i) begin
            rescale_state_q <= RescaleIdle;
          end
        end
        default:        rescale_state_q <= RescaleIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((rescale_state_q == RescaleIdle) && rescale_valid_i) begin
      rescale_entry_q <= rate_table_q[rescale_index];
    end
    if (rescale_product_valid && !rescale_code_done_q) begin
      rescale_code_q <= rescale_product;
    end
    if (rescale_product_valid && rescale_code_done_q) begin
      rescale_carr_q <= rescale_product;
    end
  end

  // Switched channels convert frequencies with the new rate constant until the commit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switched_q <= '0;
    end else if (rs_commit_i) begin
      switched_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (init_write && (init_index == index_t'(c))) begin
          switched_q[c] <= 1'b0;
        end else if (rescale_write && (rescale_index == index_t'(c))) begin
          switched_q[c] <= 1'b1;
        end
      end
    end
  end

  // Loop state
  // Each macro holds a full copy and copy_q names the current one. The read at grant goes to the
  // current copy and the write-back to the other macro when both meet, so neither ever waits.
  localparam int unsigned NumCopies = 2;

  logic         [NumChannels-1:0]             copy_q;
  logic                                       read_copy_q;
  logic         [  NumCopies-1:0]             state_ce;
  logic         [  NumCopies-1:0]             state_we;
  index_t       [  NumCopies-1:0]             state_addr;
  logic         [  NumCopies-1:0][StateW-1:0] state_wdata;
  logic         [  NumCopies-1:0][StateW-1:0] state_rdata;
  logic                                       state_write;
  logic                                       write_copy;
  logic                                       init_pending_q;
  index_t                                     init_index_q;
  logic signed  [      FreqW-1:0]             init_doppler_q;
  logic         [  NumCopies-1:0]             init_free;
  logic                                       init_done;
  logic                                       init_copy;
  loop_state_t                                init_state;
  loop_result_t                               loop_result_q;
  loop_late_t                                 datapath_late;
  loop_state_t                                loop_state;
  logic                                       read_copy;

  assign read_copy  = copy_q[read_index_q];
  assign write_copy = read_issue ? !read_copy : !copy_q[loop_index_q];

  always_comb begin
    init_state         = '0;
    init_state.doppler = init_doppler_q;
    for (int m = 0; m < NumCopies; m++) begin
      init_free[m] = !(read_issue && (read_copy == m[0])) && !(state_write && (write_copy == m[0]));
    end
  end

  assign init_done = init_pending_q && (|init_free);
  assign init_copy = !init_free[0];

  always_comb begin
    for (int m = 0; m < NumCopies; m++) begin
      state_ce[m]    = 1'b0;
      state_we[m]    = 1'b0;
      state_addr[m]  = read_index_q;
      state_wdata[m] = loop_state;
      if (read_issue && (read_copy == m[0])) begin
        state_ce[m] = 1'b1;
      end else if (state_write && (write_copy == m[0])) begin
        state_ce[m]   = 1'b1;
        state_we[m]   = 1'b1;
        state_addr[m] = loop_index_q;
      end else if (init_done && (init_copy == m[0])) begin
        state_ce[m]    = 1'b1;
        state_we[m]    = 1'b1;
        state_addr[m]  = init_index_q;
        state_wdata[m] = init_state;
      end
    end
  end

`ifndef FORMAL
  for (genvar m = 0; m < NumCopies; m++) begin : gen_state_ram
    msl_ram_1p #(
        .DEPTH(NumChannels),
        .WIDTH(StateW),
        .MACRO("fakeram7_64x256")
    ) u_state (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .sleep_i(mem_sleep_i),
        .ce_i   (state_ce[m]),
        .we_i   (state_we[m]),
        .addr_i (state_addr[m]),
        .wdata_i(state_wdata[m]),
        .rdata_o(state_rdata[m])
    );
  end
`else
  // The proof checks which macro each access goes to, never the stored state
  assign state_rdata = '0;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q      <= '0;
      read_copy_q <= 1'b0;
    end else begin
      if (read_issue) begin
        read_copy_q <= read_copy;
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (state_write && (loop_index_q == index_t'(c))) begin
          copy_q[c] <= write_copy;
        end else if (init_done && (init_index_q == index_t'(c))) begin
          copy_q[c] <= init_copy;
        end
      end
    end
  end

  // Registers
  profile_t    [NumProfiles-1:0] profiles;
  logic signed [      FreqW-1:0] if_freq;
  logic        [      FreqW-1:0] code_nominal;
  mask_t                         lol_set;
  mask_t                         lol_clear;

`ifndef FORMAL
  msl_loop_regs #(
      .NumChannels(NumChannels)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (reg_req_valid_i),
      .req_i         (reg_req_i),
      .rsp_valid_o   (reg_rsp_valid_o),
      .rsp_o         (reg_rsp_o),
      .profiles_o    (profiles),
      .if_freq_o     (if_freq),
      .code_nominal_o(code_nominal),
      .lol_set_i     (lol_set),
      .lol_clear_i   (lol_clear)
  );
`else
  // Registers only feed the datapath, which the proof leaves out
  assign reg_rsp_valid_o = 1'b0;
  assign reg_rsp_o       = '0;
  assign profiles        = '0;
  assign if_freq         = '0;
  assign code_nominal    = '0;
`endif

  // Channel flags and bit sync
  localparam loop_flags_t FlagsStart = '{mode: LoopFll, default: '0};

  loop_flags_t [NumChannels-1:0] flags_q;
  sync_arm_t   [NumChannels-1:0] sync_q;
  index_t                        sync_index;
  logic                          sync_current;
  logic                          state_update;
  logic                          sync_taken;

  assign sync_index = bit_sync_i.chan[IndexW-1:0];
  assign sync_current = bit_sync_valid_i && (bit_sync_i.gen == status_i[sync_index].gen);
  assign sync_taken   = state_update && loop_result_q.sync_apply
      && (sync_q[loop_index_q] == datapath_late.record.sync);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      sync_q  <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (init_write && (init_index == index_t'(c))) begin
          flags_q[c]      <= FlagsStart;
          sync_q[c].armed <= 1'b0;
        end else begin
          if (state_update && (loop_index_q == index_t'(c))) begin
            flags_q[c] <= loop_result_q.flags_next;
          end
          if (sync_current && (sync_index == index_t'(c))) begin
            sync_q[c] <= '{armed: 1'b1, epoch: bit_sync_i.epoch, edge_pos: bit_sync_i.edge_pos};
          end else if (sync_taken && (loop_index_q == index_t'(c))) begin
            sync_q[c].armed <= 1'b0;
          end
        end
      end
    end
  end

  // Datapath
  // The engine tracks the channel of every datapath stage itself, so the busy flags and the
  // formal proof never depend on the arithmetic.
  loop_in_t                           data_work;
  epoch_rec_t                         data_rec;
  logic                               datapath_valid;
  loop_result_t                       datapath_work;
  logic         [DatapathLatency-1:0] track_valid_q;
  index_t       [DatapathLatency-1:0] track_index_q;

  assign data_rec = mailbox_rdata[RecW-1:0];

  always_comb begin
    data_work                       = '0;
    data_work.rec                   = data_rec;
    data_work.open                  = open_loop_i[data_index_q];
    data_work.state                 = state_rdata[read_copy_q];
    data_work.flags                 = flags_q[data_index_q];
    data_work.sync                  = sync_q[data_index_q];
    data_work.settings.profile      = profiles[data_rec.cfg.profile];
    data_work.settings.if_freq      = if_freq;
    data_work.settings.code_nominal = code_nominal;
    data_work.settings.rate_k       = switched_q[data_index_q] ? rs_rate_k_i : rate_k_i;
  end

`ifndef FORMAL
  msl_loop_datapath u_datapath (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .valid_i(data_valid_q),
      .work_i (data_work),
      .valid_o(datapath_valid),
      .work_o (datapath_work),
      .late_o (datapath_late)
  );
`else
  // The proof only needs the channel of each stage, which the engine tracks below
  assign datapath_valid = track_valid_q[DatapathLatency-1];
  always_comb begin
    datapath_work                 = '0;
    datapath_late                 = '0;
    datapath_late.record.rec.chan = chan_t'(loop_index_q);
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
      track_index_q <= '0;
    end else begin
      track_valid_q <= {track_valid_q[DatapathLatency-2:0], data_valid_q};
      track_index_q <= {track_index_q[DatapathLatency-2:0], data_index_q};
    end
  end

  // Loop stage inputs
  index_t     datapath_index;
  epoch_rec_t loop_rec;
  logic       loop_armed_q;
  logic       loop_open_q;
  armed_t     loop_update_q;
  rates_t     loop_rates_q;

  assign datapath_index = track_index_q[DatapathLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_valid_q <= 1'b0;
      loop_index_q <= '0;
    end else begin
      loop_valid_q <= track_valid_q[DatapathLatency-1];
      if (track_valid_q[DatapathLatency-1]) begin
        loop_index_q <= datapath_index;
      end
    end
  end

  // An update written while this record was read is newer than the copy taken here, so it must
  // stay armed after the copy is applied.
  always_ff @(posedge clk_i) begin
    if (track_valid_q[DatapathLatency-1]) begin
      loop_result_q      <= datapath_work;
      loop_armed_q       <= armed_q[datapath_index];
      loop_open_q        <= open_loop_i[datapath_index];
      loop_update_q      <= armed_update_q[datapath_index];
      loop_rates_q       <= rate_table_q[datapath_index];
      loop_overwritten_q <= ol_valid_i && (ol_index == datapath_index);
    end
  end

  // The record and the window sums come out of their delay rings in this cycle
  assign loop_rec = datapath_late.record.rec;

  always_comb begin
    loop_state                 = '0;
    loop_state.prev_i          = loop_result_q.rest.prev_i;
    loop_state.prev_q          = loop_result_q.rest.prev_q;
    loop_state.prev_valid      = loop_result_q.rest.prev_valid;
    loop_state.doppler         = loop_result_q.rest.doppler;
    loop_state.pll_count       = loop_result_q.rest.pll_count;
    loop_state.fll_count       = loop_result_q.rest.fll_count;
    loop_state.entry_epoch     = loop_result_q.rest.entry_epoch;
    loop_state.sum_early       = datapath_late.window.sum_early;
    loop_state.sum_late        = datapath_late.window.sum_late;
    loop_state.sum_i           = datapath_late.window.sum_i;
    loop_state.sum_q           = datapath_late.window.sum_q;
    loop_state.window_complete = datapath_late.window.window_complete;
    loop_state.cell_i          = datapath_late.window.cell_i;
    loop_state.cell_q          = datapath_late.window.cell_q;
    loop_state.cell_wide       = datapath_late.window.cell_wide;
    loop_state.cell_complete   = datapath_late.window.cell_complete;
    loop_state.grid            = datapath_late.window.grid;
    loop_state.last_epoch      = datapath_late.window.last_epoch;
  end

  // Open loop and closed-loop updates
  logic [EpochCountW-1:0] epochs_past;
  logic                   closed_update;

  // The epoch comes from a flop, because the ring output follows mem_sleep_i and would make a
  // combinational path from that input to rescale_ready_o.
  assign epochs_past = loop_result_q.epoch - loop_update_q.first_epoch;
  assign apply = loop_valid_q && loop_open_q && loop_armed_q && !epochs_past[EpochCountW-1];
  assign state_update = loop_valid_q && !loop_open_q;
  assign state_write = state_update;
  assign closed_update = state_update && loop_result_q.update;
  assign table_write = apply || closed_update;
  assign rates_after   = apply ? loop_update_q.rates
      : closed_update ? loop_result_q.rates : loop_rates_q;

  // Loss of lock
  always_comb begin
    lol_set   = '0;
    lol_clear = '0;
    if (state_update && loop_result_q.loss) begin
      lol_set[loop_index_q] = 1'b1;
    end
    if (init_write) begin
      lol_clear[init_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_of_lock_o <= 1'b0;
    end else begin
      loss_of_lock_o <= state_update && loop_result_q.loss;
    end
  end

  // Acknowledgement and record out
  logic        out_valid_q;
  epoch_out_t  out_q;
  loop_trace_t trace;
  loop_flags_t flags_after;

  assign flags_after = loop_result_q.flags_next;

  always_comb begin
    trace           = '0;
    trace.update    = loop_result_q.update;
    trace.nu_valid  = loop_result_q.update && loop_result_q.nu_valid;
    trace.fll_lock  = flags_after.fll_lock;
    trace.pll_lock  = flags_after.pll_lock;
    trace.loss      = loop_result_q.loss;
    trace.bit_sync  = flags_after.synced;
    trace.wake      = flags_after.wake;
    trace.grid      = loop_state.grid;
    trace.pll_count = loop_result_q.rest.pll_count;
    trace.fll_count = loop_result_q.rest.fll_count;
    trace.doppler   = loop_result_q.rest.doppler;
    trace.cn0_ratio = loop_result_q.cn0_ratio;
    if (loop_result_q.update) begin
      trace.tau       = loop_result_q.tau;
      trace.phi       = loop_result_q.phi;
      trace.nu        = loop_result_q.nu;
      trace.code_freq = loop_result_q.code_freq;
      trace.carr_freq = loop_result_q.carr_freq;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= loop_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (loop_valid_q) begin
      out_q.rec <= loop_rec;
      if (loop_open_q) begin
        out_q.loop <= '{mode: LoopOpen, lock: 1'b0, cn0: '0, rates: rates_after, trace: '0};
      end else begin
        out_q.loop <= '{
            mode: flags_after.mode,
            lock: (flags_after.mode == LoopPll) ? flags_after.pll_lock : flags_after.fll_lock,
            cn0: flags_after.mu,
            rates: rates_after,
            trace: trace
        };
      end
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
  logic signed  [    FreqW:0] doppler_diff_q;
  logic signed  [  FreqW-1:0] doppler_init_q;

  assign start_index = start_i.chan[IndexW-1:0];
  assign start_blocked = pending_q[start_index] || busy_q[start_index]
      || (intake_valid_q && (intake_index == start_index));
  assign start_ready_o = (start_state_q == StartIdle) && !start_blocked && !init_pending_q;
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
      rate_k_q <= switched_q[start_index] ? rs_rate_k_i : rate_k_i;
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

  // Initial Doppler, clamp(CH_CARR_FREQ - LOOP_IF, -2^23, 2^23 - 1) << 8
  always_ff @(posedge clk_i) begin
    if (start_state_q == StartScale) begin
      doppler_diff_q <= (FreqW + 1)'(start_q.carr_freq) - (FreqW + 1)'(if_freq);
    end
    if (start_state_q == StartCompare) begin
      if (doppler_diff_q >= $signed(DopplerLimit)) begin
        doppler_init_q <= {1'b0, {(FreqW - 1) {1'b1}}} & ~FreqW'(8'hFF);
      end else if (doppler_diff_q < -$signed(DopplerLimit)) begin
        doppler_init_q <= {1'b1, {(FreqW - 1) {1'b0}}};
      end else begin
        doppler_init_q <= FreqW'(doppler_diff_q) <<< 8;
      end
    end
  end

  // Cleared loop state, written once a state macro is free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pending_q <= 1'b0;
      init_index_q   <= '0;
      init_doppler_q <= '0;
    end else if (init_write) begin
      init_pending_q <= 1'b1;
      init_index_q   <= init_index;
      init_doppler_q <= doppler_init_q;
    end else if (init_done) begin
      init_pending_q <= 1'b0;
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
  assign init_index = start_q.chan[IndexW-1:0];

  // The scheduler accepts an Init only for a channel that is idle in status_i in the handshake
  // cycle. We write the table under the same condition, so a refused start never overwrites the
  // rates of a running channel.
  assign init_write = cmd_valid_o && cmd_ready_i && legal_q && !start_q.refuse
      && (status_i[start_q.chan[IndexW-1:0]].state == ChIdle);

  // Work inside the engine
  // Every strobe the engine sends is a register that clears on the next edge, so the clock must
  // run in a cycle in which one is high.
  assign busy_o = intake_valid_q || (pending_q != '0) || (busy_q != '0) || out_valid_q
      || loss_of_lock_o || (start_state_q != StartIdle) || init_pending_q || reg_rsp_valid_o
      || (rescale_state_q != RescaleIdle);

  // Reserved
  logic unused_inputs;

  assign unused_inputs = ^{
      code_gen_cfg_i,
      rate_rd_chan_i,
      rec_i.chan,
      ol_i.chan,
      start_i.chan,
      bit_sync_i.chan,
      rescale_i.chan,
      rs_scale_i.dead,
      mailbox_rdata[MailboxW-1:RecW],
      datapath_valid,
      loop_result_q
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
  `MSL_ASSERT(DatapathHoldsBusy, track_valid_q[DatapathLatency-1] |-> busy_q[datapath_index],
              clk_i, rst_ni)
  `MSL_ASSERT(DatapathAligned, datapath_valid == track_valid_q[DatapathLatency-1], clk_i, rst_ni)
  `MSL_ASSERT(InitBeforeGrant, !(grant_valid && init_pending_q && grant_index == init_index_q),
              clk_i, rst_ni)
  `MSL_ASSERT(InitNotBusy, init_write |-> !busy_q[init_index] && !pending_q[init_index], clk_i,
              rst_ni)
  `MSL_ASSERT(
      OneInFlight,
      !(read_valid_q && data_valid_q && read_index_q == data_index_q) && !(read_valid_q && loop_valid_q && read_index_q == loop_index_q) && !(data_valid_q && loop_valid_q && data_index_q == loop_index_q),
      clk_i, rst_ni)
  `MSL_ASSERT(MailboxMatchesChannel, loop_valid_q |-> loop_rec.chan[IndexW-1:0] == loop_index_q,
              clk_i, rst_ni)
  `MSL_ASSERT(TableWritesApart, !(init_write && apply && start_q.chan[IndexW-1:0] == loop_index_q),
              clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(CmdHandshake, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(StartHandshake, start_valid_i, start_ready_o, start_i, clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(RescaleHandshake, rescale_valid_i, rescale_ready_o, rescale_i, clk_i,
                        rst_ni)
  `MSL_ASSERT(RescaleChannelInRange, rescale_valid_i |-> 32'(rescale_i.chan) < NumChannels, clk_i,
              rst_ni)
  `MSL_ASSERT(RescaleScaleStable, rescale_state_q != RescaleIdle |-> $stable(rs_scale_i.inc_scale),
              clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(StrobesKnown, {rec_valid_i, ol_valid_i, start_valid_i, cmd_ready_i}, clk_i,
                    rst_ni)

`ifndef SYNTHESIS
  // A bit-sync report for epoch n must come before record n+2 of its channel reaches the intake
  logic [NumChannels-1:0]                  seen_q;
  logic [NumChannels-1:0][EpochCountW-1:0] seen_epoch_q;
  logic [EpochCountW-1:0]                  sync_lead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (init_write && (init_index == index_t'(c))) begin
          seen_q[c] <= 1'b0;
        end else if (rec_current && (rec_index == index_t'(c))) begin
          seen_q[c]       <= 1'b1;
          seen_epoch_q[c] <= rec_i.epoch;
        end
      end
    end
  end

  assign sync_lead = seen_epoch_q[sync_index] - bit_sync_i.epoch;

  `MSL_ASSERT(
      BitSyncInTime,
      sync_current && seen_q[sync_index] |-> sync_lead == '0 || sync_lead == EpochCountW'(1),
      clk_i, rst_ni)
  `MSL_ASSERT(SyncChannelInRange, bit_sync_valid_i |-> 32'(bit_sync_i.chan) < NumChannels, clk_i,
              rst_ni)
`endif

`ifdef FORMAL
  // Every pending channel is granted within GrantBound cycles
  localparam int unsigned GrantBound = 4 * NumChannels + 4;
  localparam int unsigned WaitW = $clog2(GrantBound + 2);

  logic  [NumChannels-1:0][WaitW-1:0] f_wait_q;
  mask_t                              f_in_datapath;

  always_comb begin
    f_in_datapath = '0;
    for (int i = 0; i < DatapathLatency; i++) begin
      if (track_valid_q[i]) begin
        f_in_datapath[track_index_q[i]] = 1'b1;
      end
    end
  end
  logic f_past_valid_q = 1'b0;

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
        assert (!(pending_q[c] && busy_q[c]));
        assert (busy_q[c] == ((read_valid_q && read_index_q == index_t'(c))
                || (data_valid_q && data_index_q == index_t'(c))
                || f_in_datapath[c]
                || (loop_valid_q && loop_index_q == index_t'(c))));
      end
      for (int i = 0; i < DatapathLatency; i++) begin
        if (track_valid_q[i]) begin
          assert (!(read_valid_q && read_index_q == track_index_q[i]));
          assert (!(data_valid_q && data_index_q == track_index_q[i]));
          assert (!(loop_valid_q && loop_index_q == track_index_q[i]));
          for (int j = i + 1; j < DatapathLatency; j++) begin
            if (track_valid_q[j]) begin
              assert (track_index_q[i] != track_index_q[j]);
            end
          end
        end
      end
      for (int m = 0; m < NumCopies; m++) begin
        assert (!(read_issue && state_write && read_copy == m[0] && write_copy == m[0]));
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
