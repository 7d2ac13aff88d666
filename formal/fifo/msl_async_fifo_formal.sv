// Formal harness: free resets, bounded clock ratio, tagged payload checked end to end
module msl_async_fifo_formal #(
    localparam int unsigned SeqW    = 4,
    localparam int unsigned Width   = SeqW + 2,
    localparam int unsigned Depth   = 4,
    localparam int unsigned MaxHold = 3
) (
    input logic wr_clk_i,
    input logic rd_clk_i,
    input logic wr_rst_pin_ni,
    input logic rd_rst_pin_ni,
    input logic wr_valid_i,
    input logic rd_ready_i
);

  localparam int unsigned FirstBit = SeqW;
  localparam int unsigned GenBit = SeqW + 1;
  localparam int unsigned HoldW = $clog2(MaxHold + 1);

  (* gclk *)logic             formal_clk;

  logic             wr_rst_n;
  logic             rd_rst_n;
  logic             wr_ready;
  logic             wr_clearing;
  logic             rd_valid;
  logic [Width-1:0] rd_data;
  logic             rd_clearing;
  logic [Width-1:0] wr_data;
  logic             wr_push;
  logic             rd_pop;

  msl_sync_reset u_wr_reset (
      .clk_i      (wr_clk_i),
      .rst_ni     (wr_rst_pin_ni),
      .test_mode_i(1'b0),
      .rst_no     (wr_rst_n)
  );

  msl_sync_reset u_rd_reset (
      .clk_i      (rd_clk_i),
      .rst_ni     (rd_rst_pin_ni),
      .test_mode_i(1'b0),
      .rst_no     (rd_rst_n)
  );

  msl_async_fifo #(
      .WIDTH(Width),
      .DEPTH(Depth)
  ) u_dut (
      .wr_clk_i     (wr_clk_i),
      .wr_rst_ni    (wr_rst_n),
      .wr_valid_i   (wr_valid_i),
      .wr_data_i    (wr_data),
      .wr_ready_o   (wr_ready),
      .wr_clearing_o(wr_clearing),
      .rd_clk_i     (rd_clk_i),
      .rd_rst_ni    (rd_rst_n),
      .rd_valid_o   (rd_valid),
      .rd_data_o    (rd_data),
      .rd_ready_i   (rd_ready_i),
      .rd_clearing_o(rd_clearing)
  );

  assign wr_push = wr_valid_i && wr_ready;
  assign rd_pop  = rd_valid && rd_ready_i;

  // Clocks hold each level for one to MaxHold steps, so neither runs more than MaxHold
  // times faster than the other
  logic             wr_clk_q;
  logic             rd_clk_q;
  logic [HoldW-1:0] wr_hold_q;
  logic [HoldW-1:0] rd_hold_q;

  initial wr_hold_q = '0;
  initial rd_hold_q = '0;

  always_ff @(posedge formal_clk) begin
    wr_clk_q  <= wr_clk_i;
    rd_clk_q  <= rd_clk_i;
    wr_hold_q <= (wr_clk_i == wr_clk_q) ? wr_hold_q + 1'b1 : '0;
    rd_hold_q <= (rd_clk_i == rd_clk_q) ? rd_hold_q + 1'b1 : '0;
  end

  always_comb begin
    assume (wr_hold_q < HoldW'(MaxHold));
    assume (rd_hold_q < HoldW'(MaxHold));
  end

  // Both domains start in reset, held over their first clock edge
  logic wr_started_q;
  logic rd_started_q;

  initial wr_started_q = 1'b0;
  initial rd_started_q = 1'b0;

  always_ff @(posedge wr_clk_i) wr_started_q <= 1'b1;
  always_ff @(posedge rd_clk_i) rd_started_q <= 1'b1;

  always_comb begin
    if (!wr_started_q) assume (!wr_rst_pin_ni);
    if (!rd_started_q) assume (!rd_rst_pin_ni);
  end

  // Epoch bookkeeping
  // The generation flips on every read reset, and when the read side starts a clear after it
  // has read something. The write side tags each epoch with the generation it opened in, and a
  // word may only be read in the generation of its epoch. A clear with no read since the last
  // one leaves the read pointer where it was, so it does not need a new write epoch.
  logic            rd_rst_n_q;
  logic            rd_dirty_q;
  logic            rd_clearing_q;
  logic            gen_q;
  logic            epoch_gen_q;
  logic            epoch_first_q;
  logic [SeqW-1:0] next_seq_q;

  initial rd_rst_n_q = 1'b0;
  initial rd_dirty_q = 1'b0;
  initial rd_clearing_q = 1'b1;
  initial gen_q = 1'b0;
  initial epoch_gen_q = 1'b1;
  initial next_seq_q = '0;

  always_ff @(posedge formal_clk) begin
    rd_rst_n_q    <= rd_rst_n;
    rd_clearing_q <= rd_clearing;
    if ((rd_rst_n_q && !rd_rst_n) || (rd_dirty_q && rd_clearing && !rd_clearing_q)) begin
      gen_q      <= !gen_q;
      rd_dirty_q <= 1'b0;
    end else if (rd_pop) begin
      rd_dirty_q <= 1'b1;
    end
  end

  // Writer numbers every accepted word and marks the first of each epoch
  always_ff @(posedge wr_clk_i) begin
    if (wr_clearing) begin
      epoch_gen_q   <= gen_q;
      epoch_first_q <= 1'b1;
    end else if (wr_push) begin
      epoch_first_q <= 1'b0;
    end
    if (wr_push) begin
      next_seq_q <= next_seq_q + 1'b1;
    end
  end

  assign wr_data = {epoch_gen_q, epoch_first_q, next_seq_q};

  // Reader takes the first word of a new epoch after each clear, then consecutive words
  logic            rd_fresh_q;
  logic [SeqW-1:0] expect_q;

  initial rd_fresh_q = 1'b1;

  always_ff @(posedge rd_clk_i) begin
    if (rd_clearing) begin
      rd_fresh_q <= 1'b1;
    end else if (rd_pop) begin
      rd_fresh_q <= 1'b0;
      expect_q   <= rd_data[SeqW-1:0] + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i) begin
    if (rd_rst_n && rd_pop) begin
      // Epoch opened after the last clear, so nothing from before it
      assert (rd_data[GenBit] == gen_q);
      if (rd_fresh_q) begin
        // Starts at the head of that epoch
        assert (rd_data[FirstBit]);
      end else begin
        // Nothing lost or read twice
        assert (!rd_data[FirstBit]);
        assert (rd_data[SeqW-1:0] == expect_q);
      end
    end
    if (rd_valid) begin
      assert (!rd_clearing);
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_clearing) begin
      assert (!wr_ready);
    end
  end

endmodule
