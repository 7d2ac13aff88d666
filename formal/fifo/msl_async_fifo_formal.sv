// Formal harness: both resets free, sequence-numbered payload checked end to end
module msl_async_fifo_formal #(
    localparam int unsigned Width = 6,
    localparam int unsigned Depth = 4
) (
    input logic wr_clk_i,
    input logic rd_clk_i,
    input logic wr_rst_pin_ni,
    input logic rd_rst_pin_ni,
    input logic wr_valid_i,
    input logic rd_ready_i
);

  logic             wr_rst_n;
  logic             rd_rst_n;
  logic             wr_ready;
  logic             wr_clearing;
  logic             rd_valid;
  logic [Width-1:0] rd_data;
  logic             rd_clearing;
  logic [Width-1:0] next_seq_q;
  logic [Width-1:0] epoch_first_q;
  logic [Width-1:0] expect_q;
  logic             started_q;

  msl_sync_reset u_wr_reset (
      .clk_i      (wr_clk_i),
      .rst_ni     (wr_rst_pin_ni),
      .test_mode_i(1'b0),
      .rst_no     (wr_rst_n)
  );

  msl_sync_reset u_rd_reset (
      .clk_i      (rd_clk_i),
      .rst_ni     (rd_rst_pin_ni),
      .test_mode_i(1'b0),
      .rst_no     (rd_rst_n)
  );

  msl_async_fifo #(
      .WIDTH(Width),
      .DEPTH(Depth)
  ) u_dut (
      .wr_clk_i     (wr_clk_i),
      .wr_rst_ni    (wr_rst_n),
      .wr_valid_i   (wr_valid_i),
      .wr_data_i    (next_seq_q),
      .wr_ready_o   (wr_ready),
      .wr_clearing_o(wr_clearing),
      .rd_clk_i     (rd_clk_i),
      .rd_rst_ni    (rd_rst_n),
      .rd_valid_o   (rd_valid),
      .rd_data_o    (rd_data),
      .rd_ready_i   (rd_ready_i),
      .rd_clearing_o(rd_clearing)
  );

  // Both domains start in reset, held over their first clock edge
  logic wr_started_q;
  logic rd_started_q;

  initial wr_started_q = 1'b0;
  initial rd_started_q = 1'b0;

  always_ff @(posedge wr_clk_i) wr_started_q <= 1'b1;
  always_ff @(posedge rd_clk_i) rd_started_q <= 1'b1;

  always_comb begin
    if (!wr_started_q) assume (!wr_rst_pin_ni);
    if (!rd_started_q) assume (!rd_rst_pin_ni);
  end

  initial next_seq_q = '0;
  initial started_q = 1'b0;

  // Writer numbers every accepted word
  always_ff @(posedge wr_clk_i) begin
    if (wr_valid_i && wr_ready) begin
      next_seq_q <= next_seq_q + 1'b1;
    end
  end

  // First word of each write epoch, taken as the write side leaves its clear
  always_ff @(negedge wr_clearing) begin
    epoch_first_q <= next_seq_q;
  end

  // Reader expects consecutive words from the epoch it resumed in
  always_ff @(posedge rd_clk_i) begin
    if (rd_clearing) begin
      expect_q  <= epoch_first_q;
      started_q <= 1'b1;
    end else if (rd_valid && rd_ready_i) begin
      expect_q <= expect_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i) begin
    if (rd_rst_n && started_q && !rd_clearing && rd_valid && rd_ready_i) begin
      // Right word, so nothing lost, duplicated or left over from before a clear
      assert (rd_data == expect_q);
      // Never ahead of the writer, so never a read from empty
      assert (expect_q != next_seq_q);
    end
    if (rd_valid) begin
      assert (!rd_clearing);
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_clearing) begin
      assert (!wr_ready);
    end
  end

endmodule
