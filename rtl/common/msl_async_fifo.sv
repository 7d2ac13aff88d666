// Dual-clock sample FIFO with Gray pointers and a clear handshake between the domains
//
// Words are stored in a flop array and the pointers cross in Gray code. A reset of either
// side alone flushes the whole FIFO through a four-phase handshake of synchronized levels.
// The read side owns it: it raises its request after its own reset or when it sees the
// write side clearing, the write side zeros its pointer and acknowledges, and neither side moves
// again until the request and the acknowledge have both dropped, so the pointers restart at
// zero as a pair and no word from before the clear is read after it.
`include "msl_assert.svh"

module msl_async_fifo #(
    parameter int unsigned WIDTH = 72,
    parameter int unsigned DEPTH = 16
) (
    // Write side
    input  logic             wr_clk_i,
    input  logic             wr_rst_ni,
    input  logic             wr_valid_i,
    input  logic [WIDTH-1:0] wr_data_i,
    output logic             wr_ready_o,
    output logic             wr_clearing_o,

    // Read side
    input  logic             rd_clk_i,
    input  logic             rd_rst_ni,
    output logic             rd_valid_o,
    output logic [WIDTH-1:0] rd_data_o,
    input  logic             rd_ready_i,
    output logic             rd_clearing_o
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned StateSyncStages = 2;
  // The pointers take one stage more than the write state. An asynchronous reset zeros
  // the write pointer and changes the write state together, and the read side must see
  // the state first so that it never compares against a half-reset pointer.
  localparam int unsigned PtrSyncStages = StateSyncStages + 1;

  // Write-side states in Gray order Run, Clear, Ack, Leave
  localparam int unsigned WrStateW = 2;
  localparam logic [WrStateW-1:0] WrRun = 2'b00;
  localparam logic [WrStateW-1:0] WrClear = 2'b01;
  localparam logic [WrStateW-1:0] WrAck = 2'b11;
  localparam logic [WrStateW-1:0] WrLeave = 2'b10;

  // Read-side states, with the request as its own state bit
  localparam int unsigned RdStateW = 3;
  localparam int unsigned ReqBit = 0;
  localparam logic [RdStateW-1:0] RdRun = 3'b000;
  localparam logic [RdStateW-1:0] RdStart = 3'b010;
  localparam logic [RdStateW-1:0] RdRequest = 3'b001;
  localparam logic [RdStateW-1:0] RdWait = 3'b100;

  // Parameter checks
  if ((DEPTH < 4) || (DEPTH != (1 << AddrW))) begin : gen_depth_check
    $error("msl_async_fifo needs a power-of-two DEPTH of at least 4");
  end

  function automatic logic [PtrW-1:0] bin_to_gray(logic [PtrW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  logic [   WIDTH-1:0] mem_q             [DEPTH];

  logic [WrStateW-1:0] wr_state_q;
  logic [WrStateW-1:0] wr_state_d;
  logic [    PtrW-1:0] wr_bin_q;
  logic [    PtrW-1:0] wr_bin_d;
  logic [    PtrW-1:0] wr_gray_q;
  logic [    PtrW-1:0] rd_gray_wr_sync;
  logic                clear_req_wr_sync;
  logic                wr_full;
  logic                wr_push;

  logic [RdStateW-1:0] rd_state_q;
  logic [RdStateW-1:0] rd_state_d;
  logic [    PtrW-1:0] rd_bin_q;
  logic [    PtrW-1:0] rd_bin_d;
  logic [    PtrW-1:0] rd_gray_q;
  logic [    PtrW-1:0] wr_gray_rd_sync;
  logic [WrStateW-1:0] wr_state_rd_sync;
  logic                rd_active;
  logic                rd_empty;
  logic                rd_pop;

  // Crossings into the write domain
  msl_sync_bit #(
      .WIDTH      (1),
      .STAGES     (StateSyncStages),
      .RESET_VALUE(1'b0)
  ) u_sync_clear_req (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_state_q[ReqBit]),
      .q_o   (clear_req_wr_sync)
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

  // Write clear handshake
  always_comb begin
    wr_state_d = wr_state_q;
    unique case (wr_state_q)
      WrRun:   if (clear_req_wr_sync) wr_state_d = WrClear;
      WrClear: if (clear_req_wr_sync) wr_state_d = WrAck;
      WrAck:   if (!clear_req_wr_sync) wr_state_d = WrLeave;
      default: wr_state_d = WrRun;
    endcase
  end

  // Write pointer
  assign wr_full       = wr_gray_q == {~rd_gray_wr_sync[PtrW-1-:2], rd_gray_wr_sync[PtrW-3:0]};
  assign wr_ready_o    = (wr_state_q == WrRun) && !clear_req_wr_sync && !wr_full;
  assign wr_push       = wr_valid_i && wr_ready_o;
  assign wr_clearing_o = wr_state_q != WrRun;

  always_comb begin
    if (wr_state_d != WrRun) begin
      wr_bin_d = '0;
    end else begin
      wr_bin_d = wr_bin_q + PtrW'(wr_push);
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_state_q <= WrClear;
      wr_bin_q   <= '0;
      wr_gray_q  <= '0;
    end else begin
      wr_state_q <= wr_state_d;
      wr_bin_q   <= wr_bin_d;
      wr_gray_q  <= bin_to_gray(wr_bin_d);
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
      .WIDTH      (WrStateW),
      .STAGES     (StateSyncStages),
      .RESET_VALUE(WrAck)
  ) u_sync_wr_state (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_state_q),
      .q_o   (wr_state_rd_sync)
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
  // A request is raised only after a state other than Ack has been seen, because an Ack
  // still in flight from the previous handshake must not be taken for the answer. Clear
  // seen from Wait means the write side was reset after acknowledging and lost the request.
  always_comb begin
    rd_state_d = rd_state_q;
    unique case (rd_state_q)
      RdRun:     if (wr_state_rd_sync != WrRun) rd_state_d = RdStart;
      RdStart:   if (wr_state_rd_sync != WrAck) rd_state_d = RdRequest;
      RdRequest: if (wr_state_rd_sync == WrAck) rd_state_d = RdWait;
      RdWait: begin
        if (wr_state_rd_sync == WrRun) begin
          rd_state_d = RdRun;
        end else if (wr_state_rd_sync == WrClear) begin
          rd_state_d = RdRequest;
        end
      end
      default:   rd_state_d = RdStart;
    endcase
  end

  // Read pointer
  assign rd_active     = (rd_state_q == RdRun) && (wr_state_rd_sync == WrRun);
  assign rd_empty      = rd_gray_q == wr_gray_rd_sync;
  assign rd_valid_o    = rd_active && !rd_empty;
  assign rd_pop        = rd_valid_o && rd_ready_i;
  assign rd_data_o     = mem_q[rd_bin_q[AddrW-1:0]];
  assign rd_clearing_o = !rd_active;

  always_comb begin
    if (rd_state_d != RdRun) begin
      rd_bin_d = '0;
    end else begin
      rd_bin_d = rd_bin_q + PtrW'(rd_pop);
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_state_q <= RdStart;
      rd_bin_q   <= '0;
      rd_gray_q  <= '0;
    end else begin
      rd_state_q <= rd_state_d;
      rd_bin_q   <= rd_bin_d;
      rd_gray_q  <= bin_to_gray(rd_bin_d);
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
  `MSL_ASSERT_KNOWN(WrControlKnown, {wr_valid_i, wr_ready_o, wr_state_q}, wr_clk_i, wr_rst_ni)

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
  `MSL_ASSERT(RdStateLegal, rd_state_q inside {RdRun, RdStart, RdRequest, RdWait}, rd_clk_i,
              rd_rst_ni)
  `MSL_ASSERT_KNOWN(RdValidKnown, rd_valid_o, rd_clk_i, rd_rst_ni)

`ifdef FORMAL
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

  always_ff @(posedge wr_clk_i) begin
    if (wr_rst_ni) begin
      if (wr_clearing_o) begin
        assert (wr_bin_q == '0 && wr_gray_q == '0);
      end
      if (!wr_clearing_o) begin
        assert (((wr_gray_q ^ $past(wr_gray_q)) & ((wr_gray_q ^ $past(wr_gray_q)) - 1'b1)) == '0);
      end
      if (wr_push && wr_fresh_q) begin
        assert (wr_bin_q == '0);
      end
    end
  end

  always_ff @(posedge rd_clk_i) begin
    if (rd_rst_ni) begin
      if (rd_state_q != RdRun) begin
        assert (rd_bin_q == '0 && rd_gray_q == '0);
      end
      if (rd_pop && rd_fresh_q) begin
        assert (rd_bin_q == '0);
      end
      if (rd_valid_o) begin
        assert (!rd_empty);
      end
    end
  end
`endif

endmodule
