// Loop filters of one record: Doppler update, carrier and code frequencies and their increments
//
// The gains multiply the discriminators, the Doppler moves by the PLL and FLL terms with
// saturation, and the carrier frequency adds the proportional PLL term and the IF. The code
// frequency is the nominal rate plus the Doppler scaled by 1/1540 plus the DLL term. Both go
// through the rate multiplier with FE_RATE_K. One 16 x 16 multiplier serves the four gains and the
// two halves of the code aiding in consecutive stages.
`include "msl_assert.svh"

module msl_loop_filter
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    localparam int unsigned CarrStage = 6,
    localparam int unsigned CodeStage = 9,
    localparam int unsigned CarrDone  = CarrStage + RateMulLatency,
    localparam int unsigned Latency   = CodeStage + RateMulLatency
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  lock_out_t    work_i,
    output logic         valid_o,
    output loop_result_t work_o,
    input  logic         rate_valid_i,
    output logic         rate_ready_o,
    input  rate_op_t     rate_i,
    output logic         rate_valid_o,
    output rate_result_t rate_o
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

  // Stage k works in the cycle in which at[k] is high, and slot register k / GrantInterval holds
  // the record meanwhile
  localparam int unsigned NumSlots = (Latency + GrantInterval - 1) / GrantInterval;
  localparam int unsigned OperandW = 17;

  // Parameter checks
  if ((NumSlots != 2) || (CodeStage <= GrantInterval)) begin : gen_slot_check
    $error("msl_loop_filter: the stages must span exactly two slots");
  end
  if (Latency != FilterLatency) begin : gen_latency_check
    $error("msl_loop_filter: the stages do not add up to FilterLatency");
  end

  logic         [ Latency-1:0] valid_q;
  logic         [ Latency-1:0] at;
  filter_work_t [NumSlots-1:0] work_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign at = {valid_q[Latency-2:0], valid_i};

  // Products
  // PLL K2 in stage 0, FLL in 1, PLL K1 in 2, DLL in 3, then the high and low halves of the
  // Doppler for the code aiding in 4 and 5. Each product is read two stages after its operands.
  filter_work_t                w;
  logic signed  [OperandW-1:0] operand_a;
  logic signed  [OperandW-1:0] operand_b;
  logic signed  [ProductW-1:0] product;

  assign w = work_q[0];

  always_comb begin
    operand_a = $signed({2'b00, work_i.settings.profile.pll_k2});
    operand_b = OperandW'(work_i.phi);
    if (at[1]) begin
      operand_a = $signed({2'b00, w.lock.settings.profile.fll_gain});
      operand_b = OperandW'(w.lock.nu);
    end else if (at[2]) begin
      operand_a = $signed({2'b00, w.lock.settings.profile.pll_k1});
      operand_b = OperandW'(w.lock.phi);
    end else if (at[3]) begin
      operand_a = $signed({2'b00, w.lock.settings.profile.dll_gain});
      operand_b = OperandW'(w.lock.tau);
    end else if (at[4]) begin
      operand_a = OperandW'($signed(w.lock.rest.doppler[FreqW-1:16]));
      operand_b = $signed({1'b0, AidRatio});
    end else if (at[5]) begin
      operand_a = $signed({1'b0, w.lock.rest.doppler[15:0]});
      operand_b = $signed({1'b0, AidRatio});
    end
  end

  msl_loop_mul16 u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (operand_a),
      .b_i      (operand_b),
      .product_o(product)
  );

  // Doppler, carrier frequency and code aiding
  logic                    use_pll;
  logic                    use_fll;
  logic signed [FreqW-1:0] term;

  assign use_pll = w.lock.update && (w.lock.mode == LoopPll);
  assign use_fll = w.lock.update && w.lock.nu_valid
      && ((w.lock.mode == LoopFll) || w.lock.settings.profile.assist);
  assign term = FreqW'(product >>> 9);

  always_ff @(posedge clk_i) begin
    if (at[0]) begin
      work_q[0].lock <= work_i;
    end

    // PLL integrator term, then the FLL term
    if (at[2]) begin
      work_q[0].doppler_mid <=
          saturate(WideW33'(w.lock.rest.doppler) + (use_pll ? WideW33'(term) : '0));
    end
    if (at[3]) begin
      work_q[0].lock.rest.doppler <=
          saturate(WideW33'(w.doppler_mid) + (use_fll ? WideW33'(term) : '0));
    end

    // Carrier Doppler with the proportional PLL term
    if (at[4]) begin
      work_q[0].carrier_doppler <= use_pll ?
          saturate(WideW33'(w.lock.rest.doppler) + WideW33'(term)) : w.lock.rest.doppler;
    end

    // Carrier frequency, and the code base with the DLL term added ahead of the aiding
    if (at[5]) begin
      work_q[0].carr_freq <= FreqW'(w.lock.settings.if_freq + (w.carrier_doppler >>> 8));
      work_q[0].code_base <= w.lock.settings.code_nominal + FreqW'(product >>> 17);
    end

    // Code aiding, Doppler times 10894 / 2^32
    if (at[6]) begin
      work_q[0].aid <= FreqW'(product);
    end
    if (at[7]) begin
      work_q[0].aid <= $signed(FreqW'(w.aid) + FreqW'(product[ProductW-1:16])) >>> 16;
    end
  end

  // Code frequency and increments
  filter_work_t            last;
  logic                    rate_valid;
  logic         [NcoW-1:0] rate_inc;

  assign last = work_q[NumSlots-1];

  always_ff @(posedge clk_i) begin
    if (at[GrantInterval]) begin
      work_q[1]           <= w;
      work_q[1].code_freq <= w.code_base + w.aid;
    end
    if (at[CarrDone]) begin
      work_q[1].carr_inc <= rate_inc;
    end
  end

  // The rate multiplier takes a start or rescale operation in any cycle without a record
  typedef struct packed {
    logic command;
    rate_owner_e owner;
  } rate_tag_t;

  logic      record_rate;
  rate_tag_t rate_tag;

  assign record_rate  = at[CarrStage] || at[CodeStage];
  assign rate_ready_o = !record_rate;

  msl_loop_rate_mul #(
      .TagW($bits(rate_tag_t))
  ) u_rate_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(record_rate || rate_valid_i),
      .tag_i(record_rate ? '0 : rate_tag_t'{command: 1'b1, owner: rate_i.owner}),
      .signed_i(record_rate ? at[CarrStage] : rate_i.is_signed),
      .scale_i(!record_rate && rate_i.scale),
      .freq_i(at[CarrStage] ? w.carr_freq : at[CodeStage] ? last.code_freq : rate_i.freq),
      .rate_k_i(at[CarrStage] ? w.lock.settings.rate_k
                              : at[CodeStage] ? last.lock.settings.rate_k : rate_i.rate_k),
      .valid_o(rate_valid),
      .tag_o(rate_tag),
      .inc_o(rate_inc)
  );

  assign rate_valid_o = rate_valid && rate_tag.command;
  assign rate_o       = '{owner: rate_tag.owner, inc: rate_inc};

  always_comb begin
    work_o = '{
        rest: last.lock.rest,
        flags_next: last.lock.flags_next,
        epoch: last.lock.epoch,
        sync_apply: last.lock.sync_apply,
        update: last.lock.update,
        nu_valid: last.lock.nu_valid,
        loss: last.lock.loss,
        tau: last.lock.tau,
        phi: last.lock.phi,
        nu: last.lock.nu,
        cn0_ratio: last.lock.cn0_ratio,
        code_freq: last.code_freq,
        carr_freq: last.carr_freq,
        rates: '{code_inc: rate_inc, carr_inc: last.carr_inc}
    };
  end

  assign valid_o = valid_q[Latency-1];

  `MSL_ASSERT(IncrementsAligned,
              (rate_valid && !rate_tag.command) == (valid_q[CarrDone-1] || valid_q[Latency-1]),
              clk_i, rst_ni)
  `MSL_ASSERT(RecordsApart, valid_i |-> (valid_q[GrantInterval-2:0] == '0), clk_i, rst_ni)

endmodule
