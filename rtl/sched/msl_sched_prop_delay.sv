// Fixed delay for values that only wait in the propagation pipeline
//
// data_o shows the data_i of Depth cycles earlier. The values sit in a ring of Depth slots
// behind a free-running pointer, so each one is written once and read once rather than moved
// every cycle. A valid bit travels in a shift register beside the ring, and the pipeline checks
// it against its own stage valid.
`include "msl_assert.svh"

module msl_sched_prop_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [Width-1:0] data_i,
    output logic             valid_o,
    output logic [Width-1:0] data_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  logic [ PtrW-1:0] ptr_q;
  logic [Depth-1:0] valid_q;
  logic [Width-1:0] slot_q  [Depth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q   <= '0;
      valid_q <= '0;
    end else begin
      ptr_q   <= (ptr_q == LastSlot) ? '0 : ptr_q + 1'b1;
      valid_q <= {valid_q[Depth-2:0], valid_i};
    end
  end

  // Slots of idle cycles keep stale data, which valid_o masks
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      slot_q[ptr_q] <= data_i;
    end
  end

  assign data_o  = slot_q[ptr_q];
  assign valid_o = valid_q[Depth-1];

  if (Depth < 2) begin : g_depth_check
    $error("msl_sched_prop_delay needs a depth of at least two");
  end

  `MSL_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)

endmodule
