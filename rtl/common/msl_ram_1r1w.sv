// Flop RAM with one registered read port and one write port; a read and a write of the same address in one cycle return the old data
`include "msl_assert.svh"

module msl_ram_1r1w #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned FlopLimitBits = 4096;

  // Parameter checks
  if (DEPTH * WIDTH > FlopLimitBits) begin : gen_size_check
    $error("msl_ram_1r1w is for flop arrays of at most 4096 bits");
  end

  logic [WIDTH-1:0] mem_q   [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  `MSL_ASSERT(WriteAddrInRange, we_i |-> 32'(waddr_i) < DEPTH, clk_i, rst_ni)
  `MSL_ASSERT(ReadAddrInRange, re_i |-> 32'(raddr_i) < DEPTH, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(ControlKnown, {we_i, re_i}, clk_i, rst_ni)
  `MSL_COVER(SameAddressReadWrite, re_i && we_i && (raddr_i == waddr_i), clk_i, rst_ni)
`ifndef SYNTHESIS
  logic [WIDTH-1:0] old_word;

  assign old_word = mem_q[raddr_i];

  `MSL_ASSERT(SameAddressReadsOld, re_i && we_i && (raddr_i == waddr_i) |=> rdata_o == $past
                                   (old_word), clk_i, rst_ni)
`endif

endmodule
