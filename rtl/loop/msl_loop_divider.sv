// Pipelined quotient for the loop discriminators
//
// We compute sign(num) * min(floor(|num| * 2^15 / den), 32767), and 0 when den is 0. The first
// stages take |num| and decide saturation, so the fifteen restoring steps only ever see a
// remainder below den and each step is one compare-subtract. The sign goes on in the last stage.
`include "msl_assert.svh"

module msl_loop_divider #(
    parameter  int unsigned OperandW  = 32,
    localparam int unsigned QuotientW = 16,
    localparam int unsigned Steps     = QuotientW - 1,
    localparam int unsigned Latency   = msl_loop_pkg::DividerLatency
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic signed [ OperandW-1:0] num_i,
    input  logic        [ OperandW-1:0] den_i,
    output logic signed [QuotientW-1:0] quotient_o
);

  localparam int unsigned RemW = OperandW + 1;
  localparam logic [QuotientW-2:0] QuotientMax = '1;

  // Parameter checks: two stages for magnitude and saturation, the steps, one for the sign
  if (Latency != Steps + 3) begin : gen_latency_check
    $error("msl_loop_divider: the stages do not add up to DividerLatency");
  end

  typedef struct packed {
    logic negative;
    logic zero;
    logic saturate;
    logic [RemW-1:0] den;
    logic [RemW-1:0] rem;
    logic [QuotientW-2:0] bits;
  } step_t;

  // Magnitude
  step_t magnitude_q;

  always_ff @(posedge clk_i) begin
    magnitude_q.negative <= num_i[OperandW-1];
    magnitude_q.zero     <= den_i == '0;
    magnitude_q.saturate <= 1'b0;
    magnitude_q.den      <= RemW'(den_i);
    magnitude_q.rem      <= num_i[OperandW-1] ? -RemW'(num_i) : RemW'(num_i);
    magnitude_q.bits     <= '0;
  end

  // Saturation
  step_t [Steps:0] steps_q;

  always_ff @(posedge clk_i) begin
    steps_q[0]          <= magnitude_q;
    steps_q[0].saturate <= magnitude_q.rem >= magnitude_q.den;
  end

  // Restoring steps, quotient bit 14 first
  for (genvar s = 0; s < Steps; s++) begin : gen_step
    logic [RemW-1:0] doubled;
    logic [RemW-1:0] trial;

    assign doubled = steps_q[s].rem << 1;
    assign trial   = doubled - steps_q[s].den;

    always_ff @(posedge clk_i) begin
      steps_q[s+1] <= steps_q[s];
      if (doubled >= steps_q[s].den) begin
        steps_q[s+1].rem             <= trial;
        steps_q[s+1].bits[Steps-1-s] <= 1'b1;
      end else begin
        steps_q[s+1].rem <= doubled;
      end
    end
  end

  // Saturation and sign
  step_t                 last;
  logic  [QuotientW-1:0] magnitude;

  assign last      = steps_q[Steps];
  assign magnitude = last.zero ? '0 : last.saturate ? {1'b0, QuotientMax} : {1'b0, last.bits};

  always_ff @(posedge clk_i) begin
    quotient_o <= last.negative ? -$signed(magnitude) : $signed(magnitude);
  end

`ifndef SYNTHESIS
  // Reference quotient on 64-bit integers
  logic        [         63:0] reference_magnitude;
  logic signed [QuotientW-1:0] reference_quotient;

  always_comb begin
    reference_magnitude = '0;
    if (den_i != '0) begin
      reference_magnitude = ((num_i[OperandW-1] ? -64'(num_i) : 64'(num_i)) << Steps) / 64'(den_i);
      if (reference_magnitude > 64'(QuotientMax)) begin
        reference_magnitude = 64'(QuotientMax);
      end
    end
    reference_quotient = num_i[OperandW-1] ? -$signed(QuotientW'(reference_magnitude)) :
        $signed(QuotientW'(reference_magnitude));
  end

  // The reference history only holds once the pipeline has run for its latency
  logic [4:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (settled_q < 5'(Latency)) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  `MSL_ASSERT(QuotientMatches, settled_q == 5'(Latency) |-> quotient_o == $past(reference_quotient,
                                                                                Latency), clk_i,
              rst_ni)
`endif

endmodule
