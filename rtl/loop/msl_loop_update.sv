// Loop stage of the loop engine: rate table, channel flags, open-loop updates and record out
//
// A record leaving the datapath is registered here with its channel's armed open-loop update and
// table entry. In the next cycle an open-loop channel applies its update when the epoch rule
// allows, and a closed-loop channel writes its new increments, flags and loop state. The record
// then goes out with its loop fields, and the acknowledgement leaves from the same flops.
`include "msl_assert.svh"

module msl_loop_update
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    // The formal proof narrows the channel count, so the package constant is shadowed here
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned NumChannels = msl_pkg::NumChannels,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned IndexW      = $clog2(NumChannels)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           datapath_valid_i,
    input  logic         [     IndexW-1:0] datapath_index_i,
    input  loop_result_t                   datapath_work_i,
    input  loop_late_t                     datapath_late_i,
    input  logic                           ol_valid_i,
    input  ol_update_t                     ol_i,
    input  logic         [NumChannels-1:0] open_loop_i,
    input  logic                           bit_sync_valid_i,
    input  bit_sync_t                      bit_sync_i,
    input  chan_status_t [NumChannels-1:0] status_i,
    input  logic                           start_clear_i,
    input  logic         [     IndexW-1:0] start_index_i,
    input  logic                           init_write_i,
    input  logic         [     IndexW-1:0] init_index_i,
    input  rates_t                         init_rates_i,
    input  logic                           rescale_write_i,
    input  logic         [     IndexW-1:0] rescale_index_i,
    input  rates_t                         rescale_rates_i,
    input  logic         [     IndexW-1:0] data_index_i,
    output loop_flags_t                    data_flags_o,
    output sync_arm_t                      data_sync_o,
    input  logic         [     IndexW-1:0] entry_index_i,
    output rates_t                         entry_rates_o,
    input  chan_t                          rate_rd_chan_i,
    output rates_t                         rate_rd_data_o,
    output logic                           loop_valid_o,
    output logic         [     IndexW-1:0] loop_index_o,
    output logic                           table_write_o,
    output logic                           state_write_o,
    output loop_state_t                    state_o,
    output logic         [NumChannels-1:0] lol_set_o,
    output logic                           loss_of_lock_o,
    output logic                           out_valid_o,
    output epoch_out_t                     out_o,
    output logic                           ack_valid_o,
    output epoch_ack_t                     ack_o
);

  localparam logic [EpochCountW-1:0] OpenLoopLead = EpochCountW'(2);
  localparam loop_flags_t FlagsStart = '{mode: LoopFll, default: '0};

  typedef logic [IndexW-1:0] index_t;
  typedef logic [NumChannels-1:0] mask_t;

  typedef struct packed {
    rates_t rates;
    logic [EpochCountW-1:0] first_epoch;
  } armed_t;

  // Loop stage registers
  logic                           loop_valid_q;
  index_t                         loop_index_q;
  loop_result_t                   loop_result_q;
  logic                           loop_armed_q;
  logic                           loop_open_q;
  armed_t                         loop_update_q;
  rates_t                         loop_rates_q;
  logic                           loop_overwritten_q;
  logic                           apply;
  logic                           state_update;
  logic                           closed_update;
  logic                           table_write;
  rates_t                         rates_after;

  // Open-loop updates
  logic         [NumChannels-1:0] armed_q;
  armed_t       [NumChannels-1:0] armed_update_q;
  index_t                         ol_index;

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
        end else if (start_clear_i && (start_index_i == index_t'(c))) begin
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
  // This is a flop array with a combinational read, not a RAM wrapper, because the scheduler reads
  // an entry in the same cycle as it presents the channel's job.
  rates_t [NumChannels-1:0] rate_table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_table_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (init_write_i && (init_index_i == index_t'(c))) begin
          rate_table_q[c] <= init_rates_i;
        end else if (table_write && (loop_index_q == index_t'(c))) begin
          rate_table_q[c] <= rates_after;
        end else if (rescale_write_i && (rescale_index_i == index_t'(c))) begin
          rate_table_q[c] <= rescale_rates_i;
        end
      end
    end
  end

  assign rate_rd_data_o = rate_table_q[rate_rd_chan_i[IndexW-1:0]];
  assign entry_rates_o  = rate_table_q[entry_index_i];

  // Channel flags and bit sync
  loop_flags_t [NumChannels-1:0] flags_q;
  sync_arm_t   [NumChannels-1:0] sync_q;
  index_t                        sync_index;
  logic                          sync_current;
  logic                          sync_taken;

  assign sync_index = bit_sync_i.chan[IndexW-1:0];
  assign sync_current = bit_sync_valid_i && (bit_sync_i.gen == status_i[sync_index].gen);
  assign sync_taken   = state_update && loop_result_q.sync_apply
      && (sync_q[loop_index_q] == datapath_late_i.record.sync);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      sync_q  <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (init_write_i && (init_index_i == index_t'(c))) begin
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

  assign data_flags_o = flags_q[data_index_i];
  assign data_sync_o  = sync_q[data_index_i];

  // Loop stage inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_valid_q <= 1'b0;
      loop_index_q <= '0;
    end else begin
      loop_valid_q <= datapath_valid_i;
      if (datapath_valid_i) begin
        loop_index_q <= datapath_index_i;
      end
    end
  end

  // An update written while this record was read is newer than the copy taken here, so it must
  // stay armed after the copy is applied.
  always_ff @(posedge clk_i) begin
    if (datapath_valid_i) begin
      loop_result_q      <= datapath_work_i;
      loop_armed_q       <= armed_q[datapath_index_i];
      loop_open_q        <= open_loop_i[datapath_index_i];
      loop_update_q      <= armed_update_q[datapath_index_i];
      loop_rates_q       <= rate_table_q[datapath_index_i];
      loop_overwritten_q <= ol_valid_i && (ol_index == datapath_index_i);
    end
  end

  // Loop state write-back
  // The record and the window sums come out of their delay rings in this cycle
  epoch_rec_t  loop_rec;
  loop_state_t loop_state;

  assign loop_rec = datapath_late_i.record.rec;

  always_comb begin
    loop_state                 = '0;
    loop_state.prev_i          = loop_result_q.rest.prev_i;
    loop_state.prev_q          = loop_result_q.rest.prev_q;
    loop_state.prev_valid      = loop_result_q.rest.prev_valid;
    loop_state.doppler         = loop_result_q.rest.doppler;
    loop_state.pll_count       = loop_result_q.rest.pll_count;
    loop_state.fll_count       = loop_result_q.rest.fll_count;
    loop_state.entry_epoch     = loop_result_q.rest.entry_epoch;
    loop_state.sum_early       = datapath_late_i.window.sum_early;
    loop_state.sum_late        = datapath_late_i.window.sum_late;
    loop_state.sum_i           = datapath_late_i.window.sum_i;
    loop_state.sum_q           = datapath_late_i.window.sum_q;
    loop_state.window_complete = datapath_late_i.window.window_complete;
    loop_state.cell_i          = datapath_late_i.window.cell_i;
    loop_state.cell_q          = datapath_late_i.window.cell_q;
    loop_state.cell_wide       = datapath_late_i.window.cell_wide;
    loop_state.cell_complete   = datapath_late_i.window.cell_complete;
    loop_state.grid            = datapath_late_i.window.grid;
    loop_state.last_epoch      = datapath_late_i.window.last_epoch;
  end

  // Open loop and closed-loop updates
  logic [EpochCountW-1:0] epochs_past;

  // The epoch comes from a flop, because the ring output follows mem_sleep_i and would make a
  // combinational path from that input to rescale_ready_o.
  assign epochs_past = loop_result_q.epoch - loop_update_q.first_epoch;
  assign apply = loop_valid_q && loop_open_q && loop_armed_q && !epochs_past[EpochCountW-1];
  assign state_update = loop_valid_q && !loop_open_q;
  assign closed_update = state_update && loop_result_q.update;
  assign table_write = apply || closed_update;
  assign rates_after   = apply ? loop_update_q.rates
      : closed_update ? loop_result_q.rates : loop_rates_q;

  // Loss of lock
  always_comb begin
    lol_set_o = '0;
    if (state_update && loop_result_q.loss) begin
      lol_set_o[loop_index_q] = 1'b1;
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

  assign loop_valid_o  = loop_valid_q;
  assign loop_index_o  = loop_index_q;
  assign table_write_o = table_write;
  assign state_write_o = state_update;
  assign state_o       = loop_state;
  assign out_valid_o   = out_valid_q;
  assign out_o         = out_q;
  assign ack_valid_o   = out_valid_q;
  assign ack_o         = '{chan: out_q.rec.chan, gen: out_q.rec.gen, epoch: out_q.rec.epoch};

  // Reserved
  logic unused_inputs;

  assign unused_inputs = ^{ol_i.chan, bit_sync_i.chan};

  `MSL_ASSERT(UpdateChannelInRange, ol_valid_i |-> 32'(ol_i.chan) < NumChannels, clk_i, rst_ni)
  `MSL_ASSERT(MailboxMatchesChannel, loop_valid_q |-> loop_rec.chan[IndexW-1:0] == loop_index_q,
              clk_i, rst_ni)
  `MSL_ASSERT(SyncChannelInRange, bit_sync_valid_i |-> 32'(bit_sync_i.chan) < NumChannels, clk_i,
              rst_ni)

endmodule
