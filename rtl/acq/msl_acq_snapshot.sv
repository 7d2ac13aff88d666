// Snapshot memory: written by the decimator during capture, read by the search stream
`include "msl_assert.svh"

module msl_acq_snapshot
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 sleep_i,
    input  logic                 we_i,
    input  logic [SnapAddrW-1:0] waddr_i,
    input  logic [SnapWordW-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [SnapAddrW-1:0] raddr_i,
    output logic [SnapWordW-1:0] rdata_o
);

  msl_ram_1p #(
      .DEPTH(SnapWords),
      .WIDTH(SnapWordW),
      .MACRO("fakeram_256x128")
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .ce_i   (we_i || re_i),
      .we_i   (we_i),
      .addr_i (we_i ? waddr_i : raddr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

  `MSL_ASSERT(CaptureAndSearchApart, !(we_i && re_i), clk_i, rst_ni)

endmodule
