// Loop stage of the loop engine: rate table, open-loop flags, channel RAM and record out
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
    input  logic                           mem_sleep_i,
    input  logic                           read_valid_i,
    input  logic         [     IndexW-1:0] read_index_i,
    input  logic                           late_valid_i,
    input  logic         [     IndexW-1:0] late_index_i,
    input  logic                           datapath_valid_i,
    input  logic         [     IndexW-1:0] datapath_index_i,
    input  loop_result_t                   datapath_work_i,
    input  loop_late_t                     datapath_late_i,
    input  logic                           ol_valid_i,
    input  ol_update_t                     ol_i,
    input  logic                           open_loop_valid_i,
    input  chan_t                          open_loop_chan_i,
    input  logic                           open_loop_i,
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
    output logic                           data_open_o,
    output loop_flags_t                    data_flags_o,
    output sync_arm_t                      data_sync_o,
    input  logic                           entry_read_i,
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
    output epoch_ack_t                     ack_o,
    output logic                           busy_o
);

  localparam logic [EpochCountW-1:0] OpenLoopLead = EpochCountW'(2);

  typedef logic [IndexW-1:0] index_t;

  // Loop stage registers
  logic                            loop_valid_q;
  index_t                          loop_index_q;
  loop_result_t                    loop_result_q;
  logic                            loop_armed_q;
  logic                            loop_open_q;
  armed_update_t                   loop_update_q;
  rates_t                          loop_rates_q;
  logic                            loop_overwritten_q;
  logic                            apply;
  logic                            state_update;
  logic                            closed_update;
  logic                            table_write;
  rates_t                          rates_after;

  // Open-loop updates
  logic          [NumChannels-1:0] armed_q;
  index_t                          ol_index;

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

  // Open-loop flags
  logic   [NumChannels-1:0] open_q;
  index_t                   open_index;

  assign open_index = open_loop_chan_i[IndexW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (open_loop_valid_i) begin
      open_q[open_index] <= open_loop_i;
    end
  end

  assign data_open_o = open_q[data_index_i];

  // Rate table
  // This is a flop array with a combinational read, not a RAM wrapper, because the scheduler reads
  // an entry in the same cycle as it presents the channel's job. The array has one write port. A
  // start or rescale that finds it taken waits in its own register, which every read takes ahead
  // of the array, and a newer write of the same channel cancels it.
  rates_t [NumChannels-1:0] rate_table_q;
  logic                     init_held_q;
  index_t                   init_held_index_q;
  rates_t                   init_held_rates_q;
  logic                     rescale_held_q;
  index_t                   rescale_held_index_q;
  rates_t                   rescale_held_rates_q;
  logic                     init_wait;
  index_t                   init_wait_index;
  rates_t                   init_wait_rates;
  logic                     rescale_wait;
  index_t                   rescale_wait_index;
  rates_t                   rescale_wait_rates;
  logic                     port_write;
  index_t                   port_index;
  rates_t                   port_rates;

  function automatic rates_t table_entry(index_t index);
    if (init_held_q && (init_held_index_q == index)) begin
      return init_held_rates_q;
    end
    if (rescale_held_q && (rescale_held_index_q == index)) begin
      return rescale_held_rates_q;
    end
    return rate_table_q[index];
  endfunction

  always_comb begin
    init_wait = init_write_i || (init_held_q
        && !(rescale_write_i && (rescale_index_i == init_held_index_q))
        && !(table_write && (loop_index_q == init_held_index_q)));
    init_wait_index = init_write_i ? init_index_i : init_held_index_q;
    init_wait_rates = init_write_i ? init_rates_i : init_held_rates_q;
    rescale_wait = rescale_write_i || (rescale_held_q
        && !(init_write_i && (init_index_i == rescale_held_index_q))
        && !(table_write && (loop_index_q == rescale_held_index_q)));
    rescale_wait_index = rescale_write_i ? rescale_index_i : rescale_held_index_q;
    rescale_wait_rates = rescale_write_i ? rescale_rates_i : rescale_held_rates_q;

    port_write = table_write || init_wait || rescale_wait;
    port_index = rescale_wait_index;
    port_rates = rescale_wait_rates;
    if (table_write) begin
      port_index = loop_index_q;
      port_rates = rates_after;
    end else if (init_wait) begin
      port_index = init_wait_index;
      port_rates = init_wait_rates;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_table_q   <= '0;
      init_held_q    <= 1'b0;
      rescale_held_q <= 1'b0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (port_write && (port_index == index_t'(c))) begin
          rate_table_q[c] <= port_rates;
        end
      end
      init_held_q    <= init_wait && table_write;
      rescale_held_q <= rescale_wait && (table_write || init_wait);
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_wait) begin
      init_held_index_q <= init_wait_index;
      init_held_rates_q <= init_wait_rates;
    end
    if (rescale_wait) begin
      rescale_held_index_q <= rescale_wait_index;
      rescale_held_rates_q <= rescale_wait_rates;
    end
  end

  // Table reads
  // The rescale's entry read and the loop stage's read share one multiplexer. The loop stage reads
  // two cycles before its record arrives, or one when the rescale has the read, and the entry then
  // follows every write to that channel.
  logic   rates_read;
  logic   rates_defer_q;
  index_t rates_defer_index_q;
  index_t rates_read_index;
  index_t shared_index;
  rates_t shared_entry;
  index_t rates_view_index_q;
  index_t rates_view_index;
  rates_t rates_view_q;
  rates_t rates_view;

  assign rates_read       = (late_valid_i && !entry_read_i) || rates_defer_q;
  assign rates_read_index = rates_defer_q ? rates_defer_index_q : late_index_i;
  assign shared_index     = entry_read_i ? entry_index_i : rates_read_index;
  assign shared_entry     = table_entry(shared_index);
  assign rates_view_index = rates_read ? rates_read_index : rates_view_index_q;

  always_comb begin
    rates_view = rates_read ? shared_entry : rates_view_q;
    if (init_write_i && (init_index_i == rates_view_index)) begin
      rates_view = init_rates_i;
    end else if (table_write && (loop_index_q == rates_view_index)) begin
      rates_view = rates_after;
    end else if (rescale_write_i && (rescale_index_i == rates_view_index)) begin
      rates_view = rescale_rates_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rates_defer_q       <= 1'b0;
      rates_defer_index_q <= '0;
      rates_view_index_q  <= '0;
    end else begin
      rates_defer_q <= late_valid_i && entry_read_i;
      if (late_valid_i) begin
        rates_defer_index_q <= late_index_i;
      end
      rates_view_index_q <= rates_view_index;
    end
  end

  always_ff @(posedge clk_i) begin
    rates_view_q <= rates_view;
  end

  assign rate_rd_data_o = table_entry(rate_rd_chan_i[IndexW-1:0]);
  assign entry_rates_o  = shared_entry;

  // Channel flags and bit sync
  // The armed flags of bit-sync reports stay in flops, the rest of each report goes into the
  // channel RAM.
  logic          [NumChannels-1:0] sync_armed_q;
  index_t                          sync_index;
  logic                            sync_current;
  logic                            sync_write;
  logic                            sync_taken;
  sync_arm_t                       sync_stored;
  loop_flags_t                     data_flags;
  sync_report_t                    data_sync;
  armed_update_t                   late_update;
  sync_report_t                    late_sync;
  logic                            chan_busy;

  assign sync_index = bit_sync_i.chan[IndexW-1:0];
  assign sync_current = bit_sync_valid_i && (bit_sync_i.gen == status_i[sync_index].gen);
  assign sync_write = sync_current && !(init_write_i && (init_index_i == sync_index));
  assign sync_stored = '{
          armed: sync_armed_q[loop_index_q],
          epoch: late_sync.epoch,
          edge_pos: late_sync.edge_pos
      };
  assign sync_taken = state_update && loop_result_q.sync_apply
      && (sync_stored == datapath_late_i.record.sync);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_armed_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (init_write_i && (init_index_i == index_t'(c))) begin
          sync_armed_q[c] <= 1'b0;
        end else if (sync_current && (sync_index == index_t'(c))) begin
          sync_armed_q[c] <= 1'b1;
        end else if (sync_taken && (loop_index_q == index_t'(c))) begin
          sync_armed_q[c] <= 1'b0;
        end
      end
    end
  end

  msl_loop_chan #(
      .NumChannels(NumChannels)
  ) u_chan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mem_sleep_i   (mem_sleep_i),
      .update_write_i(ol_valid_i),
      .update_index_i(ol_index),
      .update_i      ('{rates: ol_i.rates, first_epoch: ol_i.epoch - OpenLoopLead}),
      .sync_write_i  (sync_write),
      .sync_index_i  (sync_index),
      .sync_i        ('{epoch: bit_sync_i.epoch, edge_pos: bit_sync_i.edge_pos}),
      .flags_write_i (state_update),
      .flags_index_i (loop_index_q),
      .flags_i       (loop_result_q.flags_next),
      .init_write_i  (init_write_i),
      .init_index_i  (init_index_i),
      .read_valid_i  (read_valid_i),
      .read_index_i  (read_index_i),
      .data_flags_o  (data_flags),
      .data_sync_o   (data_sync),
      .late_valid_i  (late_valid_i),
      .late_index_i  (late_index_i),
      .late_update_o (late_update),
      .late_sync_o   (late_sync),
      .busy_o        (chan_busy)
  );

  assign busy_o = chan_busy || init_held_q || rescale_held_q;
  assign data_flags_o = data_flags;
  assign data_sync_o = '{
          armed: sync_armed_q[data_index_i],
          epoch: data_sync.epoch,
          edge_pos: data_sync.edge_pos
      };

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
      loop_open_q        <= open_q[datapath_index_i];
      loop_update_q      <= late_update;
      loop_rates_q       <= rates_view_q;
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

  assign unused_inputs = ^{ol_i.chan, bit_sync_i.chan, open_loop_chan_i};

  `MSL_ASSERT(UpdateChannelInRange, ol_valid_i |-> 32'(ol_i.chan) < NumChannels, clk_i, rst_ni)
  `MSL_ASSERT(MailboxMatchesChannel, loop_valid_q |-> loop_rec.chan[IndexW-1:0] == loop_index_q,
              clk_i, rst_ni)
  `MSL_ASSERT(OpenChannelInRange, open_loop_valid_i |-> 32'(open_loop_chan_i) < NumChannels, clk_i,
              rst_ni)
  `MSL_ASSERT(RatesReadAhead, datapath_valid_i |-> $past(late_valid_i, RatesReadLead), clk_i,
              rst_ni)
  `MSL_ASSERT(TableReadsApart, !(rates_defer_q && entry_read_i), clk_i, rst_ni)
  `MSL_ASSERT(HeldWritesDrain,
              !(init_write_i && init_held_q) && !(rescale_write_i && rescale_held_q), clk_i, rst_ni)
  `MSL_ASSERT(SyncChannelInRange, bit_sync_valid_i |-> 32'(bit_sync_i.chan) < NumChannels, clk_i,
              rst_ni)

endmodule
