// Discriminators at a window end: DLL, PLL, FLL and the C/N0 power ratio
//
// We form the numerator and denominator of each ratio in a few short stages and then run the four
// quotients through their own dividers side by side. The FLL reduces this window's prompt to ten
// bits, keeps it as the previous prompt, and forms cross and dot with the one kept last time.
`include "msl_assert.svh"

module msl_loop_disc
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    localparam int unsigned FrontLatency   = 7,
    localparam int unsigned DividerLatency = 18,
    localparam int unsigned Latency        = FrontLatency + DividerLatency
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

  logic       [Latency-1:0] valid_q;
  disc_work_t [Latency-1:0] work_q;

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

  // Numerators, magnitudes and validity
  window_slot_t sums;

  assign sums = work_i.sums;

  always_ff @(posedge clk_i) begin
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
    work_q[0].nu_valid <= work_i.pass.window_end && sums.window_complete && work_i.rest.prev_valid;
    work_q[0].cn0_valid <= work_i.cell_end && sums.cell_complete;
    work_q[0].fll_i1 <= work_i.rest.prev_i;
    work_q[0].fll_q1 <= work_i.rest.prev_q;
  end

  // Cell powers
  logic signed [ProductW-1:0] power_i;
  logic signed [ProductW-1:0] power_q;

  msl_loop_mul16 u_power_i (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (17'(work_i.sums.cell_i)),
      .b_i      (17'(work_i.sums.cell_i)),
      .product_o(power_i)
  );

  msl_loop_mul16 u_power_q (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (17'(work_i.sums.cell_q)),
      .b_i      (17'(work_i.sums.cell_q)),
      .product_o(power_q)
  );

  // PLL denominator and FLL shift
  logic [4:0] length1;

  assign length1 = bit_length(work_q[0].fll_mask);

  always_ff @(posedge clk_i) begin
    work_q[1]           <= work_q[0];
    work_q[1].pll_den   <= 32'(work_q[0].abs_i) + 32'(work_q[0].abs_q);
    work_q[1].fll_shift <= (length1 > 5'(KeepW)) ? length1 - 5'(KeepW) : '0;
  end

  // Reduced prompt, kept for the next window, and the C/N0 ratio operands
  disc_work_t             w2;
  logic signed [SumW-1:0] reduced_i;
  logic signed [SumW-1:0] reduced_q;

  assign w2        = work_q[1];
  assign reduced_i = w2.sums.sum_i >>> w2.fll_shift;
  assign reduced_q = w2.sums.sum_q >>> w2.fll_shift;

  always_ff @(posedge clk_i) begin
    work_q[2]         <= w2;
    work_q[2].fll_i2  <= PrevW'(reduced_i);
    work_q[2].fll_q2  <= PrevW'(reduced_q);
    work_q[2].cn0_num <= 32'(power_i) + 32'(power_q);
    work_q[2].cn0_den <= 32'(w2.sums.cell_wide) << 5;
    if (w2.pass.window_end) begin
      work_q[2].rest.prev_i     <= PrevW'(reduced_i);
      work_q[2].rest.prev_q     <= PrevW'(reduced_q);
      work_q[2].rest.prev_valid <= w2.sums.window_complete;
    end
  end

  // Cross and dot products
  disc_work_t w3;

  assign w3 = work_q[2];

  always_ff @(posedge clk_i) begin
    work_q[3]            <= w3;
    work_q[3].product_iq <= (2 * PrevW)'(w3.fll_i1) * (2 * PrevW)'(w3.fll_q2);
    work_q[3].product_qi <= (2 * PrevW)'(w3.fll_q1) * (2 * PrevW)'(w3.fll_i2);
    work_q[3].product_ii <= (2 * PrevW)'(w3.fll_i1) * (2 * PrevW)'(w3.fll_i2);
    work_q[3].product_qq <= (2 * PrevW)'(w3.fll_q1) * (2 * PrevW)'(w3.fll_q2);
  end

  always_ff @(posedge clk_i) begin
    work_q[4] <= work_q[3];
    work_q[4].fll_cross <= (2 * PrevW + 1)'(work_q[3].product_iq) - (2 * PrevW + 1)'(work_q[3].product_qi);
    work_q[4].fll_dot   <= (2 * PrevW + 1)'(work_q[3].product_ii) + (2 * PrevW + 1)'(work_q[3].product_qq);
  end

  disc_work_t w5;

  assign w5 = work_q[4];

  always_ff @(posedge clk_i) begin
    work_q[5]               <= w5;
    work_q[5].fll_cross_abs <= w5.fll_cross[2*PrevW] ? -w5.fll_cross : w5.fll_cross;
    work_q[5].fll_dot_abs   <= w5.fll_dot[2*PrevW] ? -w5.fll_dot : w5.fll_dot;
    work_q[5].fll_num       <= w5.fll_dot[2*PrevW] ? -32'(w5.fll_cross) : 32'(w5.fll_cross);
  end

  always_ff @(posedge clk_i) begin
    work_q[6]         <= work_q[5];
    work_q[6].fll_den <= 32'(work_q[5].fll_cross_abs) + 32'(work_q[5].fll_dot_abs);
  end

  // Quotients
  disc_work_t w7;
  disc_t      tau;
  disc_t      phi;
  disc_t      nu;
  disc_t      ratio;

  assign w7 = work_q[6];

  msl_loop_divider u_dll_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .num_i     (w7.dll_num),
      .den_i     (w7.dll_den),
      .quotient_o(tau)
  );

  msl_loop_divider u_pll_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .num_i     (w7.pll_num),
      .den_i     (w7.pll_den),
      .quotient_o(phi)
  );

  msl_loop_divider u_fll_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .num_i     (w7.fll_num),
      .den_i     (w7.fll_den),
      .quotient_o(nu)
  );

  msl_loop_divider u_cn0_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .num_i     (w7.cn0_num),
      .den_i     (w7.cn0_den),
      .quotient_o(ratio)
  );

  // The stage word waits beside the dividers and picks up their quotients on the way out
  always_ff @(posedge clk_i) begin
    for (int s = FrontLatency; s < Latency; s++) begin
      work_q[s] <= work_q[s-1];
    end
  end

  always_comb begin
    work_o = '{
        pass: work_q[Latency-1].pass,
        rest: work_q[Latency-1].rest,
        nu_valid: work_q[Latency-1].nu_valid,
        cn0_valid: work_q[Latency-1].cn0_valid,
        tau: tau,
        phi: phi,
        nu: work_q[Latency-1].nu_valid ? nu : '0,
        cn0_ratio: work_q[Latency-1].cn0_valid ? ratio : '0
    };
  end

  assign valid_o = valid_q[Latency-1];

endmodule
