// Data extraction: bit sync, bit sums, frame sync and navigation-bit records
//
// Every record from the loop engine reads its channel's state word, runs through the step
// pipeline and writes the word back, and leaves exactly OutLatency cycles after it arrived with
// its data-extraction fields. Reads take the RAM port in even cycles and write-backs in odd ones,
// so records of different channels can follow each other every other cycle.
`include "msl_assert.svh"

module msl_data
  import msl_pkg::*;
  import msl_data_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             mem_sleep_i,
    input  loop_out_write_t                                  in_i,
    input  chan_status_t    [NumChannels-1:0]                status_i,
    input  logic                                             reg_req_valid_i,
    input  unit_reg_req_t                                    reg_req_i,
    output logic                                             reg_rsp_valid_o,
    output unit_reg_rsp_t                                    reg_rsp_o,
    output logic                                             out_valid_o,
    output data_out_t                                        out_o,
    output logic                                             nav_valid_o,
    output record_t                                          nav_rec_o,
    output logic                                             bit_sync_valid_o,
    output bit_sync_t                                        bit_sync_o,
    output logic            [NumChannels-1:0][ChanDataW-1:0] chan_data_o,
    output logic                                             frame_sync_o,
    output logic                                             frame_loss_o,
    output logic            [NumChannels-1:0]                in_flight_o,
    output logic                                             busy_o
);

  localparam int unsigned OutLatency = 9;
  localparam int unsigned WriteDistance = 7;

  // Registers
  data_cfg_t            cfg;
  logic                 bit_valid;
  logic                 raw_bit;
  logic      [MagW-1:0] magnitude;

  msl_data_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(reg_req_valid_i),
      .req_i      (reg_req_i),
      .rsp_valid_o(reg_rsp_valid_o),
      .rsp_o      (reg_rsp_o),
      .cfg_o      (cfg),
      .bit_valid_i(bit_valid),
      .bit_chan_i (out_o.epoch.rec.chan),
      .raw_bit_i  (raw_bit),
      .magnitude_i(magnitude),
      .nav_valid_i(nav_valid_o)
  );

  // Port rhythm
  logic write_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_phase_q <= 1'b0;
    end else begin
      write_phase_q <= !write_phase_q;
    end
  end

  // A record that arrives in a write cycle waits here for the next read cycle
  logic       hold_valid_q;
  logic       hold_enable_q;
  epoch_out_t hold_rec_q;
  logic       read_valid;
  logic       read_early;
  logic       read_enable;
  epoch_out_t read_rec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= in_i.valid && write_phase_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_i.valid && write_phase_q) begin
      hold_enable_q <= cfg.enable;
      hold_rec_q    <= in_i.out;
    end
  end

  assign read_valid  = hold_valid_q || (in_i.valid && !write_phase_q);
  assign read_early  = !hold_valid_q;
  assign read_enable = hold_valid_q ? hold_enable_q : cfg.enable;
  assign read_rec    = hold_valid_q ? hold_rec_q : in_i.out;

  // Step pipeline
  logic      [  StateRamW-1:0] rdata;
  chan_t                       select_chan;
  logic      [NumChannels-1:0] live_q;
  logic                        done_valid;
  logic                        done_early;
  logic                        done_write;
  state_t                      done_state;
  data_out_t                   done_out;
  logic                        done_nav;
  record_t                     done_nav_rec;
  logic                        done_bit_sync;
  bit_sync_t                   done_bit_sync_rec;
  logic      [  ChanDataW-1:0] done_chan_data;
  logic                        done_frame_sync;
  logic                        done_frame_loss;
  logic                        done_bit;
  logic                        done_raw_bit;
  logic      [       MagW-1:0] done_magnitude;

  msl_data_step u_step (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_valid_i       (read_valid),
      .read_early_i       (read_early),
      .read_enable_i      (read_enable),
      .read_rec_i         (read_rec),
      .rdata_i            (rdata),
      .select_chan_o      (select_chan),
      .select_live_i      (live_q[select_chan]),
      .cfg_i              (cfg),
      .done_valid_o       (done_valid),
      .done_early_o       (done_early),
      .done_write_o       (done_write),
      .done_state_o       (done_state),
      .done_out_o         (done_out),
      .done_nav_o         (done_nav),
      .done_nav_rec_o     (done_nav_rec),
      .done_bit_sync_o    (done_bit_sync),
      .done_bit_sync_rec_o(done_bit_sync_rec),
      .done_chan_data_o   (done_chan_data),
      .done_frame_sync_o  (done_frame_sync),
      .done_frame_loss_o  (done_frame_loss),
      .done_bit_o         (done_bit),
      .done_raw_bit_o     (done_raw_bit),
      .done_magnitude_o   (done_magnitude)
  );

  // State RAM
  chan_t write_chan;
  logic  ram_read;

  assign write_chan = done_out.epoch.rec.chan;
  assign ram_read   = read_valid && read_enable;

  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(StateRamW),
      .MACRO("fakeram7_64x256")
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .ce_i   (ram_read || done_write),
      .we_i   (done_write),
      .addr_i (done_write ? write_chan : read_rec.rec.chan),
      .wdata_i(StateRamW'(done_state)),
      .rdata_o(rdata)
  );

  // Live flags
  // A channel that went idle, or any channel while extraction is off, starts afresh with its next
  // record. A write-back for a channel that has since stopped must not mark it live again.
  logic [NumChannels-1:0] idle;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      idle[c] = status_i[c].state == ChIdle;
    end
  end

  logic write_current;

  assign write_current = done_write && cfg.enable && !idle[write_chan]
      && (status_i[write_chan].gen == done_out.epoch.rec.gen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (idle[c] || !cfg.enable) begin
          live_q[c] <= 1'b0;
        end else if (write_current && (write_chan == chan_t'(c))) begin
          live_q[c] <= 1'b1;
        end
      end
    end
  end

  // Output, with records read at once held one more cycle
  logic                      delay_valid_q;
  logic                      delay_write_q;
  data_out_t                 delay_out_q;
  logic                      delay_nav_q;
  record_t                   delay_nav_rec_q;
  logic                      delay_bit_sync_q;
  bit_sync_t                 delay_bit_sync_rec_q;
  logic      [ChanDataW-1:0] delay_chan_data_q;
  logic                      delay_frame_sync_q;
  logic                      delay_frame_loss_q;
  logic                      delay_bit_q;
  logic                      delay_raw_bit_q;
  logic      [     MagW-1:0] delay_magnitude_q;
  logic                      delay_load;

  assign delay_load = done_valid && done_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q      <= 1'b0;
      delay_write_q      <= 1'b0;
      delay_nav_q        <= 1'b0;
      delay_bit_sync_q   <= 1'b0;
      delay_frame_sync_q <= 1'b0;
      delay_frame_loss_q <= 1'b0;
      delay_bit_q        <= 1'b0;
    end else begin
      delay_valid_q      <= delay_load;
      delay_write_q      <= delay_load && done_write;
      delay_nav_q        <= delay_load && done_nav;
      delay_bit_sync_q   <= delay_load && done_bit_sync;
      delay_frame_sync_q <= delay_load && done_frame_sync;
      delay_frame_loss_q <= delay_load && done_frame_loss;
      delay_bit_q        <= delay_load && done_bit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (delay_load) begin
      delay_out_q          <= done_out;
      delay_nav_rec_q      <= done_nav_rec;
      delay_bit_sync_rec_q <= done_bit_sync_rec;
      delay_chan_data_q    <= done_chan_data;
      delay_raw_bit_q      <= done_raw_bit;
      delay_magnitude_q    <= done_magnitude;
    end
  end

  logic                 take_late;
  logic                 take;
  logic                 out_write_q;
  logic [ChanDataW-1:0] out_chan_data_q;

  assign take_late = done_valid && !done_early;
  assign take      = take_late || delay_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o      <= 1'b0;
      out_write_q      <= 1'b0;
      nav_valid_o      <= 1'b0;
      bit_sync_valid_o <= 1'b0;
      frame_sync_o     <= 1'b0;
      frame_loss_o     <= 1'b0;
      bit_valid        <= 1'b0;
    end else begin
      out_valid_o      <= take;
      out_write_q      <= take_late ? done_write : delay_write_q;
      nav_valid_o      <= take_late ? done_nav : delay_nav_q;
      bit_sync_valid_o <= take_late ? done_bit_sync : delay_bit_sync_q;
      frame_sync_o     <= take_late ? done_frame_sync : delay_frame_sync_q;
      frame_loss_o     <= take_late ? done_frame_loss : delay_frame_loss_q;
      bit_valid        <= take_late ? done_bit : delay_bit_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      out_o           <= take_late ? done_out : delay_out_q;
      nav_rec_o       <= take_late ? done_nav_rec : delay_nav_rec_q;
      bit_sync_o      <= take_late ? done_bit_sync_rec : delay_bit_sync_rec_q;
      out_chan_data_q <= take_late ? done_chan_data : delay_chan_data_q;
      raw_bit         <= take_late ? done_raw_bit : delay_raw_bit_q;
      magnitude       <= take_late ? done_magnitude : delay_magnitude_q;
    end
  end

  // Channels with a record between in_i.out and out_o
  logic [NumChannels-1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (in_i.valid && (in_i.out.rec.chan == chan_t'(c))) begin
          in_flight_q[c] <= 1'b1;
        end else if (out_valid_o && (out_o.epoch.rec.chan == chan_t'(c))) begin
          in_flight_q[c] <= 1'b0;
        end
      end
    end
  end

  assign in_flight_o = in_flight_q;

  // Channel data status
  chan_t                                  out_chan;
  logic  [NumChannels-1:0][ChanDataW-1:0] chan_data_q;

  assign out_chan = out_o.epoch.rec.chan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_data_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (idle[c] || !cfg.enable) begin
          chan_data_q[c] <= '0;
        end else if (out_valid_o && out_write_q && (out_chan == chan_t'(c))
            && (status_i[c].gen == out_o.epoch.rec.gen)) begin
          chan_data_q[c] <= out_chan_data_q;
        end
      end
    end
  end

  assign chan_data_o = chan_data_q;

  // Work inside the unit
  // A channel that went idle must have its live flag and data status cleared even when no
  // record follows, so a stale flag keeps the clock running as well.
  logic [NumChannels-1:0] stale;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      stale[c] = (idle[c] || !cfg.enable) && (live_q[c] || (chan_data_q[c] != '0));
    end
  end

  assign busy_o = (in_flight_q != '0) || hold_valid_q || done_valid || delay_valid_q
      || out_valid_o || reg_rsp_valid_o || (stale != '0);

  // Assertions
  // Seven cycles from read to write-back leave no room for a second record of one channel, which
  // the loop engine never sends that close.
  localparam int unsigned Recent = WriteDistance;

  logic  [Recent-1:0] recent_valid_q;
  chan_t              recent_chan_q  [Recent];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
    end else begin
      recent_valid_q <= {recent_valid_q[Recent-2:0], in_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    recent_chan_q[0] <= in_i.out.rec.chan;
    for (int i = 1; i < Recent; i++) begin
      recent_chan_q[i] <= recent_chan_q[i-1];
    end
  end

  logic [Recent-1:0] recent_same;

  always_comb begin
    for (int i = 0; i < Recent; i++) begin
      recent_same[i] = recent_valid_q[i] && (recent_chan_q[i] == in_i.out.rec.chan);
    end
  end

  logic report_of_record;

  assign report_of_record = (bit_sync_o.chan == out_o.epoch.rec.chan)
      && (bit_sync_o.epoch == out_o.epoch.rec.epoch);

  `MSL_ASSERT(RecordsApart, in_i.valid |-> !hold_valid_q && !recent_valid_q[0], clk_i, rst_ni)
  `MSL_ASSERT(OneRecordPerChannel, in_i.valid |-> recent_same == '0, clk_i, rst_ni)
  `MSL_ASSERT(ReadInReadCycle, read_valid |-> !write_phase_q, clk_i, rst_ni)
  `MSL_ASSERT(WriteInWriteCycle, done_valid |-> write_phase_q, clk_i, rst_ni)
  `MSL_ASSERT(FixedLatency, in_i.valid |-> ##OutLatency out_valid_o, clk_i, rst_ni)
  `MSL_ASSERT(OutputInOrder, take_late |-> !delay_valid_q, clk_i, rst_ni)
  `MSL_ASSERT(StrobesWithRecord,
              (nav_valid_o || bit_sync_valid_o || frame_sync_o || frame_loss_o) |-> out_valid_o,
              clk_i, rst_ni)
  `MSL_ASSERT(ReportOfRecord, bit_sync_valid_o |-> report_of_record, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(StrobesKnown, {in_i.valid, reg_req_valid_i}, clk_i, rst_ni)

endmodule
