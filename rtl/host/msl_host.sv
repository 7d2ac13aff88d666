// AXI4-Lite register port of the baseband.
// One request is handled at a time: the address is captured, decoded in the next
// cycle, and then applied or read through a registered mux. Channel window accesses
// wait for the answer of the window RAM, which also brings the start and open-loop
// fields, code memory accesses wait for the lane's acknowledge, and unit accesses wait
// for the unit's response strobe. An acquisition hand-off is taken between requests
// and runs the CH_CMD start sequence on the window it wrote.
// The front runs on its own gate, opened in the cycle a valid arrives and held until the
// response has been taken, and every ready it drives is qualified by that gate. The window
// RAM's port has a gate of its own, which the scheduler's settings reads also open.
`include "msl_assert.svh"

module msl_host
  import msl_pkg::*;
  import msl_host_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 test_mode_i,
    input  logic                                                 force_clocks_i,
    // Clock of the channel windows
    output logic                                                 chan_clk_req_o,
    input  logic                                                 chan_clk_en_i,
    // AXI4-Lite slave
    input  logic           [   AxilAddrW-1:0]                    s_axil_awaddr_i,
    input  logic           [             2:0]                    s_axil_awprot_i,
    input  logic                                                 s_axil_awvalid_i,
    output logic                                                 s_axil_awready_o,
    input  logic           [   AxilDataW-1:0]                    s_axil_wdata_i,
    input  logic           [ AxilDataW/8-1:0]                    s_axil_wstrb_i,
    input  logic                                                 s_axil_wvalid_i,
    output logic                                                 s_axil_wready_o,
    output logic           [             1:0]                    s_axil_bresp_o,
    output logic                                                 s_axil_bvalid_o,
    input  logic                                                 s_axil_bready_i,
    input  logic           [   AxilAddrW-1:0]                    s_axil_araddr_i,
    input  logic           [             2:0]                    s_axil_arprot_i,
    input  logic                                                 s_axil_arvalid_i,
    output logic                                                 s_axil_arready_o,
    output logic           [   AxilDataW-1:0]                    s_axil_rdata_o,
    output logic           [             1:0]                    s_axil_rresp_o,
    output logic                                                 s_axil_rvalid_o,
    input  logic                                                 s_axil_rready_i,
    output logic                                                 irq_o,
    // front end, stream monitor and AGC
    output fe_cfg_t                                              fe_cfg_o,
    output logic                                                 fe_enable_o,
    output logic           [            31:0]                    rate_k_o,
    output logic           [            31:0]                    stall_limit_o,
    output logic           [            15:0]                    agc_window_o,
    output logic                                                 agc_restart_o,
    output logic                                                 stream_clear_o,
    input  logic                                                 stream_break_i,
    input  logic                                                 break_i,
    input  logic                                                 clearing_i,
    input  logic           [            31:0]                    lost_count_i,
    input  sample_index_t                                        sample_index_i,
    input  agc_stats_t                                           agc_stats_i,
    input  logic           [            31:0]                    agc_seq_i,
    input  logic                                                 agc_done_i,
    // code generator and channels
    output code_gen_cfg_t                                        code_gen_cfg_o,
    output logic                                                 open_loop_valid_o,
    output chan_t                                                open_loop_chan_o,
    output logic                                                 open_loop_o,
    input  logic                                                 set_rd_valid_i,
    input  chan_t                                                set_rd_chan_i,
    output chan_settings_t                                       set_rd_data_o,
    output logic                                                 start_valid_o,
    input  logic                                                 start_ready_i,
    input  logic                                                 start_done_i,
    output loop_start_t                                          start_o,
    output logic                                                 stop_valid_o,
    output chan_t                                                stop_chan_o,
    output logic                                                 ol_valid_o,
    output ol_update_t                                           ol_o,
    input  chan_status_t   [ NumChannels-1:0]                    chan_status_i,
    input  logic           [ NumChannels-1:0]                    chan_active_i,
    input  logic           [ NumChannels-1:0]                    chan_stopped_i,
    input  logic                                                 refused_i,
    input  logic                                                 ack_valid_i,
    input  epoch_ack_t                                           ack_i,
    input  logic                                                 lane_enable_i,
    input  logic           [ NumChannels-1:0][    ChanDataW-1:0] chan_data_i,
    // unit events
    input  logic                                                 acq_done_i,
    input  logic                                                 loss_of_lock_i,
    input  logic                                                 frame_sync_i,
    input  logic                                                 frame_loss_i,
    // rate switch and power control
    input  logic                                                 rs_armed_i,
    input  logic                                                 rs_commit_i,
    input  logic           [            31:0]                    rs_rate_k_i,
    input  logic           [            31:0]                    rs_period_int_i,
    input  logic           [            15:0]                    rs_period_frac_i,
    input  logic                                                 rs_irq_i,
    input  logic                                                 wake_irq_i,
    output logic                                                 mem_wake_req_o,
    input  logic                                                 mem_awake_i,
    // acquisition hand-off
    input  logic                                                 acq_handoff_valid_i,
    output logic                                                 acq_handoff_ready_o,
    input  acq_handoff_t                                         acq_handoff_i,
    output logic                                                 acq_handoff_done_o,
    output logic                                                 acq_handoff_refused_o,
    // unit register ports
    output logic           [ NumRegUnits-1:0]                    unit_req_valid_o,
    output unit_reg_req_t                                        unit_req_o,
    input  logic           [ NumRegUnits-1:0]                    unit_rsp_valid_i,
    input  unit_reg_rsp_t  [ NumRegUnits-1:0]                    unit_rsp_i,
    // measurements
    output meas_cfg_t                                            meas_cfg_o,
    output logic                                                 meas_enable_set_o,
    input  sample_index_t                                        meas_next_i,
    input  logic           [            15:0]                    meas_done_seq_i,
    input  logic           [             6:0]                    meas_done_count_i,
    input  logic                                                 meas_done_i,
    // code memory window
    output logic                                                 cm_req_o,
    output logic                                                 cm_we_o,
    output logic           [CodeMemAddrW-1:0]                    cm_addr_o,
    output logic           [CodeMemWordW-1:0]                    cm_wdata_o,
    input  logic                                                 cm_ack_i,
    input  logic           [CodeMemWordW-1:0]                    cm_rdata_i,
    // record rings
    output logic           [ NumDmaRings-1:0]                    ring_enable_o,
    output logic           [ NumDmaRings-1:0][     AxiAddrW-1:0] ring_base_o,
    output logic           [ NumDmaRings-1:0][RingSizeLog2W-1:0] ring_size_log2_o,
    output logic           [ NumDmaRings-1:0][             31:0] ring_read_index_o,
    output logic           [ NumDmaRings-1:0]                    ring_sync_o,
    output logic           [ NumDmaRings-1:0]                    ring_restart_o,
    output logic           [ NumDmaRings-1:0]                    ring_drops_clear_o,
    input  logic           [ NumDmaRings-1:0][             31:0] ring_write_index_i,
    input  logic           [ NumDmaRings-1:0][             31:0] ring_drops_i,
    input  logic           [ NumDmaRings-1:0]                    ring_halted_i,
    input  logic           [ NumDmaRings-1:0][              1:0] ring_resp_i,
    input  logic                                                 ring_full_i,
    input  logic                                                 ring_error_i
);

  localparam int unsigned StateW = 5;
  localparam logic [StateW-1:0] StIdle = 5'd0;
  localparam logic [StateW-1:0] StAcceptWrite = 5'd1;
  localparam logic [StateW-1:0] StAcceptRead = 5'd2;
  localparam logic [StateW-1:0] StDecode = 5'd3;
  localparam logic [StateW-1:0] StApply = 5'd4;
  localparam logic [StateW-1:0] StGather = 5'd5;
  localparam logic [StateW-1:0] StStart = 5'd6;
  localparam logic [StateW-1:0] StCodeMem = 5'd7;
  localparam logic [StateW-1:0] StReadLaunch = 5'd8;
  localparam logic [StateW-1:0] StReadWait = 5'd9;
  localparam logic [StateW-1:0] StReadOut = 5'd10;
  localparam logic [StateW-1:0] StWriteResp = 5'd11;
  localparam logic [StateW-1:0] StReadResp = 5'd12;
  localparam logic [StateW-1:0] StStartWait = 5'd13;
  localparam logic [StateW-1:0] StUnitWait = 5'd14;
  localparam logic [StateW-1:0] StHandoff = 5'd15;
  localparam logic [StateW-1:0] StHandoffWait = 5'd16;

  localparam int unsigned KindW = 3;
  localparam logic [KindW-1:0] KindNone = 3'd0;
  localparam logic [KindW-1:0] KindGlobal = 3'd1;
  localparam logic [KindW-1:0] KindRing = 3'd2;
  localparam logic [KindW-1:0] KindChan = 3'd3;
  localparam logic [KindW-1:0] KindCodeMem = 3'd4;
  localparam logic [KindW-1:0] KindUnit = 3'd5;

  localparam logic [AxilDataW/8-1:0] FullStrobe = '1;
  localparam int unsigned RingIndexW = $clog2(NumDmaRings + 1);

  logic [     StateW-1:0] state_q;
  logic                   armed_q;
  logic                   last_write_q;
  logic                   awready_q;
  logic                   wready_q;
  logic                   arready_q;
  logic                   bvalid_q;
  logic                   rvalid_q;
  logic [            1:0] bresp_q;
  logic [            1:0] rresp_q;
  logic [  AxilDataW-1:0] rdata_q;

  // Captured request
  logic [  AxilAddrW-1:0] addr_q;
  logic [  AxilDataW-1:0] wdata_q;
  logic [AxilDataW/8-1:0] wstrb_q;
  logic                   is_write_q;

  // Front clock
  // Open from the cycle a valid or a hand-off arrives until the response has been taken, and for
  // the edge that ends each one-cycle strobe
  logic                   front_busy;
  logic                   front_req;
  logic                   front_en;
  logic                   front_clk;

  assign front_en = front_req || force_clocks_i || !rst_ni;

  msl_clock_gate u_front_clock_gate (
      .clk_i      (clk_i),
      .en_i       (front_en),
      .test_mode_i(test_mode_i),
      .clk_o      (front_clk)
  );

  // Address fields
  chan_t                          addr_chan;
  chan_field_t                    addr_field;
  logic        [  RingIndexW-1:0] addr_ring;
  logic        [    RingRegW-1:0] addr_ring_reg;
  logic        [CodeMemAddrW-1:0] addr_word;
  logic                           addr_high_half;

  assign addr_chan      = addr_q[ChanStrideW+:ChanW];
  assign addr_field     = addr_q[2+:ChanFieldW];
  assign addr_ring      = addr_q[RingStrideW+:RingIndexW];
  assign addr_ring_reg  = addr_q[2+:RingRegW];
  assign addr_word      = addr_q[3+:CodeMemAddrW];
  assign addr_high_half = addr_q[2];

  // Address bits 1:0 are ignored and captured as zero
  logic unused_byte_addr;

  assign unused_byte_addr = ^{s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // Address decode
  logic      [KindW-1:0] dec_kind;
  logic                  dec_read_only;
  logic                  dec_static;
  reg_unit_e             dec_unit;

  assign dec_unit = reg_unit_of(addr_q);

  always_comb begin
    dec_kind      = KindNone;
    dec_read_only = 1'b0;
    dec_static    = 1'b0;
    if (dec_unit != UnitNone) begin
      dec_kind = KindUnit;
    end else if (addr_q[AxilAddrW-1:RingStrideW+RingIndexW] ==
          RingBlockBase[AxilAddrW-1:RingStrideW+RingIndexW]) begin
      if ((32'(addr_ring) < NumDmaRings) && (addr_ring_reg <= RingStatus)) begin
        dec_kind      = KindRing;
        dec_read_only = (addr_ring_reg == RingWriteIndex);
      end
    end else if (addr_q[AxilAddrW-1:ChanStrideW+ChanW] ==
                   ChanWindowBase[AxilAddrW-1:ChanStrideW+ChanW]) begin
      dec_kind      = KindChan;
      dec_read_only = addr_field inside {ChStatus, ChEpoch, ChData};
      dec_static    = addr_field inside {ChCfg, ChSeeds, [ChStartBlock : ChCodeFreq]};
    end else if (addr_q[AxilAddrW-1:CodeMemWindowW] ==
                   CodeMemBase[AxilAddrW-1:CodeMemWindowW]) begin
      dec_kind = KindCodeMem;
    end else begin
      unique case (addr_q)
        AddrId, AddrVersion, AddrFeLost, AddrSampleIndexLo, AddrSampleIndexHi, AddrAgcSeq,
          AddrAgcIMag, AddrAgcQMag, AddrAgcINeg, AddrAgcQNeg, AddrAgcBlanked, AddrMeasStatus,
          AddrMeasNextLo, AddrMeasNextHi, AddrCyclesLo, AddrCyclesHi, AddrLaneCyclesLo,
          AddrLaneCyclesHi, AddrChActiveLo, AddrChActiveHi: begin
          dec_kind      = KindGlobal;
          dec_read_only = 1'b1;
        end
        AddrFeCfg, AddrFeBlank, AddrFeRateK, AddrFeStallLimit, AddrFeStatus, AddrAgcWindow,
          AddrCodeLfsr, AddrCodeLength, AddrMeasCtrl, AddrMeasPeriodInt, AddrMeasPeriodFrac,
          AddrMeasFirstLo, AddrMeasFirstHi, AddrIrqStatus, AddrIrqEnable, AddrChStoppedLo,
          AddrChStoppedHi: begin
          dec_kind = KindGlobal;
        end
        default: ;
      endcase
    end
  end

  // Decoded request
  logic      [      KindW-1:0] kind_q;
  logic                        read_only_q;
  logic                        static_q;
  logic                        chan_idle_q;
  gen_t                        chan_gen_q;
  reg_unit_e                   unit_q;
  logic                        code_mem_busy_q;
  logic      [NumChannels-1:0] code_source;

  always_ff @(posedge front_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q          <= KindNone;
      read_only_q     <= 1'b0;
      static_q        <= 1'b0;
      chan_idle_q     <= 1'b0;
      chan_gen_q      <= '0;
      unit_q          <= UnitNone;
      code_mem_busy_q <= 1'b0;
    end else begin
      if (state_q == StDecode) begin
        kind_q      <= dec_kind;
        read_only_q <= dec_read_only;
        static_q    <= dec_static;
        chan_idle_q <= (chan_status_i[addr_chan].state == ChIdle);
        chan_gen_q  <= chan_status_i[addr_chan].gen;
        unit_q      <= dec_unit;
      end
      code_mem_busy_q <= 1'b0;
      for (int c = 0; c < NumChannels; c++) begin
        if (code_source[c] && (chan_status_i[c].state != ChIdle)) begin
          code_mem_busy_q <= 1'b1;
        end
      end
    end
  end

  // Response checks
  logic write_error;
  logic read_error;

  assign write_error = (kind_q == KindNone) || read_only_q || (wstrb_q != FullStrobe) ||
      (static_q && !chan_idle_q) || ((kind_q == KindCodeMem) && code_mem_busy_q);
  assign read_error = (kind_q == KindNone) || ((kind_q == KindCodeMem) && code_mem_busy_q);

  // Applied writes
  logic       apply_ok;
  logic       global_we;
  logic       chan_we;
  logic [1:0] cmd;

  assign apply_ok  = (state_q == StApply) && !write_error;
  assign global_we = apply_ok && ((kind_q == KindGlobal) || (kind_q == KindRing));
  assign chan_we   = apply_ok && (kind_q == KindChan) && (addr_field != ChCmd);
  assign cmd       = wdata_q[1:0];

  // Channel windows
  // Every window access is one request to msl_host_chan, which answers once the window RAM
  // has been read or written. A start reads the row and an open-loop epoch write writes it,
  // and both take their payload from the answer.
  logic                         chan_req_valid;
  chan_op_e                     chan_req_op;
  logic                         chan_rsp_valid;
  logic         [AxilDataW-1:0] chan_rd_data;
  loop_start_t                  chan_start;
  rates_t                       chan_ol_rates;
  logic                         chan_store_we;
  logic                         chan_start_req;

  logic                         handoff_we;
  acq_handoff_t                 handoff_q;

  // The start's channel and refusal are the sequencer's own
  logic                         unused_start_fields;
  assign unused_start_fields = ^{chan_start.chan, chan_start.refuse};

  assign handoff_we = (state_q == StHandoff) && chan_idle_q && !rs_armed_i;
  assign chan_start_req = apply_ok && (kind_q == KindChan) && (addr_field == ChCmd)
      && (cmd == CmdStart);
  assign chan_req_valid = chan_we || chan_start_req || (state_q == StHandoff)
      || ((state_q == StReadLaunch) && (kind_q == KindChan));

  always_comb begin
    if (handoff_we) begin
      chan_req_op = ChanOpHandoff;
    end else if (chan_we) begin
      chan_req_op = ChanOpWrite;
    end else begin
      chan_req_op = ChanOpRead;
    end
  end

  logic chan_store_clk;

  msl_clock_gate u_chan_clock_gate (
      .clk_i      (clk_i),
      .en_i       (chan_clk_en_i),
      .test_mode_i(test_mode_i),
      .clk_o      (chan_store_clk)
  );

  // Window RAM port
  logic win_port_req;
  logic win_en;
  logic win_clk;

  assign win_en = front_en || win_port_req;

  msl_clock_gate u_win_clock_gate (
      .clk_i      (clk_i),
      .en_i       (win_en),
      .test_mode_i(test_mode_i),
      .clk_o      (win_clk)
  );

  msl_host_chan u_chan (
      .clk_i         (win_clk),
      .store_clk_i   (chan_store_clk),
      .rst_ni        (rst_ni),
      .clk_req_o     (chan_clk_req_o),
      .port_req_o    (win_port_req),
      .store_we_o    (chan_store_we),
      .req_valid_i   (chan_req_valid),
      .req_op_i      (chan_req_op),
      .req_chan_i    (addr_chan),
      .req_field_i   (addr_field),
      .req_data_i    (wdata_q),
      .handoff_i     (handoff_q),
      .rsp_valid_o   (chan_rsp_valid),
      .rd_data_o     (chan_rd_data),
      .start_o       (chan_start),
      .ol_rates_o    (chan_ol_rates),
      .set_rd_valid_i(set_rd_valid_i),
      .set_rd_chan_i (set_rd_chan_i),
      .set_rd_data_o (set_rd_data_o),
      .status_i      (chan_status_i),
      .ack_valid_i   (ack_valid_i),
      .ack_i         (ack_i),
      .data_i        (chan_data_i),
      .code_source_o (code_source),
      .open_loop_valid_o(open_loop_valid_o),
      .open_loop_chan_o (open_loop_chan_o),
      .open_loop_o      (open_loop_o)
  );

  // What the answer of the window completes
  localparam int unsigned ChanWaitW = 2;
  localparam logic [ChanWaitW-1:0] ChanWaitWrite = 2'd0;
  localparam logic [ChanWaitW-1:0] ChanWaitStart = 2'd1;
  localparam logic [ChanWaitW-1:0] ChanWaitOl = 2'd2;

  logic          [  ChanWaitW-1:0] chan_wait_q;

  // Main sequence
  logic                            start_valid_q;
  loop_start_t                     start_q;
  logic                            stop_valid_q;
  logic                            ol_valid_q;
  ol_update_t                      ol_q;
  logic                            cm_req_q;
  logic                            cm_we_q;
  logic          [  AxilDataW-1:0] staging_q;
  logic          [  AxilDataW-1:0] global_rdata_q;
  logic          [  AxilDataW-1:0] code_half;
  logic          [NumRegUnits-1:0] unit_req_valid_q;
  logic          [NumRegUnits-1:0] unit_select;
  unit_reg_rsp_t                   unit_rsp;
  logic                            handoff_active_q;
  logic                            handoff_done_q;
  logic                            handoff_refused_q;
  logic                            gen_changed_q;

  assign front_busy = state_q != StIdle;
  assign front_req = s_axil_awvalid_i || s_axil_wvalid_i || s_axil_arvalid_i ||
      acq_handoff_valid_i || front_busy || !armed_q || stop_valid_q || ol_valid_q ||
      (unit_req_valid_q != '0) || handoff_done_q;

  // Accesses that reach a sleeping memory wait in decode until the memories are awake
  logic needs_wake;

  assign needs_wake = handoff_active_q || (dec_kind == KindCodeMem)
      || ((dec_kind == KindChan) && (addr_field == ChCmd))
      || ((dec_kind == KindUnit) && (dec_unit inside {UnitLoop, UnitAcq, UnitData}));
  assign mem_wake_req_o = (state_q == StDecode) && needs_wake;

  always_comb begin
    unit_select         = '0;
    unit_select[unit_q] = 1'b1;
  end

  assign unit_rsp = unit_rsp_i[unit_q];

  assign code_half = addr_high_half ? cm_rdata_i[CodeMemWordW-1:AxilDataW] :
      cm_rdata_i[AxilDataW-1:0];

  always_ff @(posedge front_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= StIdle;
      armed_q           <= 1'b0;
      last_write_q      <= 1'b0;
      awready_q         <= 1'b0;
      wready_q          <= 1'b0;
      arready_q         <= 1'b0;
      bvalid_q          <= 1'b0;
      rvalid_q          <= 1'b0;
      bresp_q           <= RespOkay;
      rresp_q           <= RespOkay;
      rdata_q           <= '0;
      addr_q            <= '0;
      wdata_q           <= '0;
      wstrb_q           <= '0;
      is_write_q        <= 1'b0;
      chan_wait_q       <= ChanWaitWrite;
      start_valid_q     <= 1'b0;
      start_q           <= '0;
      stop_valid_q      <= 1'b0;
      ol_valid_q        <= 1'b0;
      ol_q              <= '0;
      cm_req_q          <= 1'b0;
      cm_we_q           <= 1'b0;
      staging_q         <= '0;
      unit_req_valid_q  <= '0;
      handoff_q         <= '0;
      handoff_active_q  <= 1'b0;
      handoff_done_q    <= 1'b0;
      handoff_refused_q <= 1'b0;
      gen_changed_q     <= 1'b0;
    end else begin
      armed_q          <= 1'b1;
      stop_valid_q     <= 1'b0;
      ol_valid_q       <= 1'b0;
      unit_req_valid_q <= '0;
      handoff_done_q   <= 1'b0;
      gen_changed_q    <= (chan_status_i[addr_chan].gen != chan_gen_q);

      unique case (state_q)
        // A waiting hand-off goes ahead of AXI requests. It enters the decode stage as a
        // CH_CMD access of its channel, so the idle check and the gather see the right channel.
        StIdle: begin
          if (armed_q && acq_handoff_valid_i) begin
            handoff_q        <= acq_handoff_i;
            handoff_active_q <= 1'b1;
            addr_q           <= ChanWindowBase | (AxilAddrW'(acq_handoff_i.chan) << ChanStrideW);
            is_write_q       <= 1'b1;
            state_q          <= StDecode;
          end else if (armed_q) begin
            if (s_axil_awvalid_i && s_axil_wvalid_i && (!s_axil_arvalid_i || !last_write_q)) begin
              awready_q <= 1'b1;
              wready_q  <= 1'b1;
              state_q   <= StAcceptWrite;
            end else if (s_axil_arvalid_i) begin
              arready_q <= 1'b1;
              state_q   <= StAcceptRead;
            end
            if (s_axil_awvalid_i && s_axil_wvalid_i && s_axil_arvalid_i) begin
              last_write_q <= !last_write_q;
            end
          end
        end

        StAcceptWrite: begin
          awready_q  <= 1'b0;
          wready_q   <= 1'b0;
          addr_q     <= {s_axil_awaddr_i[AxilAddrW-1:2], 2'b00};
          wdata_q    <= s_axil_wdata_i;
          wstrb_q    <= s_axil_wstrb_i;
          is_write_q <= 1'b1;
          state_q    <= StDecode;
        end

        StAcceptRead: begin
          arready_q  <= 1'b0;
          addr_q     <= {s_axil_araddr_i[AxilAddrW-1:2], 2'b00};
          is_write_q <= 1'b0;
          state_q    <= StDecode;
        end

        StDecode: begin
          if (needs_wake && !mem_awake_i) begin
            state_q <= StDecode;
          end else if (handoff_active_q) begin
            state_q <= StHandoff;
          end else begin
            state_q <= is_write_q ? StApply : StReadLaunch;
          end
        end

        // The window is written only when the channel is idle, but the start is sent either
        // way so that the scheduler refuses it and sets REFUSED as for a host start.
        StHandoff: begin
          handoff_refused_q <= !chan_idle_q || rs_armed_i;
          start_q.chan      <= addr_chan;
          start_q.refuse    <= !chan_idle_q || rs_armed_i;
          chan_wait_q       <= ChanWaitStart;
          state_q           <= StGather;
        end

        // Taken shows as a new generation and refused as the scheduler's strobe
        StHandoffWait: begin
          if (refused_i || gen_changed_q) begin
            handoff_refused_q <= handoff_refused_q || refused_i;
            handoff_done_q    <= 1'b1;
            handoff_active_q  <= 1'b0;
            state_q           <= StIdle;
          end
        end

        StApply: begin
          bresp_q  <= write_error ? RespSlvErr : RespOkay;
          bvalid_q <= 1'b1;
          state_q  <= StWriteResp;
          if (!write_error && (kind_q == KindUnit)) begin
            unit_req_valid_q <= unit_select;
            bvalid_q         <= 1'b0;
            state_q          <= StUnitWait;
          end else if (chan_start_req) begin
            start_q.chan   <= addr_chan;
            start_q.refuse <= rs_armed_i;
            chan_wait_q    <= ChanWaitStart;
            bvalid_q       <= 1'b0;
            state_q        <= StGather;
          end else if (chan_we && (addr_field == ChOlEpoch)) begin
            ol_q.chan   <= addr_chan;
            ol_q.epoch  <= wdata_q[EpochCountW-1:0];
            chan_wait_q <= ChanWaitOl;
            bvalid_q    <= 1'b0;
            state_q     <= StGather;
          end else if (chan_we) begin
            chan_wait_q <= ChanWaitWrite;
            bvalid_q    <= 1'b0;
            state_q     <= StGather;
          end else if (!write_error && (kind_q == KindCodeMem) && addr_high_half) begin
            cm_req_q <= 1'b1;
            cm_we_q  <= 1'b1;
            bvalid_q <= 1'b0;
            state_q  <= StCodeMem;
          end else if (!write_error && (kind_q == KindCodeMem)) begin
            staging_q <= wdata_q;
          end else if (!write_error && (kind_q == KindChan) && (addr_field == ChCmd) &&
                       (cmd == CmdStop)) begin
            stop_valid_q <= 1'b1;
          end
        end

        // The window answers a write once the row is back in the RAM, so no scheduler read
        // after the response can see the old row.
        StGather: begin
          if (chan_rsp_valid) begin
            unique case (chan_wait_q)
              ChanWaitStart: begin
                start_q.start_block <= chan_start.start_block;
                start_q.code_phase  <= chan_start.code_phase;
                start_q.carr_phase  <= chan_start.carr_phase;
                start_q.carr_freq   <= chan_start.carr_freq;
                start_q.code_freq   <= chan_start.code_freq;
                start_q.cfg         <= chan_start.cfg;
                start_valid_q       <= 1'b1;
                state_q             <= StStart;
              end
              ChanWaitOl: begin
                ol_q.rates <= chan_ol_rates;
                ol_valid_q <= 1'b1;
                bvalid_q   <= 1'b1;
                state_q    <= StWriteResp;
              end
              default: begin
                bvalid_q <= 1'b1;
                state_q  <= StWriteResp;
              end
            endcase
          end
        end

        StStart: begin
          if (start_ready_i) begin
            start_valid_q <= 1'b0;
            state_q       <= StStartWait;
          end
        end

        // Respond once the scheduler has taken or refused the start, so CH_STATUS shows it
        StStartWait: begin
          if (start_done_i && handoff_active_q) begin
            state_q <= StHandoffWait;
          end else if (start_done_i) begin
            bvalid_q <= 1'b1;
            state_q  <= StWriteResp;
          end
        end

        StUnitWait: begin
          if (unit_rsp_valid_i[unit_q] && is_write_q) begin
            bresp_q  <= unit_rsp.error ? RespSlvErr : RespOkay;
            bvalid_q <= 1'b1;
            state_q  <= StWriteResp;
          end else if (unit_rsp_valid_i[unit_q]) begin
            rdata_q  <= unit_rsp.error ? '0 : unit_rsp.rdata;
            rresp_q  <= unit_rsp.error ? RespSlvErr : RespOkay;
            rvalid_q <= 1'b1;
            state_q  <= StReadResp;
          end
        end

        StCodeMem: begin
          if (cm_ack_i) begin
            cm_req_q <= 1'b0;
            cm_we_q  <= 1'b0;
            if (is_write_q) begin
              bvalid_q <= 1'b1;
              state_q  <= StWriteResp;
            end else begin
              rdata_q  <= code_half;
              rresp_q  <= RespOkay;
              rvalid_q <= 1'b1;
              state_q  <= StReadResp;
            end
          end
        end

        StReadLaunch: begin
          if (kind_q == KindUnit) begin
            unit_req_valid_q <= unit_select;
            state_q          <= StUnitWait;
          end else if ((kind_q == KindCodeMem) && !read_error) begin
            cm_req_q <= 1'b1;
            state_q  <= StCodeMem;
          end else begin
            state_q <= StReadWait;
          end
        end

        StReadWait: begin
          state_q <= StReadOut;
        end

        // A window read waits here while a scheduler read holds the window RAM port
        StReadOut: begin
          if ((kind_q != KindChan) || chan_rsp_valid) begin
            if (read_error) begin
              rdata_q <= '0;
              rresp_q <= RespSlvErr;
            end else begin
              rdata_q <= (kind_q == KindChan) ? chan_rd_data : global_rdata_q;
              rresp_q <= RespOkay;
            end
            rvalid_q <= 1'b1;
            state_q  <= StReadResp;
          end
        end

        StWriteResp: begin
          if (s_axil_bready_i) begin
            bvalid_q <= 1'b0;
            state_q  <= StIdle;
          end
        end

        StReadResp: begin
          if (s_axil_rready_i) begin
            rvalid_q <= 1'b0;
            state_q  <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // The AXI readies are qualified by the registered part of the gate's request, which holds
  // in every accept state, so that no path runs from a valid pin to a ready pin.
  assign s_axil_awready_o      = awready_q && front_busy;
  assign s_axil_wready_o       = wready_q && front_busy;
  assign s_axil_arready_o      = arready_q && front_busy;
  assign s_axil_bvalid_o       = bvalid_q;
  assign s_axil_bresp_o        = bresp_q;
  assign s_axil_rvalid_o       = rvalid_q;
  assign s_axil_rresp_o        = rresp_q;
  assign s_axil_rdata_o        = rdata_q;
  assign start_valid_o         = start_valid_q;
  assign start_o               = start_q;
  assign stop_valid_o          = stop_valid_q;
  assign ol_valid_o            = ol_valid_q;
  assign ol_o                  = ol_q;
  assign cm_req_o              = cm_req_q;
  assign cm_we_o               = cm_we_q;
  assign cm_addr_o             = addr_word;
  assign cm_wdata_o            = {wdata_q, staging_q};
  assign unit_req_valid_o      = unit_req_valid_q;
  assign unit_req_o            = '{write: is_write_q, addr: addr_q, wdata: wdata_q};

  assign acq_handoff_ready_o   = (state_q == StIdle) && armed_q && front_en;
  assign acq_handoff_done_o    = handoff_done_q;
  assign acq_handoff_refused_o = handoff_refused_q;

  // Stop channel follows the captured address
  chan_t stop_chan_q;

  always_ff @(posedge front_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_chan_q <= '0;
    end else if (apply_ok) begin
      stop_chan_q <= addr_chan;
    end
  end

  assign stop_chan_o = stop_chan_q;

  // Global and ring registers
  logic regs_we;
  logic regs_re;

  assign regs_we = global_we;
  assign regs_re = (state_q == StReadLaunch) && (kind_q inside {KindGlobal, KindRing});

  msl_host_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_mode_i       (test_mode_i),
      .force_clocks_i    (force_clocks_i),
      .we_i              (regs_we),
      .re_i              (regs_re),
      .addr_i            (addr_q),
      .wdata_i           (wdata_q),
      .rdata_o           (global_rdata_q),
      .irq_o             (irq_o),
      .fe_cfg_o          (fe_cfg_o),
      .fe_enable_o       (fe_enable_o),
      .rate_k_o          (rate_k_o),
      .stall_limit_o     (stall_limit_o),
      .agc_window_o      (agc_window_o),
      .agc_restart_o     (agc_restart_o),
      .stream_clear_o    (stream_clear_o),
      .stream_break_i    (stream_break_i),
      .break_i           (break_i),
      .clearing_i        (clearing_i),
      .lost_count_i      (lost_count_i),
      .sample_index_i    (sample_index_i),
      .agc_stats_i       (agc_stats_i),
      .agc_seq_i         (agc_seq_i),
      .agc_done_i        (agc_done_i),
      .code_gen_cfg_o    (code_gen_cfg_o),
      .chan_active_i     (chan_active_i),
      .chan_stopped_i    (chan_stopped_i),
      .refused_i         (refused_i),
      .lane_enable_i     (lane_enable_i),
      .acq_done_i        (acq_done_i),
      .loss_of_lock_i    (loss_of_lock_i),
      .frame_sync_i      (frame_sync_i),
      .frame_loss_i      (frame_loss_i),
      .rs_commit_i       (rs_commit_i),
      .rs_rate_k_i       (rs_rate_k_i),
      .rs_period_int_i   (rs_period_int_i),
      .rs_period_frac_i  (rs_period_frac_i),
      .rs_irq_i          (rs_irq_i),
      .wake_irq_i        (wake_irq_i),
      .meas_cfg_o        (meas_cfg_o),
      .meas_enable_set_o (meas_enable_set_o),
      .meas_next_i       (meas_next_i),
      .meas_done_seq_i   (meas_done_seq_i),
      .meas_done_count_i (meas_done_count_i),
      .meas_done_i       (meas_done_i),
      .ring_enable_o     (ring_enable_o),
      .ring_base_o       (ring_base_o),
      .ring_size_log2_o  (ring_size_log2_o),
      .ring_read_index_o (ring_read_index_o),
      .ring_sync_o       (ring_sync_o),
      .ring_restart_o    (ring_restart_o),
      .ring_drops_clear_o(ring_drops_clear_o),
      .ring_write_index_i(ring_write_index_i),
      .ring_drops_i      (ring_drops_i),
      .ring_halted_i     (ring_halted_i),
      .ring_resp_i       (ring_resp_i),
      .ring_full_i       (ring_full_i),
      .ring_error_i      (ring_error_i)
  );

  // Protection bits are ignored
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  // AXI4-Lite handshakes
  `MSL_ASSERT(
      HandshakeOnOpenEdge,
      (s_axil_awvalid_i && s_axil_awready_o) || (s_axil_wvalid_i && s_axil_wready_o) || (s_axil_arvalid_i && s_axil_arready_o) || (s_axil_bvalid_o && s_axil_bready_i) || (s_axil_rvalid_o && s_axil_rready_i) || (acq_handoff_valid_i && acq_handoff_ready_o) |-> front_en,
      clk_i, rst_ni)
  `MSL_ASSERT(FrontHeldUntilTaken,
              (s_axil_awvalid_i || s_axil_wvalid_i || s_axil_arvalid_i) |-> front_en, clk_i, rst_ni)
  `MSL_ASSERT(WriteAddressHeld, awready_q |-> s_axil_awvalid_i && s_axil_wvalid_i, clk_i, rst_ni)
  `MSL_ASSERT(ReadAddressHeld, arready_q |-> s_axil_arvalid_i, clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(BResp, bvalid_q, s_axil_bready_i, bresp_q, clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(RResp, rvalid_q, s_axil_rready_i, {rresp_q, rdata_q}, clk_i, rst_ni)
  `MSL_ASSERT(OneRequest, $onehot0({awready_q, arready_q, bvalid_q, rvalid_q}), clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(Start, start_valid_q, start_ready_i, start_q, clk_i, rst_ni)
  `MSL_ASSERT(CodeMemHeld, cm_req_q && !cm_ack_i |=> cm_req_q && $stable({cm_we_q, cm_addr_o}),
              clk_i, rst_ni)
  `MSL_ASSERT(AckOnlyOnRequest, cm_ack_i |-> cm_req_q, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(HandshakeKnown, {s_axil_awvalid_i, s_axil_wvalid_i, s_axil_arvalid_i,
                                     s_axil_bready_i, s_axil_rready_i}, clk_i, rst_ni)

  // Unit register ports
  `MSL_ASSERT_KNOWN(UnitResponseKnown, unit_rsp_valid_i, clk_i, rst_ni)
  `MSL_ASSERT(UnitNoneUnused, !unit_req_valid_q[UnitNone], clk_i, rst_ni)
  `MSL_ASSERT_ONEHOT0(UnitOneRequest, unit_req_valid_q, clk_i, rst_ni)
  `MSL_ASSERT(
      UnitResponseAsked,
      (unit_rsp_valid_i != '0) |-> (state_q == StUnitWait) && (unit_req_valid_q == '0) && (unit_rsp_valid_i == unit_select),
      clk_i, rst_ni)

`ifndef SYNTHESIS
  localparam int unsigned UnitWaitW = $clog2(RegUnitTimeout + 2);
  logic [UnitWaitW-1:0] unit_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_wait_q <= '0;
    end else if (state_q != StUnitWait) begin
      unit_wait_q <= '0;
    end else if (32'(unit_wait_q) <= RegUnitTimeout) begin
      unit_wait_q <= unit_wait_q + 1'b1;
    end
  end

  `MSL_ASSERT(UnitResponseInTime, state_q == StUnitWait |-> 32'(unit_wait_q) <= RegUnitTimeout,
              clk_i, rst_ni)
`endif

  // Acquisition hand-off
  `MSL_ASSERT_KNOWN(HandoffValidKnown, acq_handoff_valid_i, clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(Handoff, acq_handoff_valid_i, acq_handoff_ready_o, acq_handoff_i, clk_i,
                        rst_ni)
  `MSL_ASSERT(HandoffBetweenRequests,
              acq_handoff_ready_o |-> !(awready_q || arready_q || bvalid_q || rvalid_q), clk_i,
              rst_ni)
  `MSL_ASSERT(
      HandoffNotDuringAccess,
      handoff_active_q |-> !(awready_q || arready_q || bvalid_q || rvalid_q || (unit_req_valid_q != '0)),
      clk_i, rst_ni)

  // No row write or acknowledgement reaches the window flops while their clock stops
  `MSL_ASSERT(ChanQuietWhenGated, !chan_clk_en_i |-> !chan_store_we && !ack_valid_i, clk_i, rst_ni)

endmodule
