// AXI4 write master that places epoch, measurement and navigation-bit records into their rings.
// Each source feeds its own record FIFO through a staging register, and the three FIFOs share one
// single-port RAM. An arbiter visits the rings round-robin and, for the record at the head, either
// reserves a ring slot and issues one 8-beat burst or drops the record (ring disabled, halted or
// full). W beats follow AW order. An OKAY for a burst issued since the ring's last enable moves the
// write index, and an error halts the ring, which then holds its write index at the first slot it
// failed to cover until a restart, which we take only once the ring has nothing in flight.
`include "msl_assert.svh"

module msl_dma_writer
  import msl_pkg::*;
  import msl_host_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 8
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // record sources
    input  logic                              epoch_valid_i,
    input  record_t                           epoch_rec_i,
    input  logic                              meas_valid_i,
    input  record_t                           meas_rec_i,
    input  logic                              nav_valid_i,
    input  record_t                           nav_rec_i,
    // ring registers
    input  dma_ring_ctrl_t                    ring_ctrl_i,
    output dma_ring_status_t                  ring_status_o,
    // AXI4 write master
    output logic             [    AxiIdW-1:0] m_axi_awid_o,
    output logic             [  AxiAddrW-1:0] m_axi_awaddr_o,
    output logic             [           7:0] m_axi_awlen_o,
    output logic             [           2:0] m_axi_awsize_o,
    output logic             [           1:0] m_axi_awburst_o,
    output logic                              m_axi_awlock_o,
    output logic             [           3:0] m_axi_awcache_o,
    output logic             [           2:0] m_axi_awprot_o,
    output logic                              m_axi_awvalid_o,
    input  logic                              m_axi_awready_i,
    output logic             [  AxiDataW-1:0] m_axi_wdata_o,
    output logic             [AxiDataW/8-1:0] m_axi_wstrb_o,
    output logic                              m_axi_wlast_o,
    output logic                              m_axi_wvalid_o,
    input  logic                              m_axi_wready_i,
    input  logic             [    AxiIdW-1:0] m_axi_bid_i,
    input  logic             [           1:0] m_axi_bresp_i,
    input  logic                              m_axi_bvalid_i,
    output logic                              m_axi_bready_o,
    output logic                              busy_o
);

  localparam int unsigned NumSources = 3;
  localparam int unsigned SourceW = 2;
  localparam int unsigned FifoAddrW = $clog2(FIFO_DEPTH);
  localparam int unsigned PtrW = FifoAddrW + 1;
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);
  localparam int unsigned OrderAddrW = $clog2(MaxOutstanding);
  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam logic [BeatW-1:0] LastBeat = BeatW'(RecordBeats - 1);
  localparam logic [7:0] BurstLen = 8'(RecordBeats - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(AxiDataW / 8));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiableBufferable = 4'b0011;
  localparam int unsigned RingSlotW = RingSizeLog2Max;
  localparam int unsigned PageW = 12;

  // Closest spacing of records from one source, in cycles
  localparam int unsigned EpochSpacing = 8;
  localparam int unsigned MeasSpacing = 7;
  localparam int unsigned NavSpacing = 8;

  localparam int unsigned RamAddrW = SourceW + FifoAddrW;
  localparam int unsigned RamDepth = NumSources * FIFO_DEPTH;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [FifoAddrW-1:0] slot_t;

  // Parameter checks
  if (FIFO_DEPTH != (1 << FifoAddrW)) begin : gen_depth_check
    $error("msl_dma_writer: FIFO_DEPTH must be a power of two");
  end

  logic armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  // Record FIFOs
  // Source s owns rows 8s to 8s+7 of the shared RAM. Pointers and drops work as if each source
  // had its own FIFO, and an accepted record waits in its source's staging register until the
  // single RAM port takes it.
  logic    [NumSources-1:0] src_valid;
  record_t [NumSources-1:0] src_rec;
  ptr_t    [NumSources-1:0] wr_ptr_q;
  ptr_t    [NumSources-1:0] aw_ptr_q;
  ptr_t    [NumSources-1:0] rd_ptr_q;
  logic    [NumSources-1:0] fifo_full;
  logic    [NumSources-1:0] fifo_push;
  logic    [NumSources-1:0] fifo_overflow;
  logic                     w_fetch;
  logic    [   SourceW-1:0] order_head;

  assign src_valid = {nav_valid_i, meas_valid_i, epoch_valid_i};
  assign src_rec   = {nav_rec_i, meas_rec_i, epoch_rec_i};

  for (genvar s = 0; s < NumSources; s++) begin : gen_fifo
    assign fifo_full[s]     = (wr_ptr_q[s] - rd_ptr_q[s]) == ptr_t'(FIFO_DEPTH);
    assign fifo_push[s]     = src_valid[s] && !fifo_full[s];
    assign fifo_overflow[s] = src_valid[s] && fifo_full[s];
  end

  // Staging registers
  logic    [NumSources-1:0] stage_valid_q;
  record_t [NumSources-1:0] stage_rec_q;
  slot_t   [NumSources-1:0] stage_slot_q;
  logic    [NumSources-1:0] stage_write;
  logic                     ram_write;
  logic    [   SourceW-1:0] write_src;

  // Staged records go first, the lowest source first, and the W fetch takes the port only when
  // every staging register is empty. A fixed order is enough because no source offers records
  // closer than seven cycles apart, and a record waits behind at most two others.
  always_comb begin
    stage_write = stage_valid_q & ~(stage_valid_q - 1'b1);
    write_src   = '0;
    for (int s = NumSources - 1; s >= 0; s--) begin
      if (stage_valid_q[s]) begin
        write_src = SourceW'(s);
      end
    end
  end

  assign ram_write = stage_valid_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= (stage_valid_q & ~stage_write) | fifo_push;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSources; s++) begin
      if (fifo_push[s]) begin
        stage_rec_q[s]  <= src_rec[s];
        stage_slot_q[s] <= wr_ptr_q[s][FifoAddrW-1:0];
      end
    end
  end

  // Record RAM
  record_t                ram_rdata;
  logic    [RamAddrW-1:0] ram_addr;

  assign ram_addr = ram_write ? {write_src, stage_slot_q[write_src]} :
      {order_head, rd_ptr_q[order_head][FifoAddrW-1:0]};

  msl_ram_1p #(
      .DEPTH(RamDepth),
      .WIDTH(RecordW),
      .MACRO("fakeram7_64x256")
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(1'b0),
      .ce_i   (ram_write || w_fetch),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(stage_rec_q[write_src]),
      .rdata_o(ram_rdata)
  );

  // Ring occupancy
  // Occupancy is pipelined over two cycles (one add each). Only our own issue
  // makes a ring fuller, and the next decision waits for the AW channel to
  // drain, by which time both stages include it.
  logic [NumDmaRings-1:0][            31:0] write_index_q;
  logic [NumDmaRings-1:0][OutstandingW-1:0] live_q;
  logic [NumDmaRings-1:0][OutstandingW-1:0] stale_q;
  logic [NumDmaRings-1:0][            31:0] pending_q;
  logic [NumDmaRings-1:0][            31:0] used_q;
  logic [NumDmaRings-1:0][            31:0] ring_size;
  logic [NumDmaRings-1:0][   RingSlotW-1:0] slot_mask;

  always_comb begin
    for (int r = 0; r < NumDmaRings; r++) begin
      if (32'(ring_ctrl_i.size_log2[r]) > RingSizeLog2Max) begin
        ring_size[r] = 32'(1) << RingSizeLog2Max;
      end else begin
        ring_size[r] = 32'(1) << ring_ctrl_i.size_log2[r];
      end
      slot_mask[r] = RingSlotW'(ring_size[r] - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      used_q    <= '0;
    end else begin
      for (int r = 0; r < NumDmaRings; r++) begin
        pending_q[r] <= write_index_q[r] + 32'(live_q[r]);
        used_q[r]    <= pending_q[r] - ring_ctrl_i.read_index[r];
      end
    end
  end

  // Ring syncs and restarts
  // A sync moves the write index, and the occupancy pipeline takes two more edges to follow it, so
  // the ring is passed over until then. Otherwise a record right behind the sync would go to the
  // slot of the old write index. A halted ring's responses lower its occupancy, and the second
  // stage can still hold the last of them in the cycle after a restart, so that cycle is skipped
  // too.
  logic [NumDmaRings-1:0][1:0] sync_q;
  logic [NumDmaRings-1:0]      restarted_q;
  logic [NumDmaRings-1:0]      settling;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      for (int r = 0; r < NumDmaRings; r++) begin
        sync_q[r] <= {sync_q[r][0], ring_ctrl_i.sync[r]};
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumDmaRings; r++) begin
      settling[r] = ring_ctrl_i.sync[r] || (sync_q[r] != '0) || restarted_q[r];
    end
  end

  // Arbitration
  logic [OutstandingW-1:0] outstanding_q;
  logic [ NumDmaRings-1:0] halted_q;
  logic                    aw_busy_q;
  logic [     SourceW-1:0] last_src_q;
  logic [  NumSources-1:0] has_record;
  logic [  NumSources-1:0] must_drop;
  logic [  NumSources-1:0] eligible;
  logic                    pick_valid;
  logic [     SourceW-1:0] pick;
  logic                    issue;
  logic                    drop;
  logic                    drop_full;
  logic [      AxiIdW-1:0] pick_ring;

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      has_record[s] = (aw_ptr_q[s] != wr_ptr_q[s]);
      must_drop[s] = !ring_ctrl_i.enable[s] || halted_q[s] || (used_q[s] == ring_size[s]);
      eligible[s]   = has_record[s] && !settling[s]
          && (must_drop[s] ? (aw_ptr_q[s] == rd_ptr_q[s]) : (32'(outstanding_q) < MaxOutstanding));
    end
    // Round robin from the source after the last one served
    pick_valid = 1'b0;
    pick       = '0;
    for (int k = NumSources; k >= 1; k--) begin
      logic [SourceW:0] candidate;
      candidate = {1'b0, last_src_q} + (SourceW + 1)'(k);
      if (candidate >= (SourceW + 1)'(NumSources)) begin
        candidate = candidate - (SourceW + 1)'(NumSources);
      end
      if (eligible[candidate[SourceW-1:0]]) begin
        pick_valid = 1'b1;
        pick       = candidate[SourceW-1:0];
      end
    end
  end

  assign issue     = armed_q && !aw_busy_q && pick_valid && !must_drop[pick];
  assign drop      = armed_q && !aw_busy_q && pick_valid && must_drop[pick];
  assign pick_ring = AxiIdW'(pick);
  assign drop_full = drop && ring_ctrl_i.enable[pick_ring] && !halted_q[pick_ring];

  // AW pipeline
  localparam int unsigned AwStageW = 2;
  localparam logic [AwStageW-1:0] AwSlot = 2'd1;
  localparam logic [AwStageW-1:0] AwLow = 2'd2;
  localparam logic [AwStageW-1:0] AwOut = 2'd3;

  logic [ AwStageW-1:0] aw_stage_q;
  logic [  SourceW-1:0] aw_src_q;
  logic [RingSlotW-1:0] aw_slot_q;
  logic [         32:0] aw_low_q;
  logic [ AxiAddrW-1:0] awaddr_q;
  logic                 awvalid_q;
  logic                 aw_done;
  logic [         31:0] slot_offset;
  logic [   AxiIdW-1:0] aw_ring;

  assign aw_done     = awvalid_q && m_axi_awready_i;
  assign slot_offset = 32'(aw_slot_q) << RecordOffsetW;
  assign aw_ring     = AxiIdW'(aw_src_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_busy_q  <= 1'b0;
      aw_stage_q <= '0;
      aw_src_q   <= '0;
      aw_slot_q  <= '0;
      aw_low_q   <= '0;
      awaddr_q   <= '0;
      awvalid_q  <= 1'b0;
      last_src_q <= '0;
    end else begin
      if (issue || drop) begin
        last_src_q <= pick;
      end
      if (issue) begin
        aw_busy_q  <= 1'b1;
        aw_stage_q <= AwSlot;
        aw_src_q   <= pick;
        aw_slot_q  <= pending_q[pick_ring][RingSlotW-1:0] & slot_mask[pick_ring];
      end
      unique case (aw_stage_q)
        AwSlot: begin
          aw_low_q   <= {1'b0, ring_ctrl_i.base[aw_ring][31:0]} + {1'b0, slot_offset};
          aw_stage_q <= AwLow;
        end
        AwLow: begin
          awaddr_q <= {ring_ctrl_i.base[aw_ring][AxiAddrW-1:32] + 8'(aw_low_q[32]), aw_low_q[31:0]};
          awvalid_q <= 1'b1;
          aw_stage_q <= AwOut;
        end
        AwOut: begin
          if (aw_done) begin
            awvalid_q  <= 1'b0;
            aw_busy_q  <= 1'b0;
            aw_stage_q <= '0;
          end
        end
        default: ;
      endcase
    end
  end

  // W order queue
  logic [MaxOutstanding-1:0][SourceW-1:0] order_q;
  logic [      OrderAddrW:0]              order_wr_q;
  logic [      OrderAddrW:0]              order_rd_q;
  logic                                   order_empty;
  logic                                   order_pop;

  assign order_empty = (order_wr_q == order_rd_q);
  assign order_head  = order_q[order_rd_q[OrderAddrW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q    <= '0;
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else begin
      if (aw_done) begin
        order_q[order_wr_q[OrderAddrW-1:0]] <= aw_src_q;
        order_wr_q                          <= order_wr_q + 1'b1;
      end
      if (order_pop) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
    end
  end

  // W beats
  localparam int unsigned WStateW = 2;
  localparam logic [WStateW-1:0] WIdle = 2'd0;
  localparam logic [WStateW-1:0] WLoad = 2'd1;
  localparam logic [WStateW-1:0] WSend = 2'd2;

  logic    [ WStateW-1:0] w_state_q;
  logic    [ SourceW-1:0] w_src_q;
  logic    [   BeatW-1:0] beat_q;
  logic    [AxiDataW-1:0] wdata_q;
  logic                   wvalid_q;
  logic                   wlast_q;
  record_t                w_record;
  logic    [   BeatW-1:0] next_beat;

  assign w_fetch   = (w_state_q == WIdle) && !order_empty && !ram_write;
  assign w_record  = ram_rdata;
  assign next_beat = beat_q + 1'b1;
  assign order_pop = wvalid_q && m_axi_wready_i && wlast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_state_q <= WIdle;
      w_src_q   <= '0;
      beat_q    <= '0;
      wdata_q   <= '0;
      wvalid_q  <= 1'b0;
      wlast_q   <= 1'b0;
    end else begin
      unique case (w_state_q)
        WIdle: begin
          if (w_fetch) begin
            w_src_q   <= order_head;
            w_state_q <= WLoad;
          end
        end
        WLoad: begin
          wdata_q   <= w_record[0+:AxiDataW];
          beat_q    <= '0;
          wvalid_q  <= 1'b1;
          wlast_q   <= 1'b0;
          w_state_q <= WSend;
        end
        WSend: begin
          if (m_axi_wready_i) begin
            if (wlast_q) begin
              wvalid_q  <= 1'b0;
              wlast_q   <= 1'b0;
              w_state_q <= WIdle;
            end else begin
              beat_q  <= next_beat;
              wdata_q <= w_record[32'(next_beat)*AxiDataW+:AxiDataW];
              wlast_q <= (next_beat == LastBeat);
            end
          end
        end
        default: w_state_q <= WIdle;
      endcase
    end
  end

  // FIFO pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      aw_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      for (int s = 0; s < NumSources; s++) begin
        if (fifo_push[s]) begin
          wr_ptr_q[s] <= wr_ptr_q[s] + 1'b1;
        end
        if ((issue || drop) && (pick == SourceW'(s))) begin
          aw_ptr_q[s] <= aw_ptr_q[s] + 1'b1;
        end
        if ((drop && (pick == SourceW'(s))) || (order_pop && (w_src_q == SourceW'(s)))) begin
          rd_ptr_q[s] <= rd_ptr_q[s] + 1'b1;
        end
      end
    end
  end

  // Write responses and ring state
  logic [OutstandingW-1:0]       outstanding_d;
  logic                          bready_q;
  logic                          b_done;
  logic                          b_error;
  logic [ NumDmaRings-1:0][ 1:0] resp_q;
  logic [ NumDmaRings-1:0][31:0] drops_q;
  logic                          ring_full_q;
  logic                          ring_error_q;
  logic [ NumDmaRings-1:0]       busy_ring;
  logic [ NumDmaRings-1:0]       restart;

  assign b_done        = m_axi_bvalid_i && bready_q;
  assign b_error       = b_done && m_axi_bresp_i[1];

  // A restart waits for the ring to drain
  assign restart       = ring_ctrl_i.restart & ~busy_ring;

  // BREADY is high only while a burst is outstanding, which also keeps our clock running, so no
  // response can be taken on an edge that we do not see.
  assign outstanding_d = outstanding_q + OutstandingW'(issue) - OutstandingW'(b_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q      <= 1'b0;
      outstanding_q <= '0;
      write_index_q <= '0;
      live_q        <= '0;
      stale_q       <= '0;
      halted_q      <= '0;
      restarted_q   <= '0;
      resp_q        <= '0;
      drops_q       <= '0;
      ring_full_q   <= 1'b0;
      ring_error_q  <= 1'b0;
    end else begin
      bready_q      <= outstanding_d != '0;
      outstanding_q <= outstanding_d;
      restarted_q   <= restart & halted_q;
      ring_full_q   <= drop_full;
      ring_error_q  <= b_error;
      for (int r = 0; r < NumDmaRings; r++) begin
        logic       issue_here;
        logic       b_here;
        logic       b_stale;
        logic       b_live;
        logic       b_uncovered;
        logic [2:0] drop_count;
        issue_here = issue && (32'(pick) == r);
        b_here = b_done && (32'(m_axi_bid_i) == r);
        b_stale = b_here && (stale_q[r] != '0);
        b_live = b_here && (stale_q[r] == '0);

        // Records the write index will never cover
        // From an error until the restart, every live burst is counted as its response comes in,
        // the failed one included. A sync in that time makes the rest old, so they are counted
        // at the sync.
        b_uncovered = b_live && !ring_ctrl_i.sync[r] && (halted_q[r] || m_axi_bresp_i[1]);
        drop_count = 3'(r < NumSources && fifo_overflow[r % NumSources]) +
            3'(drop && (32'(pick) == r)) + 3'(b_uncovered);
        if (ring_ctrl_i.sync[r] && halted_q[r]) begin
          drop_count = drop_count + 3'(live_q[r]);
        end

        // Enable generations
        // Responses of one ring return in order, so after a sync the next stale_q responses of
        // the ring are those of the bursts it found in flight. A response in the sync cycle is
        // one of them.
        if (ring_ctrl_i.sync[r]) begin
          live_q[r]  <= '0;
          stale_q[r] <= live_q[r] + stale_q[r] - OutstandingW'(b_here);
        end else begin
          live_q[r]  <= live_q[r] + OutstandingW'(issue_here) - OutstandingW'(b_live);
          stale_q[r] <= stale_q[r] - OutstandingW'(b_stale);
        end

        if (ring_ctrl_i.sync[r]) begin
          write_index_q[r] <= ring_ctrl_i.read_index[r];
        end else if (b_live && !m_axi_bresp_i[1] && !halted_q[r]) begin
          write_index_q[r] <= write_index_q[r] + 1'b1;
        end

        if (b_here && m_axi_bresp_i[1]) begin
          halted_q[r] <= 1'b1;
          resp_q[r]   <= m_axi_bresp_i;
        end else if (restart[r]) begin
          halted_q[r] <= 1'b0;
          resp_q[r]   <= '0;
        end

        // Saturating drop count
        if (ring_ctrl_i.drops_clear[r]) begin
          drops_q[r] <= 32'(drop_count);
        end else if (drops_q[r] > ~32'(drop_count)) begin
          drops_q[r] <= '1;
        end else begin
          drops_q[r] <= drops_q[r] + 32'(drop_count);
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumDmaRings; r++) begin
      busy_ring[r] = (live_q[r] != '0) || (stale_q[r] != '0);
    end
  end

  // Work inside the writer
  // The ring occupancy takes two edges to follow a write response or a ring register pulse,
  // so the clock runs two cycles past the last of them.
  logic       held;
  logic       work;
  logic [1:0] tail_q;

  assign held = !armed_q || (wr_ptr_q != rd_ptr_q) || (stage_valid_q != '0) || aw_busy_q
      || (outstanding_q != '0) || (w_state_q != WIdle) || !order_empty || ring_full_q
      || ring_error_q;
  assign work = held || (ring_ctrl_i.sync != '0) || (ring_ctrl_i.restart != '0) || (ring_ctrl_i.drops_clear != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else begin
      tail_q <= {tail_q[0], work};
    end
  end

  assign busy_o                    = work || (tail_q != '0);

  // Outputs
  assign ring_status_o.write_index = write_index_q;
  assign ring_status_o.drops       = drops_q;
  assign ring_status_o.halted      = halted_q;
  assign ring_status_o.resp        = resp_q;
  assign ring_status_o.busy        = busy_ring;
  assign ring_status_o.full        = ring_full_q;
  assign ring_status_o.error       = ring_error_q;
  assign m_axi_awid_o              = aw_ring;
  assign m_axi_awaddr_o            = awaddr_q;
  assign m_axi_awlen_o             = BurstLen;
  assign m_axi_awsize_o            = BurstSize;
  assign m_axi_awburst_o           = BurstIncr;
  assign m_axi_awlock_o            = 1'b0;
  assign m_axi_awcache_o           = CacheModifiableBufferable;
  assign m_axi_awprot_o            = 3'b000;
  assign m_axi_awvalid_o           = awvalid_q;
  assign m_axi_wdata_o             = wdata_q;
  assign m_axi_wstrb_o             = '1;
  assign m_axi_wlast_o             = wlast_q;
  assign m_axi_wvalid_o            = wvalid_q;
  assign m_axi_bready_o            = bready_q;

  // AXI protocol
  `MSL_ASSERT_HANDSHAKE(AwChannel, awvalid_q, m_axi_awready_i, {m_axi_awid_o, awaddr_q}, clk_i,
                        rst_ni)
  `MSL_ASSERT_HANDSHAKE(WChannel, wvalid_q, m_axi_wready_i, {wdata_q, wlast_q}, clk_i, rst_ni)
  `MSL_ASSERT(LastOnEighthBeat, wvalid_q |-> (wlast_q == (beat_q == LastBeat)), clk_i, rst_ni)
  `MSL_ASSERT(OutstandingLimit, 32'(outstanding_q) <= MaxOutstanding, clk_i, rst_ni)
  `MSL_ASSERT(NoPageCrossing,
              awvalid_q |-> (32'(awaddr_q[PageW-1:0]) + RecordBeats * AxiDataW / 8 <= (1 << PageW)),
              clk_i, rst_ni)
  `MSL_ASSERT(RecordAligned, awvalid_q |-> awaddr_q[RecordOffsetW-1:0] == '0, clk_i, rst_ni)
  `MSL_ASSERT(ResponseExpected,
              m_axi_bvalid_i |-> (32'(m_axi_bid_i) < NumDmaRings) && busy_ring[m_axi_bid_i], clk_i,
              rst_ni)
  `MSL_ASSERT(NoIssueOnSync, !(issue && ring_ctrl_i.sync[pick_ring]), clk_i, rst_ni)
  `MSL_ASSERT(OrderQueueBound, (order_wr_q - order_rd_q) <= (OrderAddrW + 1)'(MaxOutstanding),
              clk_i, rst_ni)
  `MSL_ASSERT(NoTransferAfterReset, !armed_q |-> !awvalid_q && !wvalid_q && !bready_q, clk_i,
              rst_ni)
  `MSL_ASSERT(BreadyWhileOutstanding, bready_q |-> outstanding_q != '0, clk_i, rst_ni)

  // Record RAM port
  `MSL_ASSERT(StagingNoOverflow, (fifo_push & stage_valid_q & ~stage_write) == '0, clk_i, rst_ni)
  `MSL_ASSERT(NoFetchOnWrite, !(ram_write && w_fetch), clk_i, rst_ni)
`ifndef SYNTHESIS
  // Rows holding a record that has reached the RAM, kept apart from the staging logic
  logic [RamDepth-1:0] row_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_written_q <= '0;
    end else begin
      for (int s = 0; s < NumSources; s++) begin
        if (fifo_push[s]) begin
          row_written_q[s*FIFO_DEPTH+32'(wr_ptr_q[s][FifoAddrW-1:0])] <= 1'b0;
        end
      end
      if (ram_write) begin
        row_written_q[ram_addr] <= 1'b1;
      end
    end
  end

  `MSL_ASSERT(FetchAfterWrite, w_fetch |-> row_written_q[ram_addr], clk_i, rst_ni)

  // Per-ring counts against the shared one
  logic [31:0] inflight_total;

  always_comb begin
    inflight_total = '0;
    for (int r = 0; r < NumDmaRings; r++) begin
      inflight_total = inflight_total + 32'(live_q[r]) + 32'(stale_q[r]);
    end
  end

  `MSL_ASSERT(InflightSum, inflight_total == 32'(outstanding_q), clk_i, rst_ni)

  // Cycles each record has spent in its staging register
  logic [NumSources-1:0][1:0] stage_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_age_q <= '0;
    end else begin
      for (int s = 0; s < NumSources; s++) begin
        if (fifo_push[s] || !stage_valid_q[s]) begin
          stage_age_q[s] <= '0;
        end else if (stage_age_q[s] != '1) begin
          stage_age_q[s] <= stage_age_q[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < NumSources; s++) begin : gen_stage_check
    `MSL_ASSERT(StagedForThreeCycles, stage_valid_q[s] |-> stage_age_q[s] <= 2'd2, clk_i, rst_ni)
  end

  // Record spacing at the inputs
  // We count our own clock cycles, so a record that finds the writer at rest for two cycles
  // restarts the count. The gate may have stopped our clock during that rest, and a writer at
  // rest holds nothing that the record could overwrite.
  localparam int unsigned GapCountW = 4;
  localparam logic [NumSources-1:0][GapCountW-1:0] MinSpacing = {
    GapCountW'(NavSpacing), GapCountW'(MeasSpacing), GapCountW'(EpochSpacing)
  };

  logic [NumSources-1:0][GapCountW-1:0] since_q;
  logic                                 resting;

  assign resting = !held && (tail_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '1;
    end else begin
      for (int s = 0; s < NumSources; s++) begin
        if (src_valid[s]) begin
          since_q[s] <= GapCountW'(1);
        end else if (since_q[s] != '1) begin
          since_q[s] <= since_q[s] + 1'b1;
        end
      end
    end
  end

  `MSL_ASSERT(EpochSpacingKept, epoch_valid_i && !resting |-> since_q[0] >= MinSpacing[0], clk_i,
              rst_ni)
  `MSL_ASSERT(MeasSpacingKept, meas_valid_i && !resting |-> since_q[1] >= MinSpacing[1], clk_i,
              rst_ni)
  `MSL_ASSERT(NavSpacingKept, nav_valid_i && !resting |-> since_q[2] >= MinSpacing[2], clk_i,
              rst_ni)
`endif
  `MSL_ASSERT_KNOWN(StrobesKnown, {epoch_valid_i, meas_valid_i, m_axi_bvalid_i}, clk_i, rst_ni)

endmodule
