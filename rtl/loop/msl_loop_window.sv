// Grid position, coherent window and C/N0 cell sums of one record
//
// Each record finds its position b in the 20-epoch grid from the epoch gap to the channel's last
// record, or from the bit-sync report when that takes effect. The window position is b mod N. The
// record's terms (early and late envelopes, prompt sums, reduced prompt and its power) then either
// restart the window and cell sums or add to them. The stages of one slot update a shared stage
// word in place.
`include "msl_assert.svh"

module msl_loop_window
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    localparam int unsigned Latency = WindowLatency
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

  // Stage k works in the cycle in which at[k] is high. Records enter at least GrantInterval cycles
  // apart, so slot register k / GrantInterval holds one record for stages k of one slot, and the
  // stages of a slot update its fields in place.
  localparam int unsigned NumSlots = (Latency + GrantInterval - 1) / GrantInterval;

  logic         [ Latency-1:0] valid_q;
  logic         [ Latency-1:0] at;
  window_work_t [NumSlots-1:0] work_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign at = {valid_q[Latency-2:0], valid_i};

  // Gaps, bit-sync decision and record terms
  logic [EpochCountW-1:0] sync_late;

  assign sync_late = work_i.rec.epoch - work_i.sync.epoch - EpochCountW'(2);

  // Grid quotient by the reciprocal of 20
  logic signed [ProductW-1:0] grid_product;

  msl_loop_mul16 u_grid_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      ($signed({1'b0, work_q[0].grid_sum[15:0]})),
      .b_i      ($signed({1'b0, GridReciprocal})),
      .product_o(grid_product)
  );

  // The top two bits of the grid sum contribute a multiple of the reciprocal picked from a table
  window_work_t             w;
  logic         [     17:0] high_part;
  logic         [IntLenW:0] length;

  assign w      = work_q[0];
  assign length = (IntLenW + 1)'(w.cfg.int_len_m1) + 1'b1;

  always_comb begin
    unique case (w.grid_sum[17:16])
      2'd0:    high_part = 18'd0;
      2'd1:    high_part = 18'(GridReciprocal);
      2'd2:    high_part = 18'(GridReciprocal) << 1;
      default: high_part = (18'(GridReciprocal) << 1) + 18'(GridReciprocal);
    endcase
  end

  // First slot
  always_ff @(posedge clk_i) begin
    if (at[0]) begin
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
    // early_i and late_i then hold the larger part, early_q and late_q the smaller
    if (at[1]) begin
      if (w.pass.first) begin
        work_q[0].grid_sum <= '0;
      end else if (w.pass.sync_apply) begin
        work_q[0].grid_sum <= 18'(w.sync_base) + 18'(w.sync_offset);
      end else begin
        work_q[0].grid_sum <= 18'(w.state.grid) + 18'(w.pass.gap);
      end
      work_q[0].early_i  <= (w.early_i >= w.early_q) ? w.early_i : w.early_q;
      work_q[0].early_q  <= (w.early_i >= w.early_q) ? w.early_q : w.early_i;
      work_q[0].late_i   <= (w.late_i >= w.late_q) ? w.late_i : w.late_q;
      work_q[0].late_q   <= (w.late_i >= w.late_q) ? w.late_q : w.late_i;
      work_q[0].square_i <= (2 * TermW)'(w.term_i) * (2 * TermW)'(w.term_i);
      work_q[0].square_q <= (2 * TermW)'(w.term_q) * (2 * TermW)'(w.term_q);
    end

    // Envelopes and the grid product under way
    if (at[2]) begin
      work_q[0].early_env <= w.early_i + (w.early_q >> 2);
      work_q[0].late_env  <= w.late_i + (w.late_q >> 2);
      work_q[0].term_wide <= w.square_i + w.square_q;
    end

    // Grid position
    if (at[4]) begin
      work_q[0].grid_quotient <= 14'((high_part + 18'(grid_product[31:16])) >> 4);
    end
    if (at[5]) begin
      work_q[0].grid_twenty <= (18'(w.grid_quotient) << 4) + (18'(w.grid_quotient) << 2);
    end
    if (at[6]) begin
      work_q[0].sums.grid <= GridW'(w.grid_sum - w.grid_twenty);
    end

    // Window position and cell decisions
    if (at[7]) begin
      work_q[0].window_pos <= modulo(w.sums.grid, length);
      work_q[0].cell_end <= w.sums.grid == GridW'(GridCells - 1);
      work_q[0].cell_restart <= w.pass.first || w.pass.sync_apply
          || (w.pass.gap > EpochCountW'(w.sums.grid));
    end
  end

  // Second slot: window end, restart, then the window and cell sums
  window_work_t w8;
  window_work_t w9;
  logic         in_window;
  logic         in_cell;

  assign w8        = work_q[0];
  assign w9        = work_q[1];
  assign in_window = !w9.restart;
  assign in_cell   = !w9.cell_restart;

  always_ff @(posedge clk_i) begin
    if (at[8]) begin
      work_q[1] <= w8;
      work_q[1].pass.window_end <= (6'(w8.window_pos) == 6'(w8.cfg.int_len_m1))
          || (w8.sums.grid == GridW'(GridCells - 1));
      work_q[1].restart <= w8.pass.first || w8.pass.sync_apply || w8.cfg_changed
          || (w8.pass.gap > EpochCountW'(w8.window_pos));
      work_q[1].drop_prev <= w8.pass.first || w8.pass.sync_apply || w8.cfg_changed
          || (w8.pass.gap != EpochCountW'(1));
    end
    if (at[9]) begin
      work_q[1].sums.sum_early <= (in_window ? w9.state.sum_early : '0) + SumW'(w9.early_env);
      work_q[1].sums.sum_late <= (in_window ? w9.state.sum_late : '0) + SumW'(w9.late_env);
      work_q[1].sums.sum_i <= (in_window ? w9.state.sum_i : '0) + SumW'(w9.prompt.i);
      work_q[1].sums.sum_q <= (in_window ? w9.state.sum_q : '0) + SumW'(w9.prompt.q);
      work_q[1].sums.window_complete <= in_window ? (w9.state.window_complete
          && (w9.pass.gap == EpochCountW'(1))) : (w9.window_pos == '0);
      work_q[1].sums.cell_i <= (in_cell ? w9.state.cell_i : '0) + CellW'(w9.term_i);
      work_q[1].sums.cell_q <= (in_cell ? w9.state.cell_q : '0) + CellW'(w9.term_q);
      work_q[1].sums.cell_wide <= (in_cell ? w9.state.cell_wide : '0) + WideW'(w9.term_wide);
      work_q[1].sums.cell_complete <= in_cell ? (w9.state.cell_complete
          && (w9.pass.gap == EpochCountW'(1))) : (w9.sums.grid == '0);
      work_q[1].rest.prev_valid <= w9.state.prev_valid && !w9.drop_prev;
      work_q[1].sums.last_epoch <= w9.pass.epoch;
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign work_o = '{
          pass: work_q[NumSlots-1].pass,
          cell_end: work_q[NumSlots-1].cell_end,
          sums: work_q[NumSlots-1].sums,
          rest: work_q[NumSlots-1].rest
      };

`ifndef SYNTHESIS
  `MSL_ASSERT(GridBelowTwenty, valid_q[7] |-> work_q[0].sums.grid < GridW'(GridCells), clk_i,
              rst_ni)
  `MSL_ASSERT(
      GridQuotientExact,
      valid_q[5] |-> 32'(work_q[0].grid_quotient) == 32'(work_q[0].grid_sum) / 32'(GridCells),
      clk_i, rst_ni)
  `MSL_ASSERT(RecordsApart, valid_i |-> (valid_q[GrantInterval-2:0] == '0), clk_i, rst_ni)
`endif

endmodule
