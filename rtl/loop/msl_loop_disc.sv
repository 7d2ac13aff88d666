// Discriminators at a window end: DLL, PLL, FLL and the C/N0 power ratio
//
// We form the numerator and denominator of each ratio in a few short stages and then run the four
// quotients through one divider in consecutive cycles. The FLL reduces this window's prompt to ten
// bits, keeps it as the previous prompt, and forms cross and dot with the one kept last time. The
// stages of one slot update a shared stage word in place.
`include "msl_assert.svh"

module msl_loop_disc
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    localparam int unsigned FrontLatency = 7,
    localparam int unsigned NumQuotients = 4,
    localparam int unsigned Latency      = FrontLatency + DividerLatency + NumQuotients
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  window_out_t work_i,
    output logic        valid_o,
    output disc_out_t   work_o
);

  localparam int unsigned ProductW = 34;
  localparam int unsigned KeepW = PrevW - 1;

  function automatic logic [4:0] bit_length(logic [SumW-1:0] value);
    logic [4:0] length;
    length = '0;
    for (int b = 0; b < SumW; b++) begin
      if (value[b]) begin
        length = 5'(b + 1);
      end
    end
    return length;
  endfunction

  // Stage k works in the cycle in which at[k] is high, and slot register k / GrantInterval holds
  // the record meanwhile
  localparam int unsigned NumSlots = (Latency + GrantInterval - 1) / GrantInterval;

  // Parameter checks
  if (Latency != DiscLatency) begin : gen_latency_check
    $error("msl_loop_disc: the stages do not add up to DiscLatency");
  end

  // Quotients leave the divider in this order, one a cycle
  localparam int unsigned DllStage = FrontLatency;
  localparam int unsigned PllStage = FrontLatency + 1;
  localparam int unsigned FllStage = FrontLatency + 2;
  localparam int unsigned Cn0Stage = FrontLatency + 3;

  logic       [ Latency-1:0] valid_q;
  logic       [ Latency-1:0] at;
  disc_work_t [NumSlots-1:0] work_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign at = {valid_q[Latency-2:0], valid_i};

  // Cell powers, I in stage 0 and Q in stage 1
  logic signed [ProductW-1:0] power;
  logic signed [   CellW-1:0] power_operand;

  assign power_operand = at[1] ? work_q[0].sums.cell_q : work_i.sums.cell_i;

  msl_loop_mul16 u_power_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (17'(power_operand)),
      .b_i      (17'(power_operand)),
      .product_o(power)
  );

  // Numerators, magnitudes and validity
  window_slot_t            sums;
  disc_work_t              w;
  logic         [     4:0] length1;
  logic signed  [SumW-1:0] reduced_i;
  logic signed  [SumW-1:0] reduced_q;

  assign sums      = work_i.sums;
  assign w         = work_q[0];
  assign length1   = bit_length(w.fll_mask);
  assign reduced_i = w.sums.sum_i >>> w.fll_shift;
  assign reduced_q = w.sums.sum_q >>> w.fll_shift;

  always_ff @(posedge clk_i) begin
    if (at[0]) begin
      work_q[0].pass <= work_i.pass;
      work_q[0].rest <= work_i.rest;
      work_q[0].sums <= work_i.sums;
      work_q[0].dll_num <= 32'(sums.sum_early) - 32'(sums.sum_late);
      work_q[0].dll_den <= 32'(sums.sum_early) + 32'(sums.sum_late);
      work_q[0].abs_i <= sums.sum_i[SumW-1] ? -sums.sum_i : sums.sum_i;
      work_q[0].abs_q <= sums.sum_q[SumW-1] ? -sums.sum_q : sums.sum_q;
      work_q[0].pll_num <= sums.sum_i[SumW-1] ? -32'(sums.sum_q) : 32'(sums.sum_q);
      work_q[0].fll_mask <= (sums.sum_i[SumW-1] ? ~sums.sum_i : sums.sum_i)
          | (sums.sum_q[SumW-1] ? ~sums.sum_q : sums.sum_q);
      work_q[0].nu_valid <= work_i.pass.window_end && sums.window_complete
          && work_i.rest.prev_valid;
      work_q[0].cn0_valid <= work_i.cell_end && sums.cell_complete;
      work_q[0].fll_i1 <= work_i.rest.prev_i;
      work_q[0].fll_q1 <= work_i.rest.prev_q;
    end

    // PLL denominator and FLL shift
    if (at[1]) begin
      work_q[0].pll_den   <= 32'(w.abs_i) + 32'(w.abs_q);
      work_q[0].fll_shift <= (length1 > 5'(KeepW)) ? length1 - 5'(KeepW) : '0;
    end

    // Reduced prompt, kept for the next window, and the I power
    if (at[2]) begin
      work_q[0].fll_i2  <= PrevW'(reduced_i);
      work_q[0].fll_q2  <= PrevW'(reduced_q);
      work_q[0].cn0_num <= 32'(power);
      work_q[0].cn0_den <= 32'(w.sums.cell_wide) << 5;
      if (w.pass.window_end) begin
        work_q[0].rest.prev_i     <= PrevW'(reduced_i);
        work_q[0].rest.prev_q     <= PrevW'(reduced_q);
        work_q[0].rest.prev_valid <= w.sums.window_complete;
      end
    end

    // Cross and dot products, C/N0 numerator
    if (at[3]) begin
      work_q[0].product_iq <= (2 * PrevW)'(w.fll_i1) * (2 * PrevW)'(w.fll_q2);
      work_q[0].product_qi <= (2 * PrevW)'(w.fll_q1) * (2 * PrevW)'(w.fll_i2);
      work_q[0].product_ii <= (2 * PrevW)'(w.fll_i1) * (2 * PrevW)'(w.fll_i2);
      work_q[0].product_qq <= (2 * PrevW)'(w.fll_q1) * (2 * PrevW)'(w.fll_q2);
      work_q[0].cn0_num    <= w.cn0_num + 32'(power);
    end
    if (at[4]) begin
      work_q[0].fll_cross <= (2 * PrevW + 1)'(w.product_iq) - (2 * PrevW + 1)'(w.product_qi);
      work_q[0].fll_dot   <= (2 * PrevW + 1)'(w.product_ii) + (2 * PrevW + 1)'(w.product_qq);
    end
    if (at[5]) begin
      work_q[0].fll_cross_abs <= w.fll_cross[2*PrevW] ? -w.fll_cross : w.fll_cross;
      work_q[0].fll_dot_abs   <= w.fll_dot[2*PrevW] ? -w.fll_dot : w.fll_dot;
      work_q[0].fll_num       <= w.fll_dot[2*PrevW] ? -32'(w.fll_cross) : 32'(w.fll_cross);
    end
    if (at[6]) begin
      work_q[0].fll_den <= 32'(w.fll_cross_abs) + 32'(w.fll_dot_abs);
    end
  end

  // Quotients
  // The stage word moves on a slot at a time beside the divider. The FLL and C/N0 operands are
  // read from the second slot, because the next record may already own the first.
  logic signed [31:0] divide_num;
  logic        [31:0] divide_den;
  disc_t              quotient;

  always_comb begin
    divide_num = work_q[0].dll_num;
    divide_den = work_q[0].dll_den;
    if (at[PllStage]) begin
      divide_num = work_q[0].pll_num;
      divide_den = work_q[0].pll_den;
    end else if (at[FllStage]) begin
      divide_num = work_q[1].fll_num;
      divide_den = work_q[1].fll_den;
    end else if (at[Cn0Stage]) begin
      divide_num = work_q[1].cn0_num;
      divide_den = work_q[1].cn0_den;
    end
  end

  msl_loop_divider u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .num_i     (divide_num),
      .den_i     (divide_den),
      .quotient_o(quotient)
  );

  for (genvar j = 1; j < NumSlots; j++) begin : gen_slot
    always_ff @(posedge clk_i) begin
      if (at[j*GrantInterval]) begin
        work_q[j] <= work_q[j-1];
      end
      if (at[DllStage+DividerLatency] && (j == (DllStage + DividerLatency) / GrantInterval)) begin
        work_q[j].tau <= quotient;
      end
      if (at[PllStage+DividerLatency] && (j == (PllStage + DividerLatency) / GrantInterval)) begin
        work_q[j].phi <= quotient;
      end
      if (at[FllStage+DividerLatency] && (j == (FllStage + DividerLatency) / GrantInterval)) begin
        work_q[j].nu <= quotient;
      end
      if (at[Cn0Stage+DividerLatency] && (j == (Cn0Stage + DividerLatency) / GrantInterval)) begin
        work_q[j].cn0_ratio <= quotient;
      end
    end
  end

  always_comb begin
    work_o = '{
        pass: work_q[NumSlots-1].pass,
        rest: work_q[NumSlots-1].rest,
        nu_valid: work_q[NumSlots-1].nu_valid,
        cn0_valid: work_q[NumSlots-1].cn0_valid,
        tau: work_q[NumSlots-1].tau,
        phi: work_q[NumSlots-1].phi,
        nu: work_q[NumSlots-1].nu_valid ? work_q[NumSlots-1].nu : '0,
        cn0_ratio: work_q[NumSlots-1].cn0_valid ? work_q[NumSlots-1].cn0_ratio : '0
    };
  end

  assign valid_o = valid_q[Latency-1];

  `MSL_ASSERT(RecordsApart, valid_i |-> (valid_q[GrantInterval-2:0] == '0), clk_i, rst_ni)

endmodule
