// Per-phase maximum table, written by the drain and read once by the scan
`include "msl_assert.svh"

module msl_acq_max_table
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       sleep_i,
    input  logic                       we_i,
    input  logic       [HalfChipW-1:0] waddr_i,
    input  max_entry_t                 wdata_i,
    input  logic                       re_i,
    input  logic       [HalfChipW-1:0] raddr_i,
    output max_entry_t                 rdata_o
);

  localparam int unsigned Depth = 1 << HalfChipW;

  msl_ram_1p #(
      .DEPTH(Depth),
      .WIDTH(MaxEntryW),
      .MACRO("fakeram7_2048x39")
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

  `MSL_ASSERT(OneAccess, !(we_i && re_i), clk_i, rst_ni)

endmodule
