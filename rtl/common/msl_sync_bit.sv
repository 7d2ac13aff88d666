// Flop synchronizer for quasi-static levels and Gray-coded vectors
`include "msl_assert.svh"

module msl_sync_bit #(
    parameter int unsigned             WIDTH       = 1,
    parameter int unsigned             STAGES      = 2,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < STAGES; i++) begin
        stage_q[i] <= RESET_VALUE;
      end
    end else begin
      stage_q[0] <= d_i;
      for (int i = 1; i < STAGES; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign q_o = stage_q[STAGES-1];

  // Parameter checks
  if (STAGES < 2) begin : gen_stages_check
    $error("msl_sync_bit needs at least two stages");
  end

  `MSL_ASSERT_KNOWN(SyncOutKnown, q_o, clk_i, rst_ni)
  `MSL_ASSERT(SyncFollowsChain, q_o == $past(stage_q[STAGES-2]), clk_i, rst_ni)

endmodule
