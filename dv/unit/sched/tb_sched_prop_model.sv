// Stand-in for msl_sched_prop in the scheduler testbench: the reference arithmetic at a fixed latency
module msl_sched_prop
  import msl_pkg::*;
#(
    parameter int unsigned Latency = 6
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      sleep_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      req_valid_i,
    input  prop_req_t req_i,
    input  chip_t     code_length_i,
    input  rs_scale_t scale_i,
    output logic      rsp_valid_o,
    output prop_rsp_t rsp_o
);

  logic      valid_q[Latency];
  prop_rsp_t rsp_q  [Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Latency; stage++) valid_q[stage] <= 1'b0;
    end else begin
      prop_rsp_t answer;
      logic      has_epoch;
      answer.chan = req_i.chan;
      answer.gen  = req_i.gen;
      if (req_i.mode == PropWake) begin
        answer.ctx = tb_prop_ref_pkg::wake(req_i.ctx, 32'(req_i.blocks), code_length_i, has_epoch);
      end else begin
        answer.ctx = tb_prop_ref_pkg::rescale(req_i.ctx, req_i.dead_advance, scale_i, code_length_i,
                                              has_epoch);
      end
      answer.has_epoch = has_epoch;
      valid_q[0] <= req_valid_i;
      rsp_q[0]   <= answer;
      for (int stage = 1; stage < Latency; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        rsp_q[stage]   <= rsp_q[stage-1];
      end
    end
  end

  assign rsp_valid_o = valid_q[Latency-1];
  assign rsp_o       = rsp_q[Latency-1];

endmodule
