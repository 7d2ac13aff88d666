// Ring read checker: every lane and capture read against the writer's position
//
// We mirror the ring RAM with the word index (and core-reset epoch) of the word last written at
// each address. A read names the word it wants by its full index, the lane's job block and word
// count or the capture's word counter. That word must be written and not yet overwritten, both
// by its distance from the writer and by the mirror, and the data that return RingReadLatency
// cycles later must be the word as written.
`include "msl_assert.svh"

/* verilator coverage_off */
module msl_ring_read_checker
  import msl_pkg::*;
#(
    localparam int unsigned WordIndexW = SampleIndexW - SampleInWordW
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           write_i,
    input ring_addr_t                     write_addr_i,
    input sample_index_t                  write_index_i,
    input ring_word_t                     write_word_i,
    input sample_index_t                  index_i,
    input logic                           lane_gnt_i,
    input ring_addr_t                     lane_addr_i,
    input block_t                         lane_block_i,
    input logic          [WordInBlockW:0] lane_count_i,
    input logic                           lane_valid_i,
    input ring_word_t                     lane_data_i,
    input logic                           cap_gnt_i,
    input ring_addr_t                     cap_addr_i,
    input logic          [WordIndexW-1:0] cap_word_i,
    input logic                           cap_valid_i,
    input ring_word_t                     cap_data_i
);

  // Word indices are compared modulo 2^ReadWordW, the span of the lane's 32-bit block
  localparam int unsigned ReadWordW = BlockW + WordInBlockW;

  typedef logic [ReadWordW-1:0] word_index_t;

  typedef struct packed {
    logic [31:0] epoch;
    word_index_t index;
  } tag_t;

  // Mirror
  logic        [31:0] epoch_q = '0;
  logic               rst_seen_q = 1'b0;
  tag_t               tag_q             [RingDepth];
  ring_word_t         data_q            [RingDepth];
  word_index_t        written;

  assign written = word_index_t'(index_i >> SampleInWordW);

  always_ff @(posedge clk_i) begin
    rst_seen_q <= rst_ni;
    if (rst_seen_q && !rst_ni) begin
      epoch_q <= epoch_q + 1'b1;
    end
    if (write_i) begin
      tag_q[write_addr_i] <= tag_t'{
          epoch: epoch_q,
          index: word_index_t'(write_index_i >> SampleInWordW)
      };
      data_q[write_addr_i] <= write_word_i;
    end
  end

  // Reads
  word_index_t lane_word;
  word_index_t cap_word;
  word_index_t lane_behind;
  word_index_t cap_behind;
  tag_t        lane_want;
  tag_t        cap_want;
  ring_word_t  lane_expect_q[RingReadLatency];
  ring_word_t  cap_expect_q [RingReadLatency];

  assign lane_word   = {lane_block_i, lane_count_i[WordInBlockW-1:0]};
  assign cap_word    = word_index_t'(cap_word_i);
  assign lane_behind = written - lane_word;
  assign cap_behind  = written - cap_word;
  assign lane_want   = tag_t'{epoch: epoch_q, index: lane_word};
  assign cap_want    = tag_t'{epoch: epoch_q, index: cap_word};

  always_ff @(posedge clk_i) begin
    lane_expect_q[0] <= data_q[lane_addr_i];
    cap_expect_q[0]  <= data_q[cap_addr_i];
    for (int stage = 1; stage < RingReadLatency; stage++) begin
      lane_expect_q[stage] <= lane_expect_q[stage-1];
      cap_expect_q[stage]  <= cap_expect_q[stage-1];
    end
  end

  // The mirror is compared in a flop at the grant and the flop is asserted one edge later.
  // An assertion that indexes the mirror makes Verilator copy all of it on every eval.
  logic lane_wrong_word_q;
  logic cap_wrong_word_q;

  always_ff @(posedge clk_i) begin
    lane_wrong_word_q <= lane_gnt_i && (tag_q[lane_addr_i] != lane_want);
    cap_wrong_word_q  <= cap_gnt_i && (tag_q[cap_addr_i] != cap_want);
  end

  `MSL_ASSERT(LaneReadsWritten, lane_gnt_i |-> (lane_behind != '0) && !lane_behind[ReadWordW-1],
              clk_i, rst_ni)
  `MSL_ASSERT(LaneReadsNotOverwritten, lane_gnt_i |-> lane_behind <= word_index_t'(RingDepth),
              clk_i, rst_ni)
  `MSL_ASSERT(LaneReadsItsWord, !lane_wrong_word_q, clk_i, rst_ni)
  `MSL_ASSERT(LaneDataAsWritten, lane_valid_i |-> lane_data_i == lane_expect_q[RingReadLatency-1],
              clk_i, rst_ni)

  `MSL_ASSERT(CapReadsWritten, cap_gnt_i |-> (cap_behind != '0) && !cap_behind[ReadWordW-1], clk_i,
              rst_ni)
  `MSL_ASSERT(CapReadsNotOverwritten, cap_gnt_i |-> cap_behind <= word_index_t'(RingDepth), clk_i,
              rst_ni)
  `MSL_ASSERT(CapReadsItsWord, !cap_wrong_word_q, clk_i, rst_ni)
  `MSL_ASSERT(CapDataAsWritten, cap_valid_i |-> cap_data_i == cap_expect_q[RingReadLatency-1],
              clk_i, rst_ni)

endmodule
/* verilator coverage_on */
