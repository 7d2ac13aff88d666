// Loop filters of one record: Doppler update, carrier and code frequencies and their increments
//
// The gains multiply the discriminators, the Doppler moves by the PLL and FLL terms with
// saturation, and the carrier frequency adds the proportional PLL term and the IF. The code
// frequency is the nominal rate plus the Doppler scaled by 1/1540 plus the DLL term. Both go
// through the start multiplier with FE_RATE_K.
`include "msl_assert.svh"

module msl_loop_filter
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    localparam int unsigned FrontLatency = 9,
    localparam int unsigned RateLatency  = 6,
    localparam int unsigned Latency      = FrontLatency + RateLatency
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  lock_out_t    work_i,
    output logic         valid_o,
    output loop_result_t work_o
);

  localparam int unsigned ProductW = 34;
  localparam int unsigned WideW33 = FreqW + 1;
  localparam logic signed [FreqW-1:0] FreqMax = {1'b0, {(FreqW - 1) {1'b1}}};
  localparam logic signed [FreqW-1:0] FreqMin = {1'b1, {(FreqW - 1) {1'b0}}};

  function automatic logic signed [FreqW-1:0] saturate(logic signed [WideW33-1:0] value);
    if (value > WideW33'(FreqMax)) begin
      return FreqMax;
    end else if (value < WideW33'(FreqMin)) begin
      return FreqMin;
    end
    return FreqW'(value);
  endfunction

  logic         [Latency-1:0] valid_q;
  filter_work_t [Latency-1:0] work_q;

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

  // Gain products
  logic signed [ProductW-1:0] product_k1;
  logic signed [ProductW-1:0] product_k2;
  logic signed [ProductW-1:0] product_fll;
  logic signed [ProductW-1:0] product_dll;

  msl_loop_mul16 u_k1_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      ($signed({2'b00, work_i.settings.profile.pll_k1})),
      .b_i      (17'(work_i.phi)),
      .product_o(product_k1)
  );

  msl_loop_mul16 u_k2_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      ($signed({2'b00, work_i.settings.profile.pll_k2})),
      .b_i      (17'(work_i.phi)),
      .product_o(product_k2)
  );

  msl_loop_mul16 u_fll_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      ($signed({2'b00, work_i.settings.profile.fll_gain})),
      .b_i      (17'(work_i.nu)),
      .product_o(product_fll)
  );

  msl_loop_mul16 u_dll_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      ($signed({2'b00, work_i.settings.profile.dll_gain})),
      .b_i      (17'(work_i.tau)),
      .product_o(product_dll)
  );

  always_ff @(posedge clk_i) begin
    work_q[0].lock <= work_i;
    work_q[1]      <= work_q[0];
  end

  // PLL integrator term
  filter_work_t             w2;
  logic                     use_pll;
  logic signed  [FreqW-1:0] term_k2;

  assign w2      = work_q[1];
  assign use_pll = w2.lock.update && (w2.lock.mode == LoopPll);
  assign term_k2 = FreqW'(product_k2 >>> 9);

  always_ff @(posedge clk_i) begin
    work_q[2] <= w2;
    work_q[2].term_k1 <= FreqW'(product_k1 >>> 9);
    work_q[2].term_fll <= FreqW'(product_fll >>> 9);
    work_q[2].term_dll <= FreqW'(product_dll >>> 17);
    work_q[2].doppler_mid <= saturate(
        WideW33'(w2.lock.rest.doppler) + (use_pll ? WideW33'(term_k2) : '0)
    );
  end

  // FLL term
  filter_work_t w3;
  logic         use_fll;

  assign w3 = work_q[2];
  assign use_fll = w3.lock.update && w3.lock.nu_valid
      && ((w3.lock.mode == LoopFll) || w3.lock.settings.profile.assist);

  always_ff @(posedge clk_i) begin
    work_q[3] <= w3;
    work_q[3].lock.rest.doppler <= saturate(
        WideW33'(w3.doppler_mid) + (use_fll ? WideW33'(w3.term_fll) : '0)
    );
  end

  // Carrier Doppler and code aiding products
  filter_work_t                w4;
  logic signed  [ProductW-1:0] aid_high;
  logic signed  [ProductW-1:0] aid_low;

  assign w4 = work_q[3];

  msl_loop_mul16 u_aid_high (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (17'($signed(w4.lock.rest.doppler[FreqW-1:16]))),
      .b_i      ($signed({1'b0, AidRatio})),
      .product_o(aid_high)
  );

  msl_loop_mul16 u_aid_low (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      ($signed({1'b0, w4.lock.rest.doppler[15:0]})),
      .b_i      ($signed({1'b0, AidRatio})),
      .product_o(aid_low)
  );

  always_ff @(posedge clk_i) begin
    work_q[4] <= w4;
    work_q[4].carrier_doppler <= (w4.lock.update && (w4.lock.mode == LoopPll)) ? saturate(
        WideW33'(w4.lock.rest.doppler) + WideW33'(w4.term_k1)
    ) : w4.lock.rest.doppler;
  end

  always_ff @(posedge clk_i) begin
    work_q[5] <= work_q[4];
    work_q[5].carr_freq <= FreqW'(work_q[4].lock.settings.if_freq
        + (work_q[4].carrier_doppler >>> 8));
  end

  always_ff @(posedge clk_i) begin
    work_q[6]     <= work_q[5];
    work_q[6].aid <= $signed(FreqW'(aid_high) + FreqW'(aid_low[ProductW-1:16])) >>> 16;
  end

  always_ff @(posedge clk_i) begin
    work_q[7]           <= work_q[6];
    work_q[7].code_base <= work_q[6].lock.settings.code_nominal + work_q[6].aid;
  end

  always_ff @(posedge clk_i) begin
    work_q[8]           <= work_q[7];
    work_q[8].code_freq <= work_q[7].code_base + work_q[7].term_dll;
  end

  // Increments
  filter_work_t            w9;
  logic                    code_valid;
  logic                    carr_valid;
  logic         [NcoW-1:0] code_inc;
  logic         [NcoW-1:0] carr_inc;

  assign w9 = work_q[8];

  msl_loop_rate_mul u_code_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q[8]),
      .signed_i(1'b0),
      .freq_i  (w9.code_freq),
      .rate_k_i(w9.lock.settings.rate_k),
      .valid_o (code_valid),
      .inc_o   (code_inc)
  );

  msl_loop_rate_mul u_carr_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q[8]),
      .signed_i(1'b1),
      .freq_i  (w9.carr_freq),
      .rate_k_i(w9.lock.settings.rate_k),
      .valid_o (carr_valid),
      .inc_o   (carr_inc)
  );

  always_ff @(posedge clk_i) begin
    for (int s = FrontLatency; s < Latency; s++) begin
      work_q[s] <= work_q[s-1];
    end
  end

  always_comb begin
    work_o = '{
        rest: work_q[Latency-1].lock.rest,
        flags_next: work_q[Latency-1].lock.flags_next,
        epoch: work_q[Latency-1].lock.epoch,
        sync_apply: work_q[Latency-1].lock.sync_apply,
        update: work_q[Latency-1].lock.update,
        nu_valid: work_q[Latency-1].lock.nu_valid,
        loss: work_q[Latency-1].lock.loss,
        tau: work_q[Latency-1].lock.tau,
        phi: work_q[Latency-1].lock.phi,
        nu: work_q[Latency-1].lock.nu,
        cn0_ratio: work_q[Latency-1].lock.cn0_ratio,
        code_freq: work_q[Latency-1].code_freq,
        carr_freq: work_q[Latency-1].carr_freq,
        rates: '{code_inc: code_inc, carr_inc: carr_inc}
    };
  end

  assign valid_o = valid_q[Latency-1];

  `MSL_ASSERT(IncrementsAligned, valid_o == code_valid && valid_o == carr_valid, clk_i, rst_ni)

endmodule
