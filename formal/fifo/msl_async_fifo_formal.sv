// Sample FIFO harness with free resets, a bounded clock ratio and tagged words
module msl_async_fifo_formal (
    input logic wr_clk_i,
    input logic rd_clk_i,
    input logic wr_rst_pin_ni,
    input logic rd_rst_pin_ni,
    input logic wr_valid_i,
    input logic rd_ready_i,
    input logic rd_force_i
);

  localparam integer SeqW = 4;
  localparam integer GenW = 8;
  localparam integer Width = GenW + 1 + SeqW;
  localparam integer MaxHold = 3;
  localparam integer HoldW = $clog2(MaxHold + 1);
  localparam integer DroppedW = 4;

`ifdef RUNNING_START
  localparam bit Running = 1'b1;
`else
  localparam bit Running = 1'b0;
`endif

  // Word fields
  localparam integer FirstBit = SeqW;
  localparam integer GenLsb = SeqW + 1;

  // This file must be read with read_verilog -formal. The slang reader drops the gclk attribute
  // and leaves every flop on formal_clk without a clock.
  (* gclk *) reg formal_clk;

  logic  wr_rst_n;
  logic  rd_rst_n;
  logic  wr_ready;
  logic  wr_clearing;
  logic [DroppedW-1:0] wr_dropped;
  logic  rd_valid;
  logic [Width-1:0] rd_data;
  logic  rd_clearing;
  logic [Width-1:0] wr_data;
  logic  wr_push;
  logic  rd_pop;
  logic  rd_clk_req;
  logic  rd_gated_clk;
  logic  rd_ready;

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

  // The sby script elaborates the FIFO with WIDTH equal to Width and DEPTH 4
  msl_async_fifo u_dut (
      .wr_clk_i     (wr_clk_i),
      .wr_rst_ni    (wr_rst_n),
      .wr_valid_i   (wr_valid_i),
      .wr_data_i    (wr_data),
      .wr_ready_o   (wr_ready),
      .wr_clearing_o(wr_clearing),
      .wr_dropped_o (wr_dropped),
      .rd_clk_i     (rd_clk_i),
      .rd_gated_clk_i(rd_gated_clk),
      .rd_rst_ni    (rd_rst_n),
      .rd_clk_req_o (rd_clk_req),
      .rd_valid_o   (rd_valid),
      .rd_data_o    (rd_data),
      .rd_ready_i   (rd_ready),
      .rd_clearing_o(rd_clearing),
      .test_mode_i  (1'b0)
  );

  assign wr_push = wr_valid_i && wr_ready;
  assign rd_pop  = rd_valid && rd_ready;

  // Clock shaping
  // Each clock holds a level for one to MaxHold steps, so neither runs more than MaxHold times
  // faster than the other.
  logic             past_valid_q;
  logic             wr_clk_q;
  logic             rd_clk_q;
  logic [HoldW-1:0] wr_hold_q;
  logic [HoldW-1:0] rd_hold_q;
  logic             wr_edge;
  logic             rd_edge;

  initial past_valid_q = 1'b0;
  initial wr_hold_q = '0;
  initial rd_hold_q = '0;

  always_ff @(posedge formal_clk) begin
    past_valid_q <= 1'b1;
    wr_clk_q     <= wr_clk_i;
    rd_clk_q     <= rd_clk_i;
    wr_hold_q    <= (wr_clk_i == wr_clk_q) ? wr_hold_q + 1'b1 : '0;
    rd_hold_q    <= (rd_clk_i == rd_clk_q) ? rd_hold_q + 1'b1 : '0;
  end

  assign wr_edge = past_valid_q && wr_clk_i && !wr_clk_q;
  assign rd_edge = past_valid_q && rd_clk_i && !rd_clk_q;

  always_comb begin
    assume (wr_hold_q < HoldW'(MaxHold));
    assume (rd_hold_q < HoldW'(MaxHold));
  end

`ifdef FAST_READ
  // Read clock at its fastest, for the fast_read task
  always_comb begin
    if (past_valid_q) assume (rd_clk_i != rd_clk_q);
  end
`endif

`ifdef FAST_WRITE
  // Write clock at its fastest, for the fast_write task
  always_comb begin
    if (past_valid_q) assume (wr_clk_i != wr_clk_q);
  end
