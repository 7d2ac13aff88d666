// Simulation models for the gate-level runs: the ASAP7 clock gate and the fakeram macros
//
// The ASAP7 Liberty gives the clock gate as a state table, which Yosys cannot turn into a
// model, and the fakeram macros have timing views only. The RAM models behave as the ORFS
// fakeram models do: every selected cycle loads rd_out with the word at addr_in, a write
// included (the old word), and rd_out goes unknown in a cycle without select. msl_ram_1p must
// therefore take the word in the cycle after its read.

module ICGx1_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(CLK or ENA or SE)
    if (!CLK) enable <= ENA | SE;

  assign GCLK = CLK & enable;
endmodule

module msl_fakeram_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  parameter DEPTH = 256;
  parameter WIDTH = 64;
  parameter ADDR_WIDTH = 8;
  input clk, ce_in, we_in;
  input [ADDR_WIDTH-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;
  reg [WIDTH-1:0] mem [0:DEPTH-1];

  always @(posedge clk)
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) mem[addr_in] <= wd_in;
      if (we_in === 1'b1 || we_in === 1'b0) rd_out <= mem[addr_in];
      else rd_out <= {WIDTH{1'bx}};
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
endmodule

module fakeram7_2048x39 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [10:0] addr_in;
  input [38:0] wd_in;
  output [38:0] rd_out;
  msl_fakeram_model #(2048, 39, 11) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_64x256 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [5:0] addr_in;
  input [255:0] wd_in;
  output [255:0] rd_out;
  msl_fakeram_model #(64, 256, 6) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram_256x128 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [7:0] addr_in;
  input [127:0] wd_in;
  output [127:0] rd_out;
  msl_fakeram_model #(256, 128, 8) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram_256x64 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [7:0] addr_in;
  input [63:0] wd_in;
  output [63:0] rd_out;
  msl_fakeram_model #(256, 64, 8) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram_32x46 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [4:0] addr_in;
  input [45:0] wd_in;
  output [45:0] rd_out;
  msl_fakeram_model #(32, 46, 5) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule
