// Reset from unknown state of the msl_top netlist: every control output must be known from the
// last cycle of reset on
`timescale 1ns / 1ps

module reset_top;
  reg fe_clk_i, core_clk_i;
  reg fe_rst_ni, core_rst_ni, test_mode_i;
  reg [3:0] fe_data_i;
  reg fe_valid_i, fe_blank_i;
  reg [15:0] s_axil_awaddr_i, s_axil_araddr_i;
  reg [2:0] s_axil_awprot_i, s_axil_arprot_i;
  reg [31:0] s_axil_wdata_i;
  reg [3:0] s_axil_wstrb_i;
  reg s_axil_awvalid_i, s_axil_wvalid_i, s_axil_bready_i, s_axil_arvalid_i, s_axil_rready_i;
  reg m_axi_awready_i, m_axi_wready_i, m_axi_bvalid_i;
  reg [1:0] m_axi_bid_i, m_axi_bresp_i;

  wire fe_enable_o, fe_rate_switch_o, irq_o;
  wire s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o, s_axil_arready_o, s_axil_rvalid_o;
  wire [1:0] s_axil_bresp_o, s_axil_rresp_o;
  wire [31:0] s_axil_rdata_o;
  wire [1:0] m_axi_awid_o, m_axi_awburst_o;
  wire [39:0] m_axi_awaddr_o;
  wire [7:0] m_axi_awlen_o;
  wire [2:0] m_axi_awsize_o, m_axi_awprot_o;
  wire [3:0] m_axi_awcache_o, m_axi_awqos_o;
  wire m_axi_awlock_o, m_axi_awvalid_o, m_axi_wlast_o, m_axi_wvalid_o, m_axi_bready_o;
  wire [63:0] m_axi_wdata_o;
  wire [7:0] m_axi_wstrb_o;

  msl_top u_dut (.*);

  // Checked outputs
  wire [11:0] control = {fe_enable_o, fe_rate_switch_o, irq_o, s_axil_awready_o, s_axil_wready_o,
                         s_axil_bvalid_o, s_axil_arready_o, s_axil_rvalid_o, m_axi_awvalid_o,
                         m_axi_wvalid_o, m_axi_wlast_o, m_axi_bready_o};
  localparam NAMES = "fe_enable_o fe_rate_switch_o irq_o s_axil_awready_o s_axil_wready_o s_axil_bvalid_o s_axil_arready_o s_axil_rvalid_o m_axi_awvalid_o m_axi_wvalid_o m_axi_wlast_o m_axi_bready_o";

  // 450 MHz core, 32 MHz sample clock
  always #1.111 core_clk_i = (core_clk_i === 1'b0);
  always #15.625 fe_clk_i = (fe_clk_i === 1'b0);

  integer cycle, errors;

  initial begin
    errors = 0;
    #1;
    {fe_rst_ni, core_rst_ni, test_mode_i, fe_data_i, fe_valid_i, fe_blank_i} = 0;
    {s_axil_awaddr_i, s_axil_araddr_i, s_axil_awprot_i, s_axil_arprot_i, s_axil_wdata_i} = 0;
    {s_axil_wstrb_i, s_axil_awvalid_i, s_axil_wvalid_i, s_axil_bready_i, s_axil_arvalid_i} = 0;
    {s_axil_rready_i, m_axi_awready_i, m_axi_wready_i, m_axi_bvalid_i, m_axi_bid_i} = 0;
    m_axi_bresp_i = 0;

    // Four sample clocks of reset, released on a falling core edge
    repeat (4) @(posedge fe_clk_i);
    @(negedge core_clk_i);
    for (cycle = -1; cycle < 256; cycle = cycle + 1) begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10) $display("RESET X at cycle %0d after release: %b", cycle, control);
      end
      if (cycle == -1) begin
        fe_rst_ni = 1;
        core_rst_ni = 1;
      end
      @(negedge core_clk_i);
    end

    $display("RESET checked: %0s", NAMES);
    if (errors == 0) $display("RESET PASS");
    else $display("RESET FAIL: %0d cycles with an unknown control output", errors);
    $finish;
  end
endmodule
