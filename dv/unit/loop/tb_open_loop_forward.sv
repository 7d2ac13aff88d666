// CH_CFG.OPEN_LOOP forwarded to the loop engine as the host does it, one changed channel per cycle
module tb_open_loop_forward
  import msl_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic  [NumChannels-1:0] open_loop_i,
    output logic                    valid_o,
    output chan_t                   chan_o,
    output logic                    bit_o,
    output logic  [NumChannels-1:0] sent_o
);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      sent_o  <= '0;
    end else begin
      int changed;
      changed = -1;
      for (int c = NumChannels - 1; c >= 0; c--) begin
        if (open_loop_i[c] != sent_o[c]) changed = c;
      end
      valid_o <= changed >= 0;
      if (changed >= 0) begin
        chan_o          <= chan_t'(changed);
        bit_o           <= open_loop_i[changed];
        sent_o[changed] <= open_loop_i[changed];
      end
    end
  end

endmodule
