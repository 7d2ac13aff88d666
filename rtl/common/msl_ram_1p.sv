// One-port RAM with sleep, mapped to flops or tiled ASAP7 macros
//
// Arrays of up to FlopLimitBits are always built from flops. Larger arrays name a macro,
// which is tiled in depth by an address decode and in width side by side. The read data
// appear the cycle after a read request and hold until the next read. While sleep_i is
// high the contents are kept, every access is illegal and rdata_o reads as zero, and no
// access may come for WAKE_CYCLES cycles after it falls. The ASAP7 fakeram macros have no
// sleep pin, so the sleep behaviour lives in this model and the macro simply sees no access.
// A macro drives its word only in the cycle after a read, and a write or an idle cycle
// changes its output, so the macro build holds the word in a register of its own.
`include "msl_assert.svh"

module msl_ram_1p #(
    parameter  int unsigned DEPTH       = 256,
    parameter  int unsigned WIDTH       = 64,
    parameter  string       MACRO       = "flops",
    // Same value as MemWakeCycles in msl_pkg, kept here so the wrapper needs no package
    parameter  int unsigned WAKE_CYCLES = 4,
    localparam int unsigned AddrW       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             sleep_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseFlops = (DEPTH * WIDTH <= FlopLimitBits);

  // Macro geometry
  function automatic int unsigned macro_depth(string name);
    case (name)
      "fakeram7_2048x39": return 2048;
      "fakeram7_64x256":  return 64;
      "fakeram_256x128":  return 256;
      "fakeram_256x64":   return 256;
      "fakeram_32x46":    return 32;
      default:            return 0;
    endcase
  endfunction

  function automatic int unsigned macro_width(string name);
    case (name)
      "fakeram7_2048x39": return 39;
      "fakeram7_64x256":  return 256;
      "fakeram_256x128":  return 128;
      "fakeram_256x64":   return 64;
      "fakeram_32x46":    return 46;
      default:            return 0;
    endcase
  endfunction

  localparam int unsigned MacroDepth = macro_depth(MACRO);
  localparam int unsigned MacroWidth = macro_width(MACRO);

  // Parameter checks
  if (!UseFlops && ((MacroDepth == 0) || (MacroWidth == 0))) begin : gen_macro_check
    $error("msl_ram_1p: arrays above 4096 bits must name a macro");
  end

  logic access;

  assign access = ce_i && !sleep_i;

  // Macros only in the ASAP7 build, the plain array stands in for them elsewhere
`ifdef MSL_ASAP7
  localparam bit UseMacro = !UseFlops;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
`ifdef MSL_ASAP7
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned TilesDeep = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned TilesWide = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (TilesDeep > 1) ? $clog2(TilesDeep) : 1;
    localparam int unsigned PaddedW = TilesWide * MacroWidth;

    logic [      RowW-1:0] row;
    logic [MacroAddrW-1:0] macro_addr;
    logic [      RowW-1:0] read_row_q;
    logic                  read_q;
    logic [   PaddedW-1:0] wdata_padded;
    logic [   PaddedW-1:0] row_rdata    [TilesDeep];
    logic [     WIDTH-1:0] macro_rdata;
    logic [     WIDTH-1:0] held_q;

    if (TilesDeep > 1) begin : gen_row_decode
      assign row = addr_i[AddrW-1:MacroAddrW];
    end else begin : gen_single_row
      assign row = '0;
    end

    // An array shallower than one macro leaves the upper macro address bits at zero
    assign macro_addr = MacroAddrW'(addr_i);

    always_comb begin
      wdata_padded            = '0;
      wdata_padded[WIDTH-1:0] = wdata_i;
    end

    // Read mux select follows the macro output by one cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (access && !we_i) begin
        read_row_q <= row;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= access && !we_i;
      end
    end

    for (genvar r = 0; r < TilesDeep; r++) begin : gen_row
      logic tile_ce;

      assign tile_ce = access && (row == RowW'(r));

      for (genvar c = 0; c < TilesWide; c++) begin : gen_col
        localparam int unsigned Lsb = c * MacroWidth;

        if (MACRO == "fakeram7_2048x39") begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[Lsb+:MacroWidth]),
              .rd_out (row_rdata[r][Lsb+:MacroWidth])
          );
        end else if (MACRO == "fakeram7_64x256") begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[Lsb+:MacroWidth]),
              .rd_out (row_rdata[r][Lsb+:MacroWidth])
          );
        end else if (MACRO == "fakeram_256x128") begin : gen_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[Lsb+:MacroWidth]),
              .rd_out (row_rdata[r][Lsb+:MacroWidth])
          );
        end else if (MACRO == "fakeram_32x46") begin : gen_32x46
          fakeram_32x46 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[Lsb+:MacroWidth]),
              .rd_out (row_rdata[r][Lsb+:MacroWidth])
          );
        end else begin : gen_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[Lsb+:MacroWidth]),
              .rd_out (row_rdata[r][Lsb+:MacroWidth])
          );
        end
      end
    end

    // Read word held
    assign macro_rdata = row_rdata[read_row_q][WIDTH-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= '0;
      end else if (read_q) begin
        held_q <= macro_rdata;
      end
    end

    assign rdata_o = sleep_i ? '0 : (read_q ? macro_rdata : held_q);
`endif
  end else begin : gen_flops
    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (access && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rdata_q <= '0;
      end else if (access && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = sleep_i ? '0 : rdata_q;
  end

  `MSL_ASSERT(NoAccessAsleep, sleep_i |-> !ce_i, clk_i, rst_ni)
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

  `MSL_ASSERT(NoAccessWaking, ce_i |-> wake_count_q == '0, clk_i, rst_ni)
`endif
  `MSL_ASSERT(AddrInRange, ce_i |-> 32'(addr_i) < DEPTH, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(ControlKnown, {sleep_i, ce_i, we_i}, clk_i, rst_ni)
  `MSL_ASSERT(ReadDataHeld, !(ce_i && !we_i) && !sleep_i && !$past(sleep_i) |=> $stable(rdata_o)
                            || sleep_i, clk_i, rst_ni)

endmodule
