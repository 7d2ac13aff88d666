// Fixed delay for values that only wait in the propagation pipeline
//
// data_o shows the data_i of Depth cycles earlier. The values sit in a ring of Depth - 1 slots of
// flop RAM behind one free-running pointer that serves as both addresses: a slot is read in the
// cycle it is written again, and the RAM returns the old word. Each value is written once and
// read once instead of moving every cycle. Valid travels beside the ring in a shift register.
`include "msl_assert.svh"

module msl_sched_prop_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             sleep_i,
    input  logic             valid_i,
    input  logic [Width-1:0] data_i,
    output logic             valid_o,
    output logic [Width-1:0] data_o
);

  localparam int unsigned Slots = (Depth > 2) ? Depth - 1 : 2;
  localparam int unsigned AddrW = $clog2(Slots);
  localparam int unsigned RamLimitBits = 4096;
  localparam int unsigned Banks = (Slots * Width + RamLimitBits - 1) / RamLimitBits;
  localparam int unsigned BankW = (Width + Banks - 1) / Banks;
  localparam logic [AddrW-1:0] LastSlot = AddrW'(Slots - 1);

  logic [Depth:0] valid_q;

  assign valid_q[0] = valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[Depth:1] <= '0;
    end else begin
      valid_q[Depth:1] <= valid_q[Depth-1:0];
    end
  end

  if (Depth >= 3) begin : g_ring
    logic [AddrW-1:0] ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ptr_q <= '0;
      end else begin
        ptr_q <= (ptr_q == LastSlot) ? '0 : ptr_q + 1'b1;
      end
    end

    // Banks of at most RamLimitBits, the last one narrower when Width does not divide
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      localparam int unsigned Low = b * BankW;
      localparam int unsigned BitsHere = (Low + BankW > Width) ? Width - Low : BankW;

      msl_ram_1r1w #(
          .DEPTH(Slots),
          .WIDTH(BitsHere)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .sleep_i(sleep_i),
          .we_i   (valid_i),
          .waddr_i(ptr_q),
          .wdata_i(data_i[Low+:BitsHere]),
          .re_i   (valid_q[Depth-1]),
          .raddr_i(ptr_q),
          .rdata_o(data_o[Low+:BitsHere])
      );
    end
  end else begin : g_shift
    // Too short for a ring, so the values move with their valid
    logic unused_sleep;

    assign unused_sleep = sleep_i;

    logic [Width-1:0] stage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        stage_q[0] <= data_i;
      end
      for (int k = 1; k < Depth; k++) begin
        if (valid_q[k]) begin
          stage_q[k] <= stage_q[k-1];
        end
      end
    end

    assign data_o = stage_q[Depth-1];
  end

  assign valid_o = valid_q[Depth];

  if (Depth < 1) begin : g_depth_check
    $error("msl_sched_prop_delay needs a depth of at least one");
  end

  `MSL_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)

endmodule
