// Dual-clock sample FIFO with Gray pointers and a numbered clear handshake
//
// Words sit in a flop array and the pointers cross in Gray code. A reset of either side
// flushes both, because the read side then asks for a new 2-bit Gray request number and
// reads again only once the write side has zeroed its pointer and echoed that number back.
// The write side also publishes whether it is open and how often it has served, so the read
// side sees every zeroing even when the write side reopens within one read cycle. With RD_GATED
// the read side's state runs on a gated clock and asks for it while the FIFO holds a word or
// the clear handshake runs, and only its synchronizers stay on the free-running read clock.
// The write side takes no word while it sees the read side in reset, and when it closes it
// reports how many of its words the read side never took, so that its user can count them.
`include "msl_assert.svh"

module msl_async_fifo #(
    parameter int unsigned WIDTH    = 72,
    parameter int unsigned DEPTH    = 16,
    parameter bit          RD_GATED = 1'b0
) (
    // Write side
    input  logic                     wr_clk_i,
    input  logic                     wr_rst_ni,
    input  logic                     wr_valid_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    output logic                     wr_ready_o,
    output logic                     wr_clearing_o,
    output logic [$clog2(DEPTH)+1:0] wr_dropped_o,

    // Read side
    input  logic             rd_clk_i,
    input  logic             rd_gated_clk_i,
    input  logic             rd_rst_ni,
    output logic             rd_clk_req_o,
    output logic             rd_valid_o,
    output logic [WIDTH-1:0] rd_data_o,
    input  logic             rd_ready_i,
    output logic             rd_clearing_o,

    // Scan
    input logic test_mode_i
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned PtrW = AddrW + 1;
  // A clear can find a little more than DEPTH words, so the counts behind it take one bit more
  localparam int unsigned TakenW = PtrW + 1;
  localparam int unsigned SeqW = 2;
  localparam int unsigned SyncStages = 2;
  // The pointers take one stage more than the handshake, so that the read side sees the
  // write side close (and stops reading) before a zeroed write pointer can reach it.
  localparam int unsigned PtrSyncStages = SyncStages + 1;
  // Cycles the read side waits with a matching acknowledge before it reads again. The zeroed
  // write pointer is one stage behind the acknowledge and may be caught half-way, so it needs
  // two more samples. The wait also outlasts any close of the write side that a slower write
  // clock could still make for a request number left in its synchronizer.
  localparam int unsigned SettleCycles = SyncStages + 2;
  localparam int unsigned CountW = $clog2(SettleCycles + 1);

  // Write-side states
  localparam int unsigned WrStateW = 2;
  localparam logic [WrStateW-1:0] WrBoot = 2'd0;
  localparam logic [WrStateW-1:0] WrFresh = 2'd1;
  localparam logic [WrStateW-1:0] WrHold = 2'd2;
  localparam logic [WrStateW-1:0] WrOpen = 2'd3;

  // Read-side states
  localparam int unsigned RdStateW = 2;
  localparam logic [RdStateW-1:0] RdBoot = 2'd0;
  localparam logic [RdStateW-1:0] RdWait = 2'd1;
  localparam logic [RdStateW-1:0] RdSettle = 2'd2;
  localparam logic [RdStateW-1:0] RdRun = 2'd3;

  // Parameter checks
  if ((DEPTH < 4) || (DEPTH != (1 << AddrW))) begin : gen_depth_check
    $error("msl_async_fifo needs a power-of-two DEPTH of at least 4");
  end

  function automatic logic [PtrW-1:0] bin_to_gray(logic [PtrW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [TakenW-1:0] taken_to_gray(logic [TakenW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [TakenW-1:0] taken_from_gray(logic [TakenW-1:0] gray);
    logic [TakenW-1:0] bin;
    bin[TakenW-1] = gray[TakenW-1];
    for (int i = TakenW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // One Gray step forward (00, 01, 11, 10)
  function automatic logic [SeqW-1:0] seq_next(logic [SeqW-1:0] seq);
    return {seq[0], ~seq[1]};
  endfunction

  // One Gray step back
  function automatic logic [SeqW-1:0] seq_prev(logic [SeqW-1:0] seq);
    return {~seq[0], seq[1]};
  endfunction

  // Two Gray steps, which for two bits is the complement
  function automatic logic [SeqW-1:0] seq_skip(logic [SeqW-1:0] seq);
    return ~seq;
  endfunction

  logic [   WIDTH-1:0] mem_q               [DEPTH];

  logic [WrStateW-1:0] wr_state_q;
  logic [WrStateW-1:0] wr_state_d;
  logic [  CountW-1:0] wr_count_q;
  logic [  CountW-1:0] wr_count_d;
  logic [    SeqW-1:0] ack_q;
  logic [    SeqW-1:0] ack_d;
  logic [    SeqW-1:0] serve_count_q;
  logic                wr_open;
  logic [    PtrW-1:0] wr_bin_q;
  logic [    PtrW-1:0] wr_bin_d;
  logic [    PtrW-1:0] wr_gray_q;
  logic [    PtrW-1:0] rd_gray_wr_sync;
  logic [    SeqW-1:0] req_wr_sync;
  logic                wr_full;
  logic                wr_push;
  logic                rd_up_wr_sync;
  logic [  TakenW-1:0] taken_gray_wr_sync;
  logic [  TakenW-1:0] taken_wr;
  logic [  TakenW-1:0] pushed_q;
  logic [  TakenW-1:0] pushed_d;
  logic                closing_q;

  logic [RdStateW-1:0] rd_state_q;
  logic [RdStateW-1:0] rd_state_d;
  logic [  CountW-1:0] rd_count_q;
  logic [  CountW-1:0] rd_count_d;
  logic [    SeqW-1:0] req_q;
  logic [    SeqW-1:0] req_d;
  logic [    SeqW-1:0] base_q;
  logic [    SeqW-1:0] base_d;
  logic [    SeqW-1:0] ack_rd_sync;
  logic                open_rd_sync;
  logic [    SeqW-1:0] serve_count_rd_sync;
  logic [    SeqW-1:0] serve_base_q;
  logic [    SeqW-1:0] serve_base_d;
  logic                rd_served;
  logic                rd_stale;
  logic [    PtrW-1:0] rd_bin_q;
  logic [    PtrW-1:0] rd_bin_d;
  logic [    PtrW-1:0] rd_gray_q;
  logic [    PtrW-1:0] wr_gray_rd_sync;
  logic                rd_active;
  logic                rd_empty;
  logic                rd_pop;
  logic                rd_up_q;
  logic                rd_pop_q;
  logic                taken_rst_n;
  logic [  TakenW-1:0] taken_bin_q;
  logic [  TakenW-1:0] taken_gray_q;

  // Read-side state clock
  logic                rd_state_clk;

  if (RD_GATED) begin : gen_rd_gated
    assign rd_state_clk = rd_gated_clk_i;
  end else begin : gen_rd_free
    logic unused_gated_clk;

    assign rd_state_clk     = rd_clk_i;
    assign unused_gated_clk = rd_gated_clk_i;
  end

  // Crossings into the write domain
  msl_sync_bit #(
      .WIDTH      (SeqW),
      .STAGES     (SyncStages),
      .RESET_VALUE('0)
  ) u_sync_req (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (req_q),
      .q_o   (req_wr_sync)
  );

  msl_sync_bit #(
      .WIDTH      (PtrW),
      .STAGES     (PtrSyncStages),
      .RESET_VALUE('0)
  ) u_sync_rd_ptr (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_wr_sync)
  );

  // The taken count has the request's stages, so a close sees it final one cycle after the
  // request that caused it. The up level shuts the write side within two cycles of a read
  // reset, and the words it takes before then are counted at the clear.
  msl_sync_bit #(
      .WIDTH      (TakenW + 1),
      .STAGES     (SyncStages),
      .RESET_VALUE('0)
  ) u_sync_taken (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   ({rd_up_q, taken_gray_q}),
      .q_o   ({rd_up_wr_sync, taken_gray_wr_sync})
  );

  // Write clear handshake
  // We only serve a request two steps past our own acknowledge, which is how the read side
  // makes every request. Anything else is an older number still in the synchronizer, and
  // serving it after the read side has matched would zero the pointer behind its back.
  // After our own reset we cannot tell whether the request we see was made before it, so we
  // publish one step past it and stay closed until the request moves. The read side only
  // moves it once it has seen us closed.
  always_comb begin
    wr_state_d = wr_state_q;
    wr_count_d = wr_count_q;
    ack_d      = ack_q;
    unique case (wr_state_q)
      WrBoot: begin
        wr_count_d = wr_count_q + 1'b1;
        if (wr_count_q == CountW'(SyncStages)) begin
          ack_d      = seq_next(req_wr_sync);
          wr_state_d = WrFresh;
        end
      end
      WrFresh: begin
        if (req_wr_sync != seq_prev(ack_q)) begin
          ack_d      = req_wr_sync;
          wr_state_d = WrHold;
        end
      end
      WrHold: begin
        if (req_wr_sync == ack_q) begin
          wr_state_d = WrOpen;
        end else if (req_wr_sync == seq_skip(ack_q)) begin
          ack_d = req_wr_sync;
        end
      end
      default: begin
        if (req_wr_sync == seq_skip(ack_q)) begin
          ack_d      = req_wr_sync;
          wr_state_d = WrHold;
        end
      end
    endcase
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_state_q <= WrBoot;
      wr_count_q <= '0;
      ack_q      <= '0;
    end else begin
      wr_state_q <= wr_state_d;
      wr_count_q <= wr_count_d;
      ack_q      <= ack_d;
    end
  end

  // Serve count
  // A stale number served while the read side settles closes us for only two write cycles,
  // which a slower read clock can miss. Each serve steps this Gray count, so the read side
  // still sees that we zeroed unless four serves fit between two of its samples.
  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      serve_count_q <= '0;
    end else if ((wr_state_q != WrBoot) && (ack_d != ack_q)) begin
      serve_count_q <= seq_next(serve_count_q);
    end
  end

  // Write pointer
  assign wr_open       = wr_state_q == WrOpen;
  assign wr_full       = wr_gray_q == {~rd_gray_wr_sync[PtrW-1-:2], rd_gray_wr_sync[PtrW-3:0]};
  assign wr_ready_o    = wr_open && (req_wr_sync == ack_q) && rd_up_wr_sync && !wr_full;
  assign wr_push       = wr_valid_i && wr_ready_o;
  assign wr_clearing_o = !wr_open;

  always_comb begin
    if (wr_state_d != WrOpen) begin
      wr_bin_d = '0;
    end else begin
      wr_bin_d = wr_bin_q + PtrW'(wr_push);
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= bin_to_gray(wr_bin_d);
    end
  end

  // Dropped words
  // We count our pushes on the read side's taken count, and follow that count while closed.
  // One cycle after we close from open the count has settled, and our words beyond it are
  // the ones the clear drops.
  assign taken_wr = taken_from_gray(taken_gray_wr_sync);

  always_comb begin
    if (!wr_open) begin
      pushed_d = taken_wr;
    end else begin
      pushed_d = pushed_q + TakenW'(wr_push);
    end
  end

  assign wr_dropped_o = closing_q ? pushed_q - taken_wr : '0;

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      pushed_q  <= '0;
      closing_q <= 1'b0;
    end else begin
      pushed_q  <= pushed_d;
      closing_q <= wr_open && (wr_state_d != WrOpen);
    end
  end

  // Storage
  always_ff @(posedge wr_clk_i) begin
    if (wr_push) begin
      mem_q[wr_bin_q[AddrW-1:0]] <= wr_data_i;
    end
  end

  // Crossings into the read domain
  msl_sync_bit #(
      .WIDTH      (2 * SeqW + 1),
      .STAGES     (SyncStages),
      .RESET_VALUE('0)
  ) u_sync_ack (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   ({serve_count_q, wr_open, ack_q}),
      .q_o   ({serve_count_rd_sync, open_rd_sync, ack_rd_sync})
  );

  msl_sync_bit #(
      .WIDTH      (PtrW),
      .STAGES     (PtrSyncStages),
      .RESET_VALUE('0)
  ) u_sync_wr_ptr (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_rd_sync)
  );

  // Read clear handshake
  // Every request is two steps past the acknowledge seen when it is made. After our reset we
  // take that value only once the synchronizer has refilled, so it dates from after the
  // reset, and a later acknowledge equal to the request can only come from a serve after it.
  // If the acknowledge moves to anything but the request, the write side was reset or served
  // a number we no longer want, and we ask again from what we see now.
  assign rd_served = open_rd_sync && (ack_rd_sync == req_q) &&
      ((rd_state_q == RdWait) || (serve_count_rd_sync == serve_base_q));
  assign rd_stale = (ack_rd_sync != base_q) && (ack_rd_sync != req_q);

  always_comb begin
    rd_state_d   = rd_state_q;
    rd_count_d   = '0;
    req_d        = req_q;
    base_d       = base_q;
    serve_base_d = serve_base_q;
    unique case (rd_state_q)
      // The synchronizers restart with our reset, so wait until they show the write side
      RdBoot: begin
        rd_count_d = rd_count_q + 1'b1;
        if (rd_count_q == CountW'(SyncStages)) begin
          base_d     = ack_rd_sync;
          req_d      = seq_skip(ack_rd_sync);
          rd_state_d = RdWait;
        end
      end
      RdWait: begin
        if (rd_served) begin
          serve_base_d = serve_count_rd_sync;
          rd_state_d   = RdSettle;
        end else if (rd_stale) begin
          base_d = ack_rd_sync;
          req_d  = seq_skip(ack_rd_sync);
        end
      end
      RdSettle: begin
        rd_count_d = rd_count_q + 1'b1;
        if (!rd_served) begin
          rd_state_d = RdWait;
        end else if (rd_count_q == CountW'(SettleCycles - 1)) begin
          rd_count_d = '0;
          rd_state_d = RdRun;
        end
      end
      default: begin
        if (!rd_served) begin
          base_d     = ack_rd_sync;
          req_d      = seq_skip(ack_rd_sync);
          rd_state_d = RdWait;
        end
      end
    endcase
  end

  always_ff @(posedge rd_state_clk or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_state_q   <= RdBoot;
      rd_count_q   <= '0;
      req_q        <= '0;
      base_q       <= '0;
      serve_base_q <= '0;
    end else begin
      rd_state_q   <= rd_state_d;
      rd_count_q   <= rd_count_d;
      req_q        <= req_d;
      base_q       <= base_d;
      serve_base_q <= serve_base_d;
    end
  end

  // Read pointer
  assign rd_active     = (rd_state_q == RdRun) && rd_served;
  assign rd_empty      = rd_gray_q == wr_gray_rd_sync;
  assign rd_valid_o    = rd_active && !rd_empty;
  assign rd_pop        = rd_valid_o && rd_ready_i;
  assign rd_data_o     = mem_q[rd_bin_q[AddrW-1:0]];
  assign rd_clearing_o = !rd_active;

  // Read clock request
  // Only the synchronizers and these compares run while the read side is stopped. A word in
  // the FIFO, a pop not yet taken, a write side that closes or serves, and every state of the
  // handshake keep the gated clock open, so the state never lags an edge of the write side.
  assign rd_clk_req_o  = (rd_state_q != RdRun) || !rd_served || !rd_empty || rd_pop_q;

  always_comb begin
    if (rd_state_d != RdRun) begin
      rd_bin_d = '0;
    end else begin
      rd_bin_d = rd_bin_q + PtrW'(rd_pop);
    end
  end

  always_ff @(posedge rd_state_clk or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= bin_to_gray(rd_bin_d);
    end
  end

  // Taken count
  // A word counts as taken one read cycle after its pop, once a consumer that registers it
  // has kept it, because a read reset in that cycle loses the word there too. The count must
  // outlive a read reset, so only the write reset clears it, through its own two stages on the
  // read clock. They are written out here because the pin checks of msl_sync_reset fail at the
  // first read edge when the write reset comes from a flop that starts low in simulation.
  logic [SyncStages-1:0] taken_rst_q;

  always_ff @(posedge rd_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      taken_rst_q <= '0;
    end else begin
      taken_rst_q <= {taken_rst_q[SyncStages-2:0], 1'b1};
    end
  end

  assign taken_rst_n = test_mode_i ? wr_rst_ni : taken_rst_q[SyncStages-1];

  always_ff @(posedge rd_state_clk or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_up_q  <= 1'b0;
      rd_pop_q <= 1'b0;
    end else begin
      rd_up_q  <= rd_state_d != RdBoot;
      rd_pop_q <= rd_pop;
    end
  end

  always_ff @(posedge rd_state_clk or negedge taken_rst_n) begin
    if (!taken_rst_n) begin
      taken_bin_q  <= '0;
      taken_gray_q <= '0;
    end else if (rd_pop_q) begin
      taken_bin_q  <= taken_bin_q + 1'b1;
      taken_gray_q <= taken_to_gray(taken_bin_q + 1'b1);
    end
  end

  // Write-side checks
  `MSL_ASSERT(WrNoPushWhenFull, wr_push |-> !wr_full, wr_clk_i, wr_rst_ni)
  `MSL_ASSERT(WrNoPushWhileClearing, wr_clearing_o |-> !wr_ready_o, wr_clk_i, wr_rst_ni)
  `MSL_ASSERT(WrPtrZeroWhileClearing, wr_clearing_o |-> (wr_bin_q == '0) && (wr_gray_q == '0),
              wr_clk_i, wr_rst_ni)
  `MSL_ASSERT(WrGrayOneBit, !wr_clearing_o |-> $onehot0(wr_gray_q ^ $past(wr_gray_q)), wr_clk_i,
              wr_rst_ni)
  `MSL_ASSERT(WrGrayMatchesBin, wr_gray_q == bin_to_gray(wr_bin_q), wr_clk_i, wr_rst_ni)
  `MSL_ASSERT(WrDroppedOnlyAtClose, wr_dropped_o != '0 |-> wr_clearing_o, wr_clk_i, wr_rst_ni)
  `MSL_ASSERT(WrOpenOnlyWhenServed, $rose(wr_open) |-> $past(req_wr_sync) == ack_q, wr_clk_i,
              wr_rst_ni)
  `MSL_ASSERT_KNOWN(WrControlKnown, {wr_valid_i, wr_ready_o, wr_state_q, ack_q}, wr_clk_i,
                    wr_rst_ni)

  // Read-side checks
  `MSL_ASSERT(RdNoPopWhenEmpty, rd_valid_o |-> !rd_empty, rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(RdPtrZeroWhileClearing,
              rd_state_q != RdRun |-> (rd_bin_q == '0) && (rd_gray_q == '0), rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(RdGrayOneBit, rd_state_q == RdRun |-> $onehot0(rd_gray_q ^ $past(rd_gray_q)),
              rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(RdValidHold, rd_valid_o && !rd_ready_i |=> rd_valid_o || rd_clearing_o, rd_clk_i,
              rd_rst_ni)
  `MSL_ASSERT(RdDataHold, rd_valid_o && !rd_ready_i |=> $stable(rd_data_o) || rd_clearing_o,
              rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(RdRequestSkipsAck, rd_state_q inside {RdWait, RdSettle} |-> req_q == seq_skip(base_q),
              rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(RdRunOnlyWhenServed, rd_state_q == RdRun |-> $past(rd_served), rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(RdStillWithoutRequest,
              !rd_clk_req_o |=> $stable({rd_state_q, rd_count_q, req_q, base_q, serve_base_q,
                                         rd_bin_q, rd_up_q, rd_pop_q}), rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(TakenStillWithoutRequest, !rd_clk_req_o |=> $stable(taken_bin_q), rd_clk_i,
              taken_rst_n)
  `MSL_ASSERT_KNOWN(RdValidKnown, rd_valid_o, rd_clk_i, rd_rst_ni)

  `MSL_ASSERT(RdValidOnlyOpen, rd_valid_o |-> !rd_clearing_o, rd_clk_i, rd_rst_ni)

  // First transfer after a clear, kept in simulation and in the formal build
`ifndef SYNTHESIS
  `define MSL_FIFO_FRESH
`elsif FORMAL
  `define MSL_FIFO_FRESH
`endif

`ifdef MSL_FIFO_FRESH
  // Each side makes its first transfer after a clear from address zero
  logic wr_fresh_q;
  logic rd_fresh_q;

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_fresh_q <= 1'b1;
    end else if (wr_clearing_o) begin
      wr_fresh_q <= 1'b1;
    end else if (wr_push) begin
      wr_fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_fresh_q <= 1'b1;
    end else if (rd_clearing_o) begin
      rd_fresh_q <= 1'b1;
    end else if (rd_pop) begin
      rd_fresh_q <= 1'b0;
    end
  end

  `MSL_ASSERT(WrFirstPushAtZero, wr_push && wr_fresh_q |-> wr_bin_q == '0, wr_clk_i, wr_rst_ni)
  `MSL_ASSERT(RdFirstPopAtZero, rd_pop && rd_fresh_q |-> rd_bin_q == '0, rd_clk_i, rd_rst_ni)
`endif
  `undef MSL_FIFO_FRESH

`ifdef FORMAL
  always_ff @(posedge wr_clk_i) begin
    if (wr_rst_ni) begin
      if (wr_clearing_o) begin
        assert (wr_bin_q == '0 && wr_gray_q == '0);
        assert (!wr_ready_o);
      end
      if (!wr_clearing_o) begin
        assert (((wr_gray_q ^ $past(wr_gray_q)) & ((wr_gray_q ^ $past(wr_gray_q)) - 1'b1)) == '0);
      end
      if (wr_push) begin
        assert (!wr_full);
      end
      if (wr_push && wr_fresh_q) begin
        assert (wr_bin_q == '0);
      end
      if (wr_dropped_o != '0) begin
        assert (wr_clearing_o);
      end
    end
  end

  always_ff @(posedge rd_clk_i) begin
    if (rd_rst_ni) begin
      if (rd_state_q != RdRun) begin
        assert (rd_bin_q == '0 && rd_gray_q == '0);
      end
      if (rd_state_q inside {RdWait, RdSettle}) begin
        assert (req_q == seq_skip(base_q));
      end
      if (rd_pop && rd_fresh_q) begin
        assert (rd_bin_q == '0);
      end
      if (rd_valid_o) begin
        assert (!rd_empty);
      end
      if ($past(rd_rst_ni) && !$past(rd_clk_req_o)) begin
        assert (rd_state_q == $past(rd_state_q) && rd_count_q == $past(rd_count_q));
        assert (req_q == $past(req_q) && base_q == $past(base_q));
        assert (serve_base_q == $past(serve_base_q) && rd_bin_q == $past(rd_bin_q));
        assert (rd_up_q == $past(rd_up_q) && rd_pop_q == $past(rd_pop_q));
      end
    end
  end
`endif

endmodule
