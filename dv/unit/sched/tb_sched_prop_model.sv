// Stand-in for msl_sched_prop in the scheduler testbench: the reference arithmetic, one request at
// a time, answered a fixed number of cycles after it was taken
module msl_sched_prop
  import msl_pkg::*;
#(
    parameter int unsigned Latency = 6
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  prop_req_t req_i,
    input  chip_t     code_length_i,
    input  rs_scale_t scale_i,
    output logic      rsp_valid_o,
    output prop_rsp_t rsp_o
);

  logic      busy_q;
  int        count_q;
  prop_rsp_t rsp_q;

  assign req_ready_o = !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      count_q <= 0;
    end else if (req_valid_i && req_ready_o) begin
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
      busy_q  <= 1'b1;
      count_q <= Latency - 1;
      rsp_q   <= answer;
    end else if (busy_q) begin
      if (count_q == 0) busy_q <= 1'b0;
      else count_q <= count_q - 1;
    end
  end

  assign rsp_valid_o = busy_q && (count_q == 0);
  assign rsp_o       = rsp_q;

endmodule
