// Register port of a unit that is not built: every access answers with error
`include "msl_assert.svh"

module msl_reg_unit_absent
  import msl_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          req_valid_i,
    input  unit_reg_req_t req_i,
    output logic          rsp_valid_o,
    output unit_reg_rsp_t rsp_o
);

  logic rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= req_valid_i;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = '{error: 1'b1, rdata: '0};

  logic unused_req;
  assign unused_req = ^req_i;

  `MSL_ASSERT_KNOWN(RequestKnown, req_valid_i, clk_i, rst_ni)

endmodule
