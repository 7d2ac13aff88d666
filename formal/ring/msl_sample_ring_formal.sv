// Ring reader proof: a reader that follows the readiness rule reads each word intact
//
// The ring is built at 16 words in blocks of 4, so RingBlocks is 4 and the rule allows
// W - b <= 2. The sample index is cut to 12 bits, so it wraps after 16 laps and every
// comparison below is modular, as the scheduler's 32-bit block numbers are. Every word
// carries its own word index (8 bits), and one reader
// walks its blocks through the lane port the way the scheduler and lane do: readiness is
// checked at each block start, the block is then read word by word, and a clear stops
// the reader after the block in flight. The reader may start only at or after the first
// block written since the last clear, because the words skipped by the round-up are
// never written.
`include "msl_assert.svh"

module msl_sample_ring_formal
  import msl_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   word_valid_i,
    input logic   clearing_i,
    input logic   start_i,
    input block_t start_block_i
);

  localparam int unsigned Depth = 16;
  localparam int unsigned BlockWords = 4;
  localparam int unsigned Blocks = Depth / BlockWords;
  localparam int unsigned IndexW = 12;
  localparam int unsigned WordShift = SampleInWordW;
  localparam int unsigned BlockWordW = $clog2(BlockWords);
  localparam int unsigned WordIndexW = IndexW - WordShift;
  localparam int unsigned BlockIndexW = WordIndexW - BlockWordW;
  localparam int unsigned TagW = WordIndexW;
  // A start up to this many blocks ahead of the writer waits, anything further is behind
  localparam int unsigned MaxAhead = 8;

  typedef logic [WordIndexW-1:0] word_index_t;
  typedef logic [BlockIndexW-1:0] block_index_t;

  ring_word_t    word;
  sample_index_t sample_index;
  block_t        write_block;
  logic          word_strobe;
  ring_word_t    word_written;
  logic          cap_gnt;
  logic          cap_valid;
  ring_word_t    cap_data;
  logic          lane_req;
  ring_addr_t    lane_addr;
  logic          lane_gnt;
  logic          lane_valid;
  ring_word_t    lane_data;

  // Each word carries its own word index, the rest of it is free
  always_comb begin
    word           = '0;
    word[TagW-1:0] = sample_index[WordShift+:TagW];
  end

  msl_sample_ring #(
      .DEPTH          (Depth),
      .WORDS_PER_BLOCK(BlockWords),
      .MACRO          ("flops"),
      .INDEX_W        (IndexW)
  ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sleep_i       (1'b0),
      .write_enable_i(1'b1),
      .word_valid_i  (word_valid_i),
      .word_i        (word),
      .clearing_i    (clearing_i),
      .sample_index_o(sample_index),
      .write_block_o (write_block),
      .word_strobe_o (word_strobe),
      .word_written_o(word_written),
      .cap_req_i     (1'b0),
      .cap_addr_i    ('0),
      .cap_gnt_o     (cap_gnt),
      .cap_valid_o   (cap_valid),
      .cap_data_o    (cap_data),
      .lane_req_i    (lane_req),
      .lane_addr_i   (lane_addr),
      .lane_gnt_o    (lane_gnt),
      .lane_valid_o  (lane_valid),
      .lane_data_o   (lane_data)
  );

  // First block after a clear
  logic         after_clear_q;
  block_index_t restart_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_clear_q   <= 1'b0;
      restart_block_q <= '0;
    end else if (clearing_i) begin
      after_clear_q <= 1'b1;
    end else if (word_strobe && after_clear_q) begin
      after_clear_q   <= 1'b0;
      restart_block_q <= block_index_t'(write_block);
    end
  end

  // Reader
  logic                          active_q;
  logic                          stopping_q;
  block_index_t                  block_q;
  logic         [BlockWordW-1:0] offset_q;
  logic                          block_ready;
  logic                          overrun;
  block_index_t                  behind;
  block_index_t                  start_behind;
  block_index_t                  start_after_restart;
  word_index_t                   read_word;
  logic                          start;

  assign behind = block_index_t'(write_block) - block_q;
  assign block_ready = (behind != '0) && (behind <= block_index_t'(Blocks - 2));
  assign overrun = (behind > block_index_t'(Blocks - 2)) && (behind < block_index_t'(-MaxAhead));
  assign read_word = {block_q, offset_q};
  assign lane_req = active_q && ((offset_q != '0) || block_ready);
  assign lane_addr = ring_addr_t'(read_word);
  assign start = !active_q && start_i && !clearing_i && !after_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      stopping_q <= 1'b0;
      block_q    <= '0;
      offset_q   <= '0;
    end else if (start) begin
      active_q   <= 1'b1;
      stopping_q <= 1'b0;
      block_q    <= block_index_t'(start_block_i);
      offset_q   <= '0;
    end else if (active_q) begin
      if (clearing_i) begin
        stopping_q <= 1'b1;
      end
      if (offset_q == '0 && (stopping_q || clearing_i || overrun)) begin
        active_q <= 1'b0;
      end else if (lane_gnt) begin
        offset_q <= offset_q + 1'b1;
        if (offset_q == BlockWordW'(BlockWords - 1)) begin
          block_q <= block_q + 1'b1;
        end
      end
    end
  end

  // Expected tags in flight
  logic [TagW-1:0] tag_pipe_q[RingReadLatency];

  always_ff @(posedge clk_i) begin
    tag_pipe_q[0] <= read_word[TagW-1:0];
    for (int i = 1; i < RingReadLatency; i++) begin
      tag_pipe_q[i] <= tag_pipe_q[i-1];
    end
  end

  word_index_t written_words;

  assign start_behind        = block_index_t'(write_block) - block_index_t'(start_block_i);
  assign start_after_restart = block_index_t'(start_block_i) - restart_block_q;

  assign written_words       = sample_index[SampleIndexW-1:WordShift];

`ifdef FORMAL
  logic past_valid_q;

  initial past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  // Environment
  always_comb begin
    if (!past_valid_q) assume (!rst_ni);
    // The FIFO has no word in a clear or in the cycle after, and the ring needs a
    // cycle between words at the scaled rate. Capture is left out.
    if (word_valid_i) assume (!clearing_i);
    if (start) begin
      assume (start_behind <= block_index_t'(Blocks - 2) ||
              start_behind >= block_index_t'(-MaxAhead));
      assume (start_after_restart < block_index_t'(1 << (BlockIndexW - 1)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (past_valid_q && $past(clearing_i)) assume (!word_valid_i);
    if (past_valid_q && $past(word_valid_i)) assume (!word_valid_i);
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni) begin
      if (lane_gnt) begin
        assert (written_words - read_word != '0);
        assert (written_words - read_word <= word_index_t'(Depth));
      end
      if (lane_valid && $past(rst_ni, RingReadLatency)) begin
        assert (lane_data[TagW-1:0] == tag_pipe_q[RingReadLatency-1]);
      end
      if (active_q && $past(active_q) && $past(lane_gnt) && !$past(start)) begin
        assert (read_word == $past(read_word) + 1'b1);
      end
    end
  end
`else
  `MSL_ASSERT(ReadWritten, lane_gnt |-> written_words != read_word, clk_i, rst_ni)
  `MSL_ASSERT(ReadNotOverwritten, lane_gnt |-> written_words - read_word <= word_index_t'(Depth),
              clk_i, rst_ni)
  `MSL_ASSERT(ReadTag, lane_valid && $past(rst_ni, RingReadLatency)
                       |-> lane_data[TagW-1:0] == tag_pipe_q[RingReadLatency-1], clk_i, rst_ni)
  `MSL_ASSERT(ReadInOrder, active_q && $past(active_q) && $past(lane_gnt) && !$past(start)
                           |-> read_word == $past(read_word) + 1'b1, clk_i, rst_ni)
`endif

endmodule
