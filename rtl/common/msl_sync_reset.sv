// Active-low reset synchronizer with test-mode bypass
`include "msl_assert.svh"

module msl_sync_reset #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_mode_i,
    output logic rst_no
);

  logic [STAGES-1:0] stage_q;

  // Assert at once, release after STAGES clean edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  // Scan controls the reset pin directly in test mode
  assign rst_no = test_mode_i ? rst_ni : stage_q[STAGES-1];

  // Parameter checks
  if (STAGES < 2) begin : gen_stages_check
    $error("msl_sync_reset needs at least two stages");
  end

  `MSL_ASSERT(ResetFollowsPin, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `MSL_ASSERT(ReleaseAfterStages, $rose(rst_no) && !test_mode_i |-> $past(rst_ni, STAGES - 1),
              clk_i, 1'b1)

endmodule
