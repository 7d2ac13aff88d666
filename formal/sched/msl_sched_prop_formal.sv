// Propagation unit as the proof sees it: one request at a time, answered with its channel and
// generation two cycles after it was taken, with a free boundary flag and the context passed through
module msl_sched_prop
  import msl_pkg::*;
(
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

  (* anyseq *)logic      has_epoch;

  logic      valid_q       [2];
  prop_rsp_t rsp_q;
  logic      accept;
  logic      unused_inputs;

  assign unused_inputs = ^{req_i.mode, req_i.blocks, req_i.dead_advance, code_length_i, scale_i};
  assign req_ready_o   = !valid_q[0] && !valid_q[1];
  assign accept        = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
      valid_q[1] <= 1'b0;
    end else begin
      valid_q[0] <= accept;
      valid_q[1] <= valid_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      rsp_q.chan <= req_i.chan;
      rsp_q.gen  <= req_i.gen;
      rsp_q.ctx  <= req_i.ctx;
    end
  end

  assign rsp_valid_o = valid_q[1];

  always_comb begin
    rsp_o           = rsp_q;
    rsp_o.has_epoch = has_epoch;
  end

endmodule
