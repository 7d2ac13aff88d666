// Grid position, coherent window and C/N0 cell sums of one record
//
// Each record finds its position b in the 20-epoch grid from the epoch gap to the channel's last
// record, or from the bit-sync report when that takes effect. The window position is b mod N. The
// record's terms (early and late envelopes, prompt sums, reduced prompt and its power) then either
// restart the window and cell sums or add to them.
`include "msl_assert.svh"

module msl_loop_window
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    localparam int unsigned Latency = 10
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  loop_in_t    work_i,
    output logic        valid_o,
    output window_out_t work_o
);

  localparam int unsigned ProductW = 34;
  localparam logic signed [TermW-1:0] TermMax = {1'b0, {(TermW - 1) {1'b1}}};
  localparam logic signed [TermW-1:0] TermMin = {1'b1, {(TermW - 1) {1'b0}}};

  function automatic logic [EnvW-1:0] magnitude(acc_t value);
    return value[AccW-1] ? EnvW'(-value) : EnvW'(value);
  endfunction

  function automatic logic signed [TermW-1:0] reduce(acc_t value);
    logic signed [AccW-4:0] shifted;
    shifted = (AccW - 3)'(value >>> 3);
    if (shifted > (AccW - 3)'(TermMax)) begin
      return TermMax;
    end else if (shifted < (AccW - 3)'(TermMin)) begin
      return TermMin;
    end
    return TermW'(shifted);
  endfunction

  function automatic logic [GridW-1:0] modulo(logic [GridW-1:0] value, logic [IntLenW:0] length);
    logic [GridW+IntLenW:0] rest;
    rest = (GridW + IntLenW + 1)'(value);
    for (int k = GridW - 1; k >= 0; k--) begin
      if (rest >= ((GridW + IntLenW + 1)'(length) << k)) begin
        rest = rest - ((GridW + IntLenW + 1)'(length) << k);
      end
    end
    return GridW'(rest);
  endfunction

  logic         [Latency-1:0] valid_q;
  window_work_t [Latency-1:0] work_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Latency; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= valid_i;
      for (int s = 1; s < Latency; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  // Gaps, bit-sync decision and record terms
  logic [EpochCountW-1:0] sync_late;

  assign sync_late = work_i.rec.epoch - work_i.sync.epoch - EpochCountW'(2);

  always_ff @(posedge clk_i) begin
    work_q[0].prompt <= work_i.rec.acc.prompt;
    work_q[0].cfg <= work_i.rec.cfg;
    work_q[0].cfg_changed <= work_i.rec.cfg_changed;
    work_q[0].state <= work_i.state;
    work_q[0].rest <= '{
        prev_i: work_i.state.prev_i,
        prev_q: work_i.state.prev_q,
        prev_valid: work_i.state.prev_valid,
        doppler: work_i.state.doppler,
        pll_count: work_i.state.pll_count,
        fll_count: work_i.state.fll_count,
        entry_epoch: work_i.state.entry_epoch
    };
    work_q[0].pass.epoch <= work_i.rec.epoch;
    work_q[0].pass.open <= work_i.open;
    work_q[0].pass.flags <= work_i.flags;
    work_q[0].pass.first <= !work_i.flags.started;
    work_q[0].pass.gap <= work_i.rec.epoch - work_i.state.last_epoch;
    work_q[0].pass.sync_apply <= work_i.sync.armed && work_i.flags.started
        && !sync_late[EpochCountW-1];
    work_q[0].sync_base <= 17'(work_i.sync.epoch) + 17'(GridCells) - 17'(work_i.sync.edge_pos);
    work_q[0].sync_offset <= work_i.rec.epoch - work_i.sync.epoch;
    work_q[0].early_i <= magnitude(work_i.rec.acc.early.i);
    work_q[0].early_q <= magnitude(work_i.rec.acc.early.q);
    work_q[0].late_i <= magnitude(work_i.rec.acc.late.i);
    work_q[0].late_q <= magnitude(work_i.rec.acc.late.q);
    work_q[0].term_i <= reduce(work_i.rec.acc.prompt.i);
    work_q[0].term_q <= reduce(work_i.rec.acc.prompt.q);
  end

  // Grid sum, envelope order and term squares
  window_work_t w1;

  assign w1 = work_q[0];

  always_ff @(posedge clk_i) begin
    work_q[1] <= w1;
    if (w1.pass.first) begin
      work_q[1].grid_sum <= '0;
    end else if (w1.pass.sync_apply) begin
      work_q[1].grid_sum <= 18'(w1.sync_base) + 18'(w1.sync_offset);
    end else begin
      work_q[1].grid_sum <= 18'(w1.state.grid) + 18'(w1.pass.gap);
    end
    // early_i and late_i now hold the larger part, early_q and late_q the smaller
    work_q[1].early_i  <= (w1.early_i >= w1.early_q) ? w1.early_i : w1.early_q;
    work_q[1].early_q  <= (w1.early_i >= w1.early_q) ? w1.early_q : w1.early_i;
    work_q[1].late_i   <= (w1.late_i >= w1.late_q) ? w1.late_i : w1.late_q;
    work_q[1].late_q   <= (w1.late_i >= w1.late_q) ? w1.late_q : w1.late_i;
    work_q[1].square_i <= (2 * TermW)'(w1.term_i) * (2 * TermW)'(w1.term_i);
    work_q[1].square_q <= (2 * TermW)'(w1.term_q) * (2 * TermW)'(w1.term_q);
  end

  // Grid quotient by the reciprocal of 20
  logic signed [ProductW-1:0] grid_product;

  msl_loop_mul16 u_grid_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      ($signed({1'b0, work_q[1].grid_sum[15:0]})),
      .b_i      ($signed({1'b0, GridReciprocal})),
      .product_o(grid_product)
  );

  window_work_t w2;

  assign w2 = work_q[1];

  always_ff @(posedge clk_i) begin
    work_q[2]           <= w2;
    work_q[2].early_env <= w2.early_i + (w2.early_q >> 2);
    work_q[2].late_env  <= w2.late_i + (w2.late_q >> 2);
    work_q[2].term_wide <= w2.square_i + w2.square_q;
  end

  always_ff @(posedge clk_i) begin
    work_q[3] <= work_q[2];
  end

  // The top two bits of the grid sum contribute a multiple of the reciprocal picked from a table
  window_work_t        w4;
  logic         [17:0] high_part;

  assign w4 = work_q[3];

  always_comb begin
    unique case (w4.grid_sum[17:16])
      2'd0:    high_part = 18'd0;
      2'd1:    high_part = 18'(GridReciprocal);
      2'd2:    high_part = 18'(GridReciprocal) << 1;
      default: high_part = (18'(GridReciprocal) << 1) + 18'(GridReciprocal);
    endcase
  end

  always_ff @(posedge clk_i) begin
    work_q[4]               <= w4;
    work_q[4].grid_quotient <= 14'((high_part + 18'(grid_product[31:16])) >> 4);
  end

  always_ff @(posedge clk_i) begin
    work_q[5] <= work_q[4];
    work_q[5].grid_twenty <= (18'(work_q[4].grid_quotient) << 4)
        + (18'(work_q[4].grid_quotient) << 2);
  end

  always_ff @(posedge clk_i) begin
    work_q[6]           <= work_q[5];
    work_q[6].sums.grid <= GridW'(work_q[5].grid_sum - work_q[5].grid_twenty);
  end

  // Window position and cell decisions
  window_work_t             w7;
  logic         [IntLenW:0] length7;

  assign w7      = work_q[6];
  assign length7 = (IntLenW + 1)'(w7.cfg.int_len_m1) + 1'b1;

  always_ff @(posedge clk_i) begin
    work_q[7] <= w7;
    work_q[7].window_pos <= modulo(w7.sums.grid, length7);
    work_q[7].cell_end <= w7.sums.grid == GridW'(GridCells - 1);
    work_q[7].cell_restart <= w7.pass.first || w7.pass.sync_apply
        || (w7.pass.gap > EpochCountW'(w7.sums.grid));
  end

  // Window end and restart
  window_work_t w8;

  assign w8 = work_q[7];

  always_ff @(posedge clk_i) begin
    work_q[8] <= w8;
    work_q[8].pass.window_end <= (6'(w8.window_pos) == 6'(w8.cfg.int_len_m1))
        || (w8.sums.grid == GridW'(GridCells - 1));
    work_q[8].restart <= w8.pass.first || w8.pass.sync_apply || w8.cfg_changed
        || (w8.pass.gap > EpochCountW'(w8.window_pos));
    work_q[8].drop_prev <= w8.pass.first || w8.pass.sync_apply || w8.cfg_changed
        || (w8.pass.gap != EpochCountW'(1));
  end

  // Window and cell sums
  window_work_t w9;
  logic         in_window;
  logic         in_cell;

  assign w9        = work_q[8];
  assign in_window = !w9.restart;
  assign in_cell   = !w9.cell_restart;

  always_ff @(posedge clk_i) begin
    work_q[9] <= w9;
    work_q[9].sums.sum_early <= (in_window ? w9.state.sum_early : '0) + SumW'(w9.early_env);
    work_q[9].sums.sum_late <= (in_window ? w9.state.sum_late : '0) + SumW'(w9.late_env);
    work_q[9].sums.sum_i <= (in_window ? w9.state.sum_i : '0) + SumW'(w9.prompt.i);
    work_q[9].sums.sum_q <= (in_window ? w9.state.sum_q : '0) + SumW'(w9.prompt.q);
    work_q[9].sums.window_complete <= in_window ? (w9.state.window_complete
        && (w9.pass.gap == EpochCountW'(1))) : (w9.window_pos == '0);
    work_q[9].sums.cell_i <= (in_cell ? w9.state.cell_i : '0) + CellW'(w9.term_i);
    work_q[9].sums.cell_q <= (in_cell ? w9.state.cell_q : '0) + CellW'(w9.term_q);
    work_q[9].sums.cell_wide <= (in_cell ? w9.state.cell_wide : '0) + WideW'(w9.term_wide);
    work_q[9].sums.cell_complete <= in_cell ? (w9.state.cell_complete
        && (w9.pass.gap == EpochCountW'(1))) : (w9.sums.grid == '0);
    work_q[9].rest.prev_valid <= w9.state.prev_valid && !w9.drop_prev;
    work_q[9].sums.last_epoch <= w9.pass.epoch;
  end

  assign valid_o = valid_q[Latency-1];
  assign work_o = '{
          pass: work_q[Latency-1].pass,
          cell_end: work_q[Latency-1].cell_end,
          sums: work_q[Latency-1].sums,
          rest: work_q[Latency-1].rest
      };

`ifndef SYNTHESIS
  `MSL_ASSERT(GridBelowTwenty, valid_q[7] |-> work_q[7].sums.grid < GridW'(GridCells), clk_i,
              rst_ni)
  `MSL_ASSERT(
      GridQuotientExact,
      valid_q[5] |-> 32'(work_q[5].grid_quotient) == 32'(work_q[5].grid_sum) / 32'(GridCells),
      clk_i, rst_ni)
`endif

endmodule
