// Lint top for the shared wrappers at the sizes the design uses
module msl_common_lint_top #(
    localparam int unsigned RingDepth  = 4096,
    localparam int unsigned RingAddrW  = $clog2(RingDepth),
    localparam int unsigned RingWordW  = 72,
    localparam int unsigned SmallDepth = 32,
    localparam int unsigned SmallWordW = 64
) (
    input  logic                  fe_clk_i,
    input  logic                  fe_rst_ni,
    input  logic                  core_clk_i,
    input  logic                  core_rst_ni,
    input  logic                  test_mode_i,
    input  logic                  gate_en_i,
    input  logic                  level_i,
    input  logic                  sleep_i,
    input  logic                  ce_i,
    input  logic                  we_i,
    input  logic [ RingAddrW-1:0] addr_i,
    input  logic [ RingWordW-1:0] wdata_i,
    input  logic                  fifo_valid_i,
    input  logic [ RingWordW-1:0] fifo_data_i,
    input  logic                  fifo_ready_i,
    output logic                  gated_clk_o,
    output logic                  level_o,
    output logic                  fe_rst_no,
    output logic [ RingWordW-1:0] rdata_o,
    output logic [SmallWordW-1:0] small_rdata_o,
    output logic                  fifo_ready_o,
    output logic                  fifo_wr_clearing_o,
    output logic [           5:0] fifo_wr_dropped_o,
    output logic                  fifo_valid_o,
    output logic [ RingWordW-1:0] fifo_data_o,
    output logic                  fifo_rd_clearing_o,
    output logic                  fifo_rd_clk_req_o
);

  msl_clock_gate u_gate (
      .clk_i      (core_clk_i),
      .en_i       (gate_en_i),
      .test_mode_i(test_mode_i),
      .clk_o      (gated_clk_o)
  );

  msl_sync_reset u_fe_reset (
      .clk_i      (fe_clk_i),
      .rst_ni     (fe_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (fe_rst_no)
  );

  msl_sync_bit u_level (
      .clk_i (core_clk_i),
      .rst_ni(core_rst_ni),
      .d_i   (level_i),
      .q_o   (level_o)
  );

  msl_ram_1p #(
      .DEPTH(RingDepth),
      .WIDTH(RingWordW),
      .MACRO("fakeram7_2048x39")
  ) u_ring (
      .clk_i  (core_clk_i),
      .rst_ni (core_rst_ni),
      .sleep_i(sleep_i),
      .ce_i   (ce_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

  msl_ram_1p #(
      .DEPTH(SmallDepth),
      .WIDTH(SmallWordW),
      .MACRO("flops")
  ) u_small (
      .clk_i  (core_clk_i),
      .rst_ni (core_rst_ni),
      .sleep_i(sleep_i),
      .ce_i   (ce_i),
      .we_i   (we_i),
      .addr_i (addr_i[$clog2(SmallDepth)-1:0]),
      .wdata_i(wdata_i[SmallWordW-1:0]),
      .rdata_o(small_rdata_o)
  );


  msl_async_fifo #(
      .WIDTH(RingWordW),
      .DEPTH(16)
  ) u_fifo (
      .wr_clk_i     (fe_clk_i),
      .wr_rst_ni    (fe_rst_ni),
      .wr_valid_i   (fifo_valid_i),
      .wr_data_i    (fifo_data_i),
      .wr_ready_o   (fifo_ready_o),
      .wr_clearing_o(fifo_wr_clearing_o),
      .wr_dropped_o (fifo_wr_dropped_o),
      .rd_clk_i     (core_clk_i),
      .rd_gated_clk_i(1'b0),
      .rd_rst_ni    (core_rst_ni),
      .rd_clk_req_o (fifo_rd_clk_req_o),
      .rd_valid_o   (fifo_valid_o),
      .rd_data_o    (fifo_data_o),
      .rd_ready_i   (fifo_ready_i),
      .rd_clearing_o(fifo_rd_clearing_o),
      .test_mode_i  (test_mode_i)
  );

endmodule
