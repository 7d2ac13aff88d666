// Delay ring: a word written with a record comes back a fixed number of cycles later
//
// The loop pipeline never stalls, so a word written in cycle t is read in cycle t + DELAY and
// appears on data_o in the cycle after. Slots follow a free-running cycle count, even slots in
// one single-port bank and odd slots in the other. DELAY is odd, so the write and the read of a
// cycle always fall in different banks and neither ever waits.
`include "msl_assert.svh"

module msl_loop_delay #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DELAY = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             sleep_i,
    input  logic             write_i,
    input  logic [WIDTH-1:0] data_i,
    input  logic             read_i,
    output logic [WIDTH-1:0] data_o
);

  localparam int unsigned SlotW = 6;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned RowW = SlotW - 1;
  localparam int unsigned BankDepth = 2 ** RowW;

  // Parameter checks
  if ((DELAY % 2 == 0) || (DELAY >= 2 ** SlotW)) begin : gen_delay_check
    $error("msl_loop_delay: DELAY must be odd and below 64");
  end

  // Slot count
  logic [SlotW-1:0] slot_q;
  logic [SlotW-1:0] read_slot;
  logic             read_bank_q;

  assign read_slot = slot_q - SlotW'(DELAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q      <= '0;
      read_bank_q <= 1'b0;
    end else begin
      slot_q <= slot_q + 1'b1;
      if (read_i) begin
        read_bank_q <= read_slot[0];
      end
    end
  end

  // Banks
  logic [NumBanks-1:0][WIDTH-1:0] bank_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic write_here;
    logic read_here;

    assign write_here = write_i && (slot_q[0] == b[0]);
    assign read_here  = read_i && (read_slot[0] == b[0]);

    msl_ram_1p #(
        .DEPTH(BankDepth),
        .WIDTH(WIDTH),
        .MACRO("fakeram_32x46")
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .sleep_i(sleep_i),
        .ce_i   (write_here || read_here),
        .we_i   (write_here),
        .addr_i (write_here ? slot_q[SlotW-1:1] : read_slot[SlotW-1:1]),
        .wdata_i(data_i),
        .rdata_o(bank_rdata[b])
    );
  end

  assign data_o = bank_rdata[read_bank_q];

`ifndef SYNTHESIS
  // Every read is the word written DELAY cycles before
  logic [DELAY-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      written_q <= {written_q[DELAY-2:0], write_i};
    end
  end

  `MSL_ASSERT(ReadMatchesWrite, read_i == written_q[DELAY-1], clk_i, rst_ni)
`endif

endmodule
