// Unit testbench for msl_data, with the DMA writer's ring 2 buffer behind it held full
`timescale 1ns / 1ps

module tb_msl_data;
  import msl_pkg::*;
  import msl_host_pkg::*;

  import "DPI-C" function void tb_seed(int seed);
  import "DPI-C" function void tb_limit(int records);
  import "DPI-C" function int tb_next(
    output int a0,
    output int a1,
    output int a2,
    output int a3,
    output int a4,
    output int a5,
    output int a6
  );
  import "DPI-C" function void tb_reg_response(
    int write,
    int addr,
    int wdata,
    int error,
    int rdata
  );
  import "DPI-C" function void tb_out(
    int     chan,
    int     gen,
    int     epoch,
    int     bit_sync,
    int     frame_sync,
    int     inverted,
    int     bit_count,
    int     bit_epoch,
    int     tow,
    int     nav,
    longint nav0,
    longint nav1,
    longint nav2,
    int     report,
    int     report_chan,
    int     report_gen,
    int     report_epoch,
    int     report_edge,
    int     sync_event,
    int     loss_event
  );
  import "DPI-C" function void tb_chan_data_after(
    int chan,
    int value
  );
  import "DPI-C" function void tb_chan_data_idle(
    int chan,
    int value
  );
  import "DPI-C" function int tb_final(int drops);
  import "DPI-C" function void tb_reset();
  import "DPI-C" function void tb_fail(string what);
  import "DPI-C" function void tb_pass();

  localparam int unsigned Latency = 9;
  localparam int unsigned DefaultRecords = 600_000;
  localparam int unsigned TimeoutCycles = 20_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic                                 in_valid;
  epoch_out_t                           in_rec;
  chan_status_t  [NumChannels-1:0]      status;
  logic                                 req_valid;
  unit_reg_req_t                        req;
  logic                                 rsp_valid;
  unit_reg_rsp_t                        rsp;
  logic                                 out_valid;
  data_out_t                            out;
  logic                                 nav_valid;
  record_t                              nav_rec;
  logic                                 bit_sync_valid;
  bit_sync_t                            bit_sync;
  logic          [NumChannels-1:0][7:0] chan_data;
  logic                                 frame_sync;
  logic                                 frame_loss;
  logic          [NumChannels-1:0]      in_flight;

  logic                                 data_busy;
  logic                                 dma_busy;

  msl_data u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .mem_sleep_i     (1'b0),
      .in_i            ('{valid: in_valid, out: in_rec}),
      .status_i        (status),
      .reg_req_valid_i (req_valid),
      .reg_req_i       (req),
      .reg_rsp_valid_o (rsp_valid),
      .reg_rsp_o       (rsp),
      .out_valid_o     (out_valid),
      .out_o           (out),
      .nav_valid_o     (nav_valid),
      .nav_rec_o       (nav_rec),
      .bit_sync_valid_o(bit_sync_valid),
      .bit_sync_o      (bit_sync),
      .chan_data_o     (chan_data),
      .frame_sync_o    (frame_sync),
      .frame_loss_o    (frame_loss),
      .in_flight_o     (in_flight),
      .busy_o          (data_busy)
  );

  // Ring 2 behind a master port that never takes an address, so its buffer fills and stays full
  msl_host_pkg::dma_ring_ctrl_t   ring_ctrl;
  msl_host_pkg::dma_ring_status_t ring_status;

  always_comb begin
    ring_ctrl           = '0;
    ring_ctrl.enable    = 3'b100;
    ring_ctrl.size_log2 = {5'd4, 5'd4, 5'd4};
  end
  logic [    AxiIdW-1:0] awid;
  logic [  AxiAddrW-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  awvalid;
  logic [  AxiDataW-1:0] wdata;
  logic [AxiDataW/8-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  bready;

  // Navigation records reach the writer at most once per 8 cycles in the chip, because the loop
  // engine grants one channel per 8-cycle slot. This bench drives data extraction at its own
  // two-cycle limit, so a queue spaces the records out to keep the writer's input rule.
  localparam int unsigned NavSpacing = 8;

  record_t     nav_queue    [$];
  logic        spaced_valid;
  record_t     spaced_rec;
  int unsigned since_spaced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nav_queue.delete();
      spaced_valid <= 1'b0;
      spaced_rec   <= '0;
      since_spaced <= NavSpacing;
    end else begin
      automatic bit send = (nav_queue.size() > 0) && (since_spaced >= NavSpacing - 1);
      if (nav_valid) nav_queue.push_back(nav_rec);
      spaced_valid <= send;
      if (send) begin
        spaced_rec   <= nav_queue.pop_front();
        since_spaced <= 0;
      end else if (since_spaced < NavSpacing) begin
        since_spaced <= since_spaced + 1;
      end
    end
  end

  msl_dma_writer u_dma (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .epoch_valid_i  (1'b0),
      .epoch_rec_i    ('0),
      .meas_valid_i   (1'b0),
      .meas_rec_i     ('0),
      .nav_valid_i    (spaced_valid),
      .nav_rec_i      (spaced_rec),
      .ring_ctrl_i    (ring_ctrl),
      .ring_status_o  (ring_status),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (1'b0),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (bready),
      .busy_o         (dma_busy)
  );

  // Records in flight, for the pass-through and latency checks
  epoch_out_t      sent_rec               [$];
  longint unsigned sent_cycle             [$];
  longint unsigned cycle = 0;
  logic            check_chan_data = 1'b0;
  chan_t           check_chan;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    // A record sampled at the last edge marks its channel from this edge on
    if (rst_n && $past(in_valid) && $past(rst_n)) begin
      if (!in_flight[$past(in_rec.rec.chan)]) tb_fail("record not marked in flight");
    end
    if (rst_n && check_chan_data) begin
      tb_chan_data_after(int'(check_chan), int'(chan_data[check_chan]));
    end
    check_chan_data <= rst_n && out_valid;
    check_chan      <= out.epoch.rec.chan;
    if (rst_n && out_valid) begin
      if (sent_rec.size() == 0) begin
        tb_fail("record out with none sent");
      end else begin
        epoch_out_t      first;
        longint unsigned first_cycle;
        first       = sent_rec.pop_front();
        first_cycle = sent_cycle.pop_front();
        if (out.epoch !== first) tb_fail("record changed on its way");
        else tb_pass();
        // The record was driven one cycle before the edge that sampled it
        if (cycle - first_cycle != longint'(Latency + 1)) tb_fail("latency");
        else tb_pass();
      end
      tb_out(int'(out.epoch.rec.chan), int'(out.epoch.rec.gen), int'(out.epoch.rec.epoch),
             int'(out.data.bit_sync), int'(out.data.frame_sync), int'(out.data.inverted),
             int'(out.data.bit_count), int'(out.data.bit_epoch), int'(out.data.tow),
             int'(nav_valid), longint'(nav_rec[63:0]), longint'(nav_rec[127:64]),
             longint'(nav_rec[191:128]), int'(bit_sync_valid), int'(bit_sync.chan),
             int'(bit_sync.gen), int'(bit_sync.epoch), int'(bit_sync.edge_pos), int'(frame_sync),
             int'(frame_loss));
      if (nav_valid && nav_rec[511:192] != '0) tb_fail("nav record beats 3 to 7 not zero");
    end else if (rst_n && (nav_valid || bit_sync_valid || frame_sync || frame_loss)) begin
      tb_fail("strobe without a record");
    end
  end

  task automatic drive_record(int c, int g, int epoch, int prompt, int lock, int mode);
    epoch_out_t value;
    value = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    value.rec.chan = chan_t'(c);
    value.rec.gen = gen_t'(g);
    value.rec.epoch = 16'(epoch);
    value.rec.acc.prompt.i = AccW'(prompt);
    value.loop.lock = lock[0];
    value.loop.mode = loop_mode_e'(mode);
    in_valid <= 1'b1;
    in_rec   <= value;
    sent_rec.push_back(value);
    sent_cycle.push_back(cycle);
    @(posedge clk);
    in_valid <= 1'b0;
  endtask

  task automatic register_access(int write, int addr, int wdata);
    req_valid <= 1'b1;
    req       <= '{write: write[0], addr: AxilAddrW'(addr), wdata: wdata};
    @(posedge clk);
    req_valid <= 1'b0;
    for (int i = 0; i < 16; i++) begin
      @(posedge clk);
      if (rsp_valid) begin
        tb_reg_response(write, addr, wdata, int'(rsp.error), int'(rsp.rdata));
        return;
      end
    end
    tb_fail("no register response");
  endtask

  initial begin
    int unsigned seed;
    int unsigned records;
    int          kind;
    int a0, a1, a2, a3, a4, a5, a6;
    int result;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("records=%d", records)) records = DefaultRecords;
    tb_seed(int'(seed));
    tb_limit(int'(records));
    in_valid  = 1'b0;
    in_rec    = '0;
    req_valid = 1'b0;
    req       = '0;
    for (int c = 0; c < NumChannels; c++) begin
      status[c] = '{
          state: ChIdle,
          gen: '0,
          cause: StopNone,
          refused: 1'b0,
          spacing_refused: 1'b0
      };
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    forever begin
      kind = tb_next(a0, a1, a2, a3, a4, a5, a6);
      if (kind == 0) begin
        repeat (a6 - 1) @(posedge clk);
        drive_record(a0, a1, a2, a3, a4, a5);
      end else if (kind == 1) begin
        status[a0].state <= chan_state_e'(a1);
        status[a0].gen   <= gen_t'(a2);
        @(posedge clk);
      end else if (kind == 2) begin
        register_access(a0, a1, a2);
      end else if (kind == 5) begin
        // Reset with records in flight; the first access comes in the first cycle after it
        rst_n <= 1'b0;
        @(posedge clk);
        tb_reset();
        sent_rec.delete();
        sent_cycle.delete();
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        register_access(0, 32'h0600, 0);
      end else if (kind == 3) begin
        repeat (a0) @(posedge clk);
        if (in_flight != '0) tb_fail("a channel in flight with the pipeline empty");
        else tb_pass();
        for (int c = 0; c < NumChannels; c++) begin
          tb_chan_data_idle(c, int'(chan_data[c]));
        end
      end else begin
        break;
      end
      if (cycle > TimeoutCycles) begin
        tb_fail("time-out");
        break;
      end
    end

    wait (nav_queue.size() == 0);
    repeat (20) @(posedge clk);
    result = tb_final(int'(ring_status.drops[RingNav]));
    if (result == 0) $display("PASS seed %0d", seed);
    $finish;
  end

  // The writer's AW never completes, so only the first record of ring 2 leaves the buffer
  logic unused_master;

  assign unused_master = ^{
      ring_status.write_index, ring_status.halted, ring_status.resp, ring_status.busy, ring_status.full, ring_status.error, awid, awaddr,
      awlen, awsize, awburst, awlock, awcache, awprot, awvalid, wdata, wstrb, wlast, wvalid, bready
  };

endmodule
