// Arbiter proof harness: free requests from reset on

module msl_loop_arbiter_formal #(
    parameter  int unsigned Channels = 8,
    localparam int unsigned IndexW   = $clog2(Channels)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [Channels-1:0] request_i,
    output logic                grant_valid_o,
    output logic [  IndexW-1:0] grant_index_o
);

  msl_loop_arbiter #(
      .NumChannels(Channels)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request_i),
      .grant_valid_o(grant_valid_o),
      .grant_index_o(grant_index_o)
  );

  logic f_past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    f_past_valid_q <= 1'b1;
  end

  always_comb begin
    if (!f_past_valid_q) begin
      assume (!rst_ni);
    end
  end

endmodule
