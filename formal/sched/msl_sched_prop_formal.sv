// Propagation unit as the proof sees it: channel and generation of each request after two
// cycles, with a free boundary flag and the context passed through
module msl_sched_prop
  import msl_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      sleep_i,
    input  logic      req_valid_i,
    input  prop_req_t req_i,
    input  chip_t     code_length_i,
    input  rs_scale_t scale_i,
    output logic      rsp_valid_o,
    output prop_rsp_t rsp_o
);

  (* anyseq *)logic      has_epoch;

  logic      valid_q       [2];
  prop_rsp_t rsp_q         [2];
  logic      unused_inputs;

  assign unused_inputs = ^{sleep_i, req_i.mode, req_i.blocks, req_i.dead_advance, code_length_i,
                           scale_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
      valid_q[1] <= 1'b0;
    end else begin
      valid_q[0] <= req_valid_i;
      valid_q[1] <= valid_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_q[0].chan <= req_i.chan;
    rsp_q[0].gen  <= req_i.gen;
    rsp_q[0].ctx  <= req_i.ctx;
    rsp_q[1]      <= rsp_q[0];
  end

  assign rsp_valid_o = valid_q[1];

  always_comb begin
    rsp_o           = rsp_q[1];
    rsp_o.has_epoch = has_epoch;
  end

endmodule