`endif

`ifdef SLOW_CLOCKS
  // Both clocks at their slowest, for the slow task
  always_comb begin
    if (past_valid_q) begin
      assume ((wr_clk_i != wr_clk_q) == (wr_hold_q == HoldW'(MaxHold - 1)));
      assume ((rd_clk_i != rd_clk_q) == (rd_hold_q == HoldW'(MaxHold - 1)));
    end
  end
`endif

  // Read clock gate
  // The gated task builds the FIFO with RD_GATED. Its read side then runs on a clock that an
  // integrated gate opens on the request, or at any step the solver chooses to force it. The
  // latch takes the enable while the clock is low, and the reader pops only while it is open,
  // as the front-end port does. Without GATED_READ the gated clock is left unused.
  logic rd_gate_en;
  logic rd_gate_q;

  initial rd_gate_q = 1'b1;

`ifdef GATED_READ
  assign rd_gate_en = rd_clk_req || rd_force_i || !rd_rst_n;
`else
  assign rd_gate_en = 1'b1;
`endif

  always_ff @(posedge formal_clk) begin
    if (!rd_clk_i) begin
      rd_gate_q <= rd_gate_en;
    end
  end

  assign rd_gated_clk = rd_clk_i && rd_gate_q;
  assign rd_ready     = rd_ready_i && rd_gate_en;

  // Start in reset
  logic wr_started_q;
  logic rd_started_q;

  initial wr_started_q = Running;
  initial rd_started_q = Running;

  always_ff @(posedge wr_clk_i) wr_started_q <= 1'b1;
  always_ff @(posedge rd_clk_i) rd_started_q <= 1'b1;

  always_comb begin
    if (!wr_started_q) assume (!wr_rst_pin_ni);
    if (!rd_started_q) assume (!rd_rst_pin_ni);
  end

`ifdef RUNNING_START
  // Start in a running FIFO
  // The running tasks start with both sides open, the FIFO empty at any address and every
  // synchronizer settled, with any request number and serve count. A FIFO reaches each of
  // these states by traffic and clears alone. The sby script drives these wires from the
  // FIFO's registers and fills the memory with all ones, a word that fails the read checks.
  logic [ 1:0] dut_wr_state;
  logic [ 2:0] dut_wr_count;
  logic [ 1:0] dut_ack;
  logic [ 1:0] dut_serve_count;
  logic [ 2:0] dut_wr_bin;
  logic [ 2:0] dut_wr_gray;
  logic [ 3:0] dut_req_stages;
  logic [ 8:0] dut_rd_ptr_stages;
  logic        dut_wr_fresh;
  logic [ 1:0] dut_rd_state;
  logic [ 2:0] dut_rd_count;
  logic [ 1:0] dut_req;
  logic [ 1:0] dut_base;
  logic [ 1:0] dut_serve_base;
  logic [ 2:0] dut_rd_bin;
  logic [ 2:0] dut_rd_gray;
  logic [ 9:0] dut_ack_stages;
  logic [ 8:0] dut_wr_ptr_stages;
  logic        dut_rd_fresh;
  logic [ 1:0] wr_reset_stages;
  logic [ 1:0] rd_reset_stages;
  logic        dut_rd_up;
  logic        dut_rd_pop;
  logic [ 3:0] dut_taken_bin;
  logic [ 3:0] dut_taken_gray;
  logic [ 9:0] dut_taken_stages;
  logic [ 3:0] dut_pushed;
  logic        dut_closing;
  logic [ 1:0] dut_taken_reset_stages;
  logic [ 2:0] start_gray;
  logic [ 4:0] start_ack_word;

  // FIFO encodings
  localparam logic [1:0] WrOpen = 2'd3;
  localparam logic [1:0] RdRun = 2'd3;
  localparam logic [2:0] BootCountDone = 3'd3;

  assign start_gray     = dut_wr_bin ^ (dut_wr_bin >> 1);
  assign start_ack_word = {dut_serve_count, 1'b1, dut_ack};

  always_comb begin
    if (!past_valid_q) begin
      assume (!wr_clk_i && !rd_clk_i);
      assume (wr_reset_stages == 2'b11 && rd_reset_stages == 2'b11);

      assume (dut_wr_state == WrOpen && dut_wr_count == BootCountDone && !dut_wr_fresh);
      assume (dut_wr_gray == start_gray);
      assume (dut_req_stages == {2{dut_ack}});
      assume (dut_rd_ptr_stages == {3{start_gray}});

      assume (dut_rd_state == RdRun && dut_rd_count == '0 && !dut_rd_fresh);
      assume (dut_req == dut_ack && dut_base == ~dut_ack);
      assume (dut_serve_base == dut_serve_count);
      assume (dut_rd_bin == dut_wr_bin && dut_rd_gray == start_gray);
      assume (dut_ack_stages == {2{start_ack_word}});
      assume (dut_wr_ptr_stages == {3{start_gray}});

      // Any taken count, with every word pushed so far taken
      assume (dut_rd_up && !dut_rd_pop && !dut_closing && dut_taken_reset_stages == 2'b11);
      assume (dut_taken_gray == (dut_taken_bin ^ (dut_taken_bin >> 1)));
      assume (dut_taken_stages == {2{1'b1, dut_taken_gray}});
      assume (dut_pushed == dut_taken_bin);
    end
  end

  // One reset pulse of one side, at any step and of any length
  logic pulse_seen_q;
  logic pulse_over_q;

  initial pulse_seen_q = 1'b0;
  initial pulse_over_q = 1'b0;

  always_ff @(posedge formal_clk) begin
    if (!wr_rst_pin_ni || !rd_rst_pin_ni) begin
      pulse_seen_q <= 1'b1;
    end
    if (pulse_seen_q && wr_rst_pin_ni && rd_rst_pin_ni) begin
      pulse_over_q <= 1'b1;
    end
  end

  always_comb begin
    assume (wr_rst_pin_ni || rd_rst_pin_ni);
    if (pulse_over_q) assume (wr_rst_pin_ni && rd_rst_pin_ni);
  end
`endif

  // Clear generations
  // Every clear of either side, and every reset, starts a new generation. A word carries the
  // generation it was written in, and the reader takes nothing older than the generation its
  // own latest clear began in. The count cannot wrap within the bmc depth, because there is
  // at most one new generation per step.
  logic            wr_rst_n_q;
  logic            rd_rst_n_q;
  logic            wr_clearing_q;
  logic            rd_clearing_q;
  logic            wr_clear_start;
  logic            rd_clear_start;
  logic [GenW-1:0] gen_q;
  logic [GenW-1:0] gen;

  initial wr_rst_n_q = Running;
  initial rd_rst_n_q = Running;
  initial wr_clearing_q = !Running;
  initial rd_clearing_q = !Running;
  initial gen_q = '0;

  assign wr_clear_start = (wr_rst_n_q && !wr_rst_n) || (wr_clearing && !wr_clearing_q);
  assign rd_clear_start = (rd_rst_n_q && !rd_rst_n) || (rd_clearing && !rd_clearing_q);
  assign gen = gen_q + GenW'(wr_clear_start || rd_clear_start);

  always_ff @(posedge formal_clk) begin
    wr_rst_n_q    <= wr_rst_n;
    rd_rst_n_q    <= rd_rst_n;
    wr_clearing_q <= wr_clearing;
    rd_clearing_q <= rd_clearing;
    gen_q         <= gen;
  end

  // Writer
  // A write lands on the clock edge with the inputs of the step before it, so the word tag
  // and the push are sampled one step ahead of the edge.
  logic            wr_push_q;
  logic            wr_first_q;
  logic [SeqW-1:0] wr_seq_q;

  initial wr_push_q = 1'b0;
  initial wr_first_q = !Running;
  initial wr_seq_q = '0;

  assign wr_data = {gen, wr_first_q, wr_seq_q};

  always_ff @(posedge formal_clk) begin
    wr_push_q <= wr_push;
    if (wr_edge && wr_push_q) begin
      wr_seq_q   <= wr_seq_q + 1'b1;
      wr_first_q <= 1'b0;
    end
    if (wr_clear_start) begin
      wr_first_q <= 1'b1;
    end
  end

  // Reader
  // After its own clear the reader must take the first word of a write epoch that began no
  // earlier than that clear. Until the next read clear every word must follow on in the same
  // epoch. Words written before a later write clear may still drain, because the read side
  // only learns of that clear through the synchronizers.
  logic            rd_pop_q;
  logic [Width-1:0] rd_word_q;
  logic [ GenW-1:0] rd_word_gen;
  logic             rd_word_first;
  logic [ SeqW-1:0] rd_word_seq;
  logic [GenW-1:0] rd_gen_q;
  logic            rd_take;
  logic            rd_fresh_q;
  logic [GenW-1:0] rd_floor_q;
  logic [GenW-1:0] rd_last_gen_q;
  logic [SeqW-1:0] rd_expect_q;

  initial rd_pop_q = 1'b0;
  initial rd_fresh_q = !Running;
  initial rd_last_gen_q = '0;
  initial rd_expect_q = '0;
  initial rd_floor_q = '0;

  assign rd_take       = rd_edge && rd_pop_q && rd_rst_n;
  assign rd_word_gen   = rd_word_q[Width-1:GenLsb];
  assign rd_word_first = rd_word_q[FirstBit];
  assign rd_word_seq   = rd_word_q[SeqW-1:0];

  always_ff @(posedge formal_clk) begin
    rd_pop_q  <= rd_pop;
    rd_word_q <= rd_data;
    rd_gen_q  <= gen;
    if (rd_take) begin
      rd_fresh_q    <= 1'b0;
      rd_last_gen_q <= rd_word_gen;
      rd_expect_q   <= rd_word_seq + 1'b1;
    end
    if (rd_clear_start) begin
      rd_fresh_q <= 1'b1;
      rd_floor_q <= gen;
    end
  end

  always_comb begin
    if (rd_take) begin
      if (rd_fresh_q) begin
        assert (rd_word_first);
        assert (GenW'(rd_word_gen - rd_floor_q) <= GenW'(rd_gen_q - rd_floor_q));
      end else begin
        assert (!rd_word_first);
        assert (rd_word_seq == rd_expect_q);
        assert (rd_word_gen == rd_last_gen_q);
      end
    end
  end

  // Port rules
  always_comb begin
    if (rd_valid) assert (!rd_clearing);
    if (wr_clearing) assert (!wr_ready);
  end

  // Single-side reset of a running FIFO
  // A handshake is followed from the step one side enters reset while both sides are open and
  // the other side is out of reset, until both sides are open again after each has closed. A
  // further reset of either side drops it.
  logic            wr_single_start;
  logic            rd_single_start;
  logic            any_reset_start;
  logic            single_q;
  logic            single_wr_q;
  logic            single_wr_closed_q;
  logic            single_rd_closed_q;
  logic            single_end;
  logic [SeqW-1:0] wr_seq_now;
  logic [SeqW-1:0] wr_open_seq_q;

  initial single_q = 1'b0;
  initial wr_open_seq_q = '0;

  assign any_reset_start = (wr_rst_n_q && !wr_rst_n) || (rd_rst_n_q && !rd_rst_n);
  assign wr_single_start = wr_rst_n_q && !wr_rst_n && rd_rst_n && !wr_clearing_q &&
      !rd_clearing_q;
  assign rd_single_start = rd_rst_n_q && !rd_rst_n && wr_rst_n && !wr_clearing_q &&
      !rd_clearing_q;
  assign single_end = single_q && single_wr_closed_q && single_rd_closed_q && !wr_clearing &&
      !rd_clearing;

  // Words written so far, counting the one that lands on this step's edge
  assign wr_seq_now = wr_seq_q + SeqW'(wr_edge && wr_push_q);

  always_ff @(posedge formal_clk) begin
    if (wr_single_start || rd_single_start) begin
      single_q           <= 1'b1;
      single_wr_q        <= wr_single_start;
      single_wr_closed_q <= wr_clearing;
      single_rd_closed_q <= rd_clearing;
    end else if (any_reset_start || single_end) begin
      single_q <= 1'b0;
    end else if (single_q) begin
      single_wr_closed_q <= single_wr_closed_q || wr_clearing;
      single_rd_closed_q <= single_rd_closed_q || rd_clearing;
    end
    if (wr_clearing) begin
      wr_open_seq_q <= wr_seq_now;
    end
  end

  // Both sides empty and aligned when the handshake ends
  // The reader has taken nothing since its own clear, and it offers a word only if the write
  // side has written one since it last reopened.
  always_comb begin
    if (single_end) begin
      assert (rd_fresh_q);
      if (rd_valid) assert (wr_seq_now != wr_open_seq_q);
    end
  end

  // Dropped words
  // The reader registers every word it takes, as the ring does, and keeps it if the next read
  // edge comes no later than the step in which a read reset asserts. In the step that the
  // write side closes without a reset, it must report as dropped exactly the words of its
  // epoch that were not kept. The words of that epoch carry a generation no older than the one
  // in which it opened.
  logic            rd_keep_q;
  logic [GenW-1:0] rd_keep_gen_q;
  logic [GenW-1:0] wr_epoch_gen_q;
  logic [SeqW-1:0] epoch_kept_q;
  logic [SeqW-1:0] epoch_pushed;
  logic            wr_close;

  initial rd_keep_q = 1'b0;
  initial wr_epoch_gen_q = '0;
  initial epoch_kept_q = '0;

  always_ff @(posedge formal_clk) begin
    if (rd_edge) begin
      if (rd_keep_q && (GenW'(rd_keep_gen_q - wr_epoch_gen_q) < GenW'(1 << (GenW - 1)))) begin
        epoch_kept_q <= epoch_kept_q + 1'b1;
      end
      rd_keep_q     <= rd_take;
      rd_keep_gen_q <= rd_word_gen;
    end
    if (!rd_rst_n) begin
      rd_keep_q <= 1'b0;
    end
    if (wr_clearing) begin
      wr_epoch_gen_q <= gen;
      epoch_kept_q   <= '0;
    end
  end

  assign epoch_pushed = wr_seq_now - wr_open_seq_q;
  assign wr_close     = wr_clearing && !wr_clearing_q && wr_rst_n && wr_rst_n_q;

  always_comb begin
    if (wr_close) assert (SeqW'(wr_dropped) == SeqW'(epoch_pushed - epoch_kept_q));
  end

  // No write from the third write edge inside a read reset. In this model the reset reaches the
  // write side's ready through two stages and no metastable one.
  logic [1:0] rd_down_edges_q;

  initial rd_down_edges_q = '0;

  always_ff @(posedge formal_clk) begin
    if (rd_rst_n) begin
      rd_down_edges_q <= '0;
    end else if (wr_edge && !rd_rst_n_q && (rd_down_edges_q != 2'd3)) begin
      rd_down_edges_q <= rd_down_edges_q + 1'b1;
    end
  end

  always_comb begin
    if (wr_edge && wr_push_q && wr_rst_n) assert (rd_down_edges_q < 2'd2);
  end

  // Fresh reads after each kind of reset
  // The reader may still take a word written before the reset if it has not yet seen the
  // other side close, so these do not show a completed handshake. single_end does.
  logic ran_q;
  logic wr_reset_seen_q;
  logic rd_reset_seen_q;
  logic mid_reset_seen_q;

  initial ran_q = 1'b0;
  initial wr_reset_seen_q = 1'b0;
  initial rd_reset_seen_q = 1'b0;
  initial mid_reset_seen_q = 1'b0;

  always_ff @(posedge formal_clk) begin
    if (rd_take) begin
      ran_q <= 1'b1;
    end
    if (wr_rst_n_q && !wr_rst_n && ran_q) begin
      wr_reset_seen_q <= 1'b1;
    end
    if (rd_rst_n_q && !rd_rst_n && ran_q) begin
      rd_reset_seen_q <= 1'b1;
    end

    // Write reset while both sides clear, or read reset once the write side has reopened
    if ((wr_rst_n_q && !wr_rst_n && wr_clearing_q && rd_rst_n && rd_clearing) ||
        (rd_rst_n_q && !rd_rst_n && wr_rst_n && !wr_clearing && rd_clearing_q)) begin
      mid_reset_seen_q <= 1'b1;
    end
  end

  always_comb begin
    cover (rd_take);
    cover (rd_take && rd_fresh_q && wr_reset_seen_q && !rd_reset_seen_q);
    cover (rd_take && rd_fresh_q && rd_reset_seen_q && !wr_reset_seen_q);
`ifndef RUNNING_START
    cover (rd_take && rd_fresh_q && mid_reset_seen_q);
`endif
    cover (single_end && single_wr_q);
    cover (single_end && !single_wr_q);
    cover (single_end && rd_valid);
    cover (wr_close && wr_dropped != '0);
  end

endmodule
