// Write queue of one field of the loop-engine channel RAM
`include "msl_assert.svh"

module msl_loop_chan_queue #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned ValueW = 8,
    parameter  int unsigned IndexW = 6,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [IndexW-1:0] push_index_i,
    input  logic [ValueW-1:0] push_value_i,
    input  logic              pop_i,
    output logic              head_valid_o,
    output logic [IndexW-1:0] head_index_o,
    output logic [ValueW-1:0] head_value_o,
    input  logic [IndexW-1:0] find_index_i,
    output logic              find_hit_o,
    output logic [ValueW-1:0] find_value_o
);

  logic [CountW-1:0]             count_q;
  logic [CountW-1:0]             count_kept;
  logic [ Depth-1:0][IndexW-1:0] index_q;
  logic [ Depth-1:0][ValueW-1:0] value_q;
  logic [ Depth-1:0][IndexW-1:0] index_kept;
  logic [ Depth-1:0][ValueW-1:0] value_kept;

  // Entry 0 is the oldest, and a pop moves every entry down by one
  assign count_kept = count_q - CountW'(pop_i);

  always_comb begin
    index_kept = index_q;
    value_kept = value_q;
    if (pop_i) begin
      for (int i = 0; i < Depth - 1; i++) begin
        index_kept[i] = index_q[i+1];
        value_kept[i] = value_q[i+1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_kept + CountW'(push_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (push_i && (count_kept == CountW'(i))) begin
        index_q[i] <= push_index_i;
        value_q[i] <= push_value_i;
      end else begin
        index_q[i] <= index_kept[i];
        value_q[i] <= value_kept[i];
      end
    end
  end

  assign head_valid_o = count_q != '0;
  assign head_index_o = index_q[0];
  assign head_value_o = value_q[0];

  // Newest entry of the channel
  always_comb begin
    find_hit_o   = 1'b0;
    find_value_o = '0;
    for (int i = 0; i < Depth; i++) begin
      if ((CountW'(i) < count_q) && (index_q[i] == find_index_i)) begin
        find_hit_o   = 1'b1;
        find_value_o = value_q[i];
      end
    end
  end

  `MSL_ASSERT(QueueNotFull, push_i |-> 32'(count_kept) < Depth, clk_i, rst_ni)
  `MSL_ASSERT(PopWhenFilled, pop_i |-> count_q != '0, clk_i, rst_ni)

endmodule
