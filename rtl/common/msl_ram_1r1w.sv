// Flop RAM with one registered read port and one write port
//
// A read and a write of the same address in one cycle return the old data. Sleep follows
// msl_ram_1p: contents kept, no access and zero read data while sleep_i is high, and no
// access for WAKE_CYCLES cycles after it falls.
`include "msl_assert.svh"

module msl_ram_1r1w #(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned WIDTH       = 32,
    // Same value as MemWakeCycles in msl_pkg
    parameter  int unsigned WAKE_CYCLES = 4,
    localparam int unsigned AddrW       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             sleep_i,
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
    if (we_i && !sleep_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (re_i && !sleep_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = sleep_i ? '0 : rdata_q;

  `MSL_ASSERT(WriteAddrInRange, we_i |-> 32'(waddr_i) < DEPTH, clk_i, rst_ni)
  `MSL_ASSERT(ReadAddrInRange, re_i |-> 32'(raddr_i) < DEPTH, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(ControlKnown, {sleep_i, we_i, re_i}, clk_i, rst_ni)
  `MSL_ASSERT(NoAccessAsleep, sleep_i |-> !we_i && !re_i, clk_i, rst_ni)
  `MSL_COVER(SameAddressReadWrite, re_i && we_i && (raddr_i == waddr_i), clk_i, rst_ni)
`ifndef SYNTHESIS
  // Wake counter, counting this RAM's own clock edges
  localparam int unsigned WakeW = $clog2(WAKE_CYCLES + 1);

  logic [WakeW-1:0] wake_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_count_q <= '0;
    end else if (sleep_i) begin
      wake_count_q <= WakeW'(WAKE_CYCLES);
    end else if (wake_count_q != '0) begin
      wake_count_q <= wake_count_q - 1'b1;
    end
  end

  `MSL_ASSERT(NoAccessWaking, we_i || re_i |-> wake_count_q == '0, clk_i, rst_ni)

  logic [WIDTH-1:0] old_word;

  assign old_word = mem_q[raddr_i];

  `MSL_ASSERT(SameAddressReadsOld, re_i && we_i && (raddr_i == waddr_i) |=> rdata_o == $past
                                   (old_word), clk_i, rst_ni)
`endif

endmodule
