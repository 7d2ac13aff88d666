// Request sequencer of the register port
// One request is handled at a time: the address is captured, decoded in the next cycle, and
// then applied or read through a registered mux. Channel window accesses wait for the answer
// of the window RAM, code memory accesses for the lane's acknowledge and unit accesses for the
// unit's response strobe, which we give up on after UnitWaitLimit cycles. An acquisition
// hand-off is taken between requests and runs the CH_CMD start sequence on the window it wrote.
`include "msl_assert.svh"

module msl_host_front
  import msl_pkg::*;
  import msl_host_pkg::*;
(
    // Free-running clock of the checks, and the gated clock of the flops
    input  logic                             clk_i,
    input  logic                             front_clk_i,
    input  logic                             rst_ni,
    input  logic                             front_en_i,
    output logic                             front_req_o,
    // AXI4-Lite slave
    input  logic          [   AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic                             s_axil_awvalid_i,
    output logic                             s_axil_awready_o,
    input  logic          [   AxilDataW-1:0] s_axil_wdata_i,
    input  logic          [ AxilDataW/8-1:0] s_axil_wstrb_i,
    input  logic                             s_axil_wvalid_i,
    output logic                             s_axil_wready_o,
    output logic          [             1:0] s_axil_bresp_o,
    output logic                             s_axil_bvalid_o,
    input  logic                             s_axil_bready_i,
    input  logic          [   AxilAddrW-1:0] s_axil_araddr_i,
    input  logic                             s_axil_arvalid_i,
    output logic                             s_axil_arready_o,
    output logic          [   AxilDataW-1:0] s_axil_rdata_o,
    output logic          [             1:0] s_axil_rresp_o,
    output logic                             s_axil_rvalid_o,
    input  logic                             s_axil_rready_i,
    // Decode
    output logic                             decode_o,
    output logic          [   AxilAddrW-1:0] addr_o,
    output logic          [   AxilDataW-1:0] wdata_o,
    output logic          [ AxilDataW/8-1:0] wstrb_o,
    output logic                             handoff_active_o,
    input  chan_t                            addr_chan_i,
    input  chan_field_t                      addr_field_i,
    input  logic                             needs_wake_i,
    input  req_kind_e                        kind_i,
    input  reg_unit_e                        unit_i,
    input  logic                             chan_idle_i,
    input  logic                             gen_changed_i,
    input  logic                             write_error_i,
    input  logic                             read_error_i,
    // Channel windows
    output logic                             chan_req_valid_o,
    output chan_op_e                         chan_req_op_o,
    output acq_handoff_t                     handoff_o,
    input  logic                             chan_rsp_valid_i,
    input  logic          [   AxilDataW-1:0] chan_rd_data_i,
    input  win_start_t                       chan_start_i,
    input  rates_t                           chan_ol_rates_i,
    // Global and ring registers
    output logic                             regs_we_o,
    output logic                             regs_re_o,
    input  logic          [   AxilDataW-1:0] regs_rdata_i,
    // Starts, stops and open-loop updates
    output logic                             start_valid_o,
    input  logic                             start_ready_i,
    input  logic                             start_done_i,
    output loop_start_t                      start_o,
    output logic                             stop_valid_o,
    output chan_t                            stop_chan_o,
    output logic                             ol_valid_o,
    output ol_update_t                       ol_o,
    input  logic                             refused_i,
    input  logic                             rs_armed_i,
    output logic                             mem_wake_req_o,
    input  logic                             mem_awake_i,
    // Acquisition hand-off
    input  logic                             acq_handoff_valid_i,
    output logic                             acq_handoff_ready_o,
    input  acq_handoff_t                     acq_handoff_i,
    output logic                             acq_handoff_done_o,
    output logic                             acq_handoff_refused_o,
    // Unit register ports
    output logic          [ NumRegUnits-1:0] unit_req_valid_o,
    output unit_reg_req_t                    unit_req_o,
    input  logic          [ NumRegUnits-1:0] unit_rsp_valid_i,
    input  unit_reg_rsp_t [ NumRegUnits-1:0] unit_rsp_i,
    output logic                             unit_timeout_o,
    output logic          [ NumRegUnits-1:0] unit_owed_o,
    // Code memory window
    output logic                             cm_req_o,
    output logic                             cm_we_o,
    output logic          [CodeMemAddrW-1:0] cm_addr_o,
    output logic          [CodeMemWordW-1:0] cm_wdata_o,
    input  logic                             cm_ack_i,
    input  logic          [CodeMemWordW-1:0] cm_rdata_i
);

  front_state_e                    state_q;
  logic                            front_busy;
  logic                            armed_q;
  logic                            last_write_q;
  logic                            awready_q;
  logic                            wready_q;
  logic                            arready_q;
  logic                            bvalid_q;
  logic                            rvalid_q;
  logic         [             1:0] bresp_q;
  logic         [             1:0] rresp_q;
  logic         [   AxilDataW-1:0] rdata_q;

  // Captured request
  logic         [   AxilAddrW-1:0] addr_q;
  logic         [   AxilDataW-1:0] wdata_q;
  logic         [ AxilDataW/8-1:0] wstrb_q;
  logic                            is_write_q;

  // Code memory word
  logic         [CodeMemAddrW-1:0] addr_word;
  logic                            addr_high_half;

  assign addr_word      = addr_q[3+:CodeMemAddrW];
  assign addr_high_half = addr_q[2];

  // Address bits 1:0 are ignored and captured as zero
  logic unused_byte_addr;

  assign unused_byte_addr = ^{s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // Applied writes
  logic       apply_ok;
  logic       chan_we;
  logic [1:0] cmd;

  assign apply_ok  = (state_q == StApply) && !write_error_i;
  assign regs_we_o = apply_ok && ((kind_i == KindGlobal) || (kind_i == KindRing));
  assign regs_re_o = (state_q == StReadLaunch) && (kind_i inside {KindGlobal, KindRing});
  assign chan_we   = apply_ok && (kind_i == KindChan) && (addr_field_i != ChCmd);
  assign cmd       = wdata_q[1:0];

  // Channel windows
  // Every window access is one request to msl_host_chan, which answers once the window RAM
  // has been read or written. A start reads the row and an open-loop epoch write writes it,
  // and both take their payload from the answer.
  logic         chan_start_req;
  logic         handoff_we;
  acq_handoff_t handoff_q;

  assign handoff_we = (state_q == StHandoff) && chan_idle_i && !rs_armed_i;
  assign chan_start_req = apply_ok && (kind_i == KindChan) && (addr_field_i == ChCmd)
      && (cmd == CmdStart);
  assign chan_req_valid_o = chan_we || chan_start_req || (state_q == StHandoff)
      || ((state_q == StReadLaunch) && (kind_i == KindChan));

  always_comb begin
    if (handoff_we) begin
      chan_req_op_o = ChanOpHandoff;
    end else if (chan_we) begin
      chan_req_op_o = ChanOpWrite;
    end else begin
      chan_req_op_o = ChanOpRead;
    end
  end

  // Main sequence
  chan_wait_e                      chan_wait_q;
  logic                            start_valid_q;
  loop_start_t                     start_q;
  logic                            stop_valid_q;
  logic                            ol_valid_q;
  ol_update_t                      ol_q;
  logic                            cm_req_q;
  logic                            cm_we_q;
  logic          [  AxilDataW-1:0] staging_q;
  logic          [  AxilDataW-1:0] code_half;
  logic          [NumRegUnits-1:0] unit_req_valid_q;
  logic          [NumRegUnits-1:0] unit_select;
  unit_reg_rsp_t                   unit_rsp;
  logic                            unit_answer;
  logic                            unit_wait_last;
  logic          [NumRegUnits-1:0] unit_owed_q;
  logic                            unit_timeout_q;
  logic                            handoff_active_q;
  logic                            handoff_done_q;
  logic                            handoff_refused_q;

  // Open from the cycle a valid or a hand-off arrives until the response has been taken, for
  // the edge that ends each one-cycle strobe, and while a late unit answer is owed
  assign front_busy = state_q != StIdle;
  assign front_req_o = s_axil_awvalid_i || s_axil_wvalid_i || s_axil_arvalid_i ||
      acq_handoff_valid_i || front_busy || !armed_q || stop_valid_q || ol_valid_q ||
      (unit_req_valid_q != '0) || handoff_done_q || (unit_owed_q != '0);

  assign decode_o = state_q == StDecode;
  assign mem_wake_req_o = decode_o && needs_wake_i;

  always_comb begin
    unit_select         = '0;
    unit_select[unit_i] = 1'b1;
  end

  assign unit_rsp = unit_rsp_i[unit_i];
  assign unit_answer = unit_rsp_valid_i[unit_i];

  assign code_half = addr_high_half ? cm_rdata_i[CodeMemWordW-1:AxilDataW] :
      cm_rdata_i[AxilDataW-1:0];

  always_ff @(posedge front_clk_i or negedge rst_ni) begin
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
      unit_timeout_q    <= 1'b0;
    end else begin
      armed_q          <= 1'b1;
      stop_valid_q     <= 1'b0;
      ol_valid_q       <= 1'b0;
      unit_req_valid_q <= '0;
      handoff_done_q   <= 1'b0;
      unit_timeout_q   <= 1'b0;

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
          if (needs_wake_i && !mem_awake_i) begin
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
          handoff_refused_q <= !chan_idle_i || rs_armed_i;
          start_q.chan      <= addr_chan_i;
          start_q.refuse    <= !chan_idle_i || rs_armed_i;
          chan_wait_q       <= ChanWaitStart;
          state_q           <= StGather;
        end

        // Taken shows as a new generation and refused as the scheduler's strobe
        StHandoffWait: begin
          if (refused_i || gen_changed_i) begin
            handoff_refused_q <= handoff_refused_q || refused_i;
            handoff_done_q    <= 1'b1;
            handoff_active_q  <= 1'b0;
            state_q           <= StIdle;
          end
        end

        StApply: begin
          bresp_q  <= write_error_i ? RespSlvErr : RespOkay;
          bvalid_q <= 1'b1;
          state_q  <= StWriteResp;
          if (!write_error_i && (kind_i == KindUnit)) begin
            unit_req_valid_q <= unit_select;
            bvalid_q         <= 1'b0;
            state_q          <= StUnitWait;
          end else if (chan_start_req) begin
            start_q.chan   <= addr_chan_i;
            start_q.refuse <= rs_armed_i;
            chan_wait_q    <= ChanWaitStart;
            bvalid_q       <= 1'b0;
            state_q        <= StGather;
          end else if (chan_we && (addr_field_i == ChOlEpoch)) begin
            ol_q.chan   <= addr_chan_i;
            ol_q.epoch  <= wdata_q[EpochCountW-1:0];
            chan_wait_q <= ChanWaitOl;
            bvalid_q    <= 1'b0;
            state_q     <= StGather;
          end else if (chan_we) begin
            chan_wait_q <= ChanWaitWrite;
            bvalid_q    <= 1'b0;
            state_q     <= StGather;
          end else if (!write_error_i && (kind_i == KindCodeMem) && addr_high_half) begin
            cm_req_q <= 1'b1;
            cm_we_q  <= 1'b1;
            bvalid_q <= 1'b0;
            state_q  <= StCodeMem;
          end else if (!write_error_i && (kind_i == KindCodeMem)) begin
            staging_q <= wdata_q;
          end else if (!write_error_i && (kind_i == KindChan) && (addr_field_i == ChCmd) &&
                       (cmd == CmdStop)) begin
            stop_valid_q <= 1'b1;
          end
        end

        // The window answers a write once the row is back in the RAM, so no scheduler read
        // after the response can see the old row.
        StGather: begin
          if (chan_rsp_valid_i) begin
            unique case (chan_wait_q)
              ChanWaitStart: begin
                start_q.start_block <= chan_start_i.start_block;
                start_q.code_phase  <= chan_start_i.code_phase;
                start_q.carr_phase  <= chan_start_i.carr_phase;
                start_q.carr_freq   <= chan_start_i.carr_freq;
                start_q.code_freq   <= chan_start_i.code_freq;
                start_q.cfg         <= chan_start_i.cfg;
                start_valid_q       <= 1'b1;
                state_q             <= StStart;
              end
              ChanWaitOl: begin
                ol_q.rates <= chan_ol_rates_i;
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
          if (unit_answer && is_write_q) begin
            bresp_q  <= unit_rsp.error ? RespSlvErr : RespOkay;
            bvalid_q <= 1'b1;
            state_q  <= StWriteResp;
          end else if (unit_answer) begin
            rdata_q  <= unit_rsp.error ? '0 : unit_rsp.rdata;
            rresp_q  <= unit_rsp.error ? RespSlvErr : RespOkay;
            rvalid_q <= 1'b1;
            state_q  <= StReadResp;
          end else if (unit_wait_last && is_write_q) begin
            bresp_q        <= RespSlvErr;
            bvalid_q       <= 1'b1;
            unit_timeout_q <= 1'b1;
            state_q        <= StWriteResp;
          end else if (unit_wait_last) begin
            rdata_q        <= '0;
            rresp_q        <= RespSlvErr;
            rvalid_q       <= 1'b1;
            unit_timeout_q <= 1'b1;
            state_q        <= StReadResp;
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
          if ((kind_i == KindUnit) && !read_error_i) begin
            unit_req_valid_q <= unit_select;
            state_q          <= StUnitWait;
          end else if ((kind_i == KindCodeMem) && !read_error_i) begin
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
          if ((kind_i != KindChan) || chan_rsp_valid_i) begin
            if (read_error_i) begin
              rdata_q <= '0;
              rresp_q <= RespSlvErr;
            end else begin
              rdata_q <= (kind_i == KindChan) ? chan_rd_data_i : regs_rdata_i;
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
  assign addr_o                = addr_q;
  assign wdata_o               = wdata_q;
  assign wstrb_o               = wstrb_q;
  assign handoff_active_o      = handoff_active_q;
  assign handoff_o             = handoff_q;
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

  assign acq_handoff_ready_o   = (state_q == StIdle) && armed_q && front_en_i;
  assign acq_handoff_done_o    = handoff_done_q;
  assign acq_handoff_refused_o = handoff_refused_q;

  // Unit wait and owed answers
  // The wait counts from 0 in the request cycle, so the last cycle that can bring the answer is
  // UnitWaitLimit cycles after the request. A timed-out unit owes its answer until it comes,
  // and every answer of an owed unit is that late one, because an owed unit is not requested.
  localparam int unsigned UnitWaitW = $clog2(UnitWaitLimit + 2);

  logic [UnitWaitW-1:0] unit_wait_q;

  always_ff @(posedge front_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_wait_q <= '0;
      unit_owed_q <= '0;
    end else begin
      if (state_q == StUnitWait) begin
        unit_wait_q <= unit_wait_q + 1'b1;
      end else begin
        unit_wait_q <= '0;
      end
      unit_owed_q <= unit_owed_q & ~unit_rsp_valid_i;
      if ((state_q == StUnitWait) && unit_wait_last && !unit_answer) begin
        unit_owed_q[unit_i] <= 1'b1;
      end
    end
  end

  assign unit_wait_last = unit_wait_q == UnitWaitW'(UnitWaitLimit);
  assign unit_timeout_o = unit_timeout_q;
  assign unit_owed_o    = unit_owed_q;

  // Stop channel follows the captured address
  chan_t stop_chan_q;

  always_ff @(posedge front_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_chan_q <= '0;
    end else if (apply_ok) begin
      stop_chan_q <= addr_chan_i;
    end
  end

  assign stop_chan_o = stop_chan_q;

  // AXI4-Lite handshakes
  `MSL_ASSERT(
      HandshakeOnOpenEdge,
      (s_axil_awvalid_i && s_axil_awready_o) || (s_axil_wvalid_i && s_axil_wready_o) || (s_axil_arvalid_i && s_axil_arready_o) || (s_axil_bvalid_o && s_axil_bready_i) || (s_axil_rvalid_o && s_axil_rready_i) || (acq_handoff_valid_i && acq_handoff_ready_o) |-> front_en_i,
      clk_i, rst_ni)
  `MSL_ASSERT(FrontHeldUntilTaken,
              (s_axil_awvalid_i || s_axil_wvalid_i || s_axil_arvalid_i) |-> front_en_i, clk_i,
              rst_ni)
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
  logic [NumRegUnits-1:0] unit_asked;

  assign unit_asked = ((state_q == StUnitWait) && (unit_req_valid_q == '0)) ? unit_select : '0;

  `MSL_ASSERT_KNOWN(UnitResponseKnown, unit_rsp_valid_i, clk_i, rst_ni)
  `MSL_ASSERT(UnitNoneUnused, !unit_req_valid_q[UnitNone], clk_i, rst_ni)
  `MSL_ASSERT(UnitNoneNeverOwed, !unit_owed_q[UnitNone], clk_i, rst_ni)
  `MSL_ASSERT_ONEHOT0(UnitOneRequest, unit_req_valid_q, clk_i, rst_ni)
  `MSL_ASSERT(UnitResponseAsked, (unit_rsp_valid_i & ~(unit_asked | unit_owed_q)) == '0, clk_i,
              rst_ni)
  `MSL_ASSERT(UnitOwedNotAsked, (unit_req_valid_q & unit_owed_q) == '0, clk_i, rst_ni)
  `MSL_ASSERT(UnitAnswerOnOpenEdge, (unit_rsp_valid_i != '0) |-> front_en_i, clk_i, rst_ni)
  `MSL_ASSERT(UnitWaitBounded, state_q == StUnitWait |-> 32'(unit_wait_q) <= UnitWaitLimit, clk_i,
              rst_ni)
  `MSL_ASSERT(
      UnitTimeoutEndsAccess,
      unit_timeout_q |-> (bvalid_q && (bresp_q == RespSlvErr)) || (rvalid_q && (rresp_q == RespSlvErr) && (rdata_q == '0)),
      clk_i, rst_ni)

  // Every unit of the top level keeps the RegUnitTimeout rule. The host testbench breaks it on
  // purpose to check the timeout, and builds with MSL_UNIT_FAULTS.
`ifndef SYNTHESIS
`ifndef MSL_UNIT_FAULTS
  `MSL_ASSERT(UnitResponseInTime, state_q == StUnitWait |-> 32'(unit_wait_q) <= RegUnitTimeout,
              clk_i, rst_ni)
`endif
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

endmodule
