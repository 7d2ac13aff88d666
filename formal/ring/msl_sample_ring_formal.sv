// Ring reader proof at 16 words in blocks of 4, with a 12-bit index and modular compares
`include "msl_assert.svh"

module msl_sample_ring_formal
  import msl_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   word_valid_i,
    input logic   clearing_i,
    input logic   start_i,
    input block_t start_block_i,
    input logic   pause_i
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

  ring_word_t     word;
  sample_index_t  sample_index;
  block_t         write_block;
  logic           word_strobe;
  ring_word_t     word_written;
  logic           cap_gnt;
  logic           cap_valid;
  ring_word_t     cap_data;
  logic           lane_req;
  ring_addr_t     lane_addr;
  logic           lane_gnt;
  logic           lane_valid;
  ring_word_t     lane_data;

  ring_read_req_t cap_port_req;
  ring_read_rsp_t cap_port_rsp;
  ring_read_req_t lane_port_req;
  ring_read_rsp_t lane_port_rsp;

  assign cap_port_req  = '0;
  assign lane_port_req = '{req: lane_req, addr: lane_addr};
  assign cap_gnt       = cap_port_rsp.gnt;
  assign cap_valid     = cap_port_rsp.valid;
  assign cap_data      = cap_port_rsp.data;
  assign lane_gnt      = lane_port_rsp.gnt;
  assign lane_valid    = lane_port_rsp.valid;
  assign lane_data     = lane_port_rsp.data;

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
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sleep_i             (1'b0),
      .awake_i             (1'b1),
      .clk_req_o           (),
      .write_enable_i      (1'b1),
      .word_i              ('{valid: word_valid_i, word: word}),
      .clearing_i          (clearing_i),
      .sample_index_o      (sample_index),
      .write_block_o       (write_block),
      .stream_start_block_o(),
      .word_strobe_o       (word_strobe),
      .word_written_o      (word_written),
      .cap_req_i           (cap_port_req),
      .cap_rsp_o           (cap_port_rsp),
      .lane_req_i          (lane_port_req),
      .lane_rsp_o          (lane_port_rsp)
  );

  // Words written since the last round-up, saturating
  localparam int unsigned SinceW = 5;

  logic        [SinceW-1:0] since_restart_q;
  word_index_t              written_words;

  assign written_words = word_index_t'(sample_index >> WordShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_restart_q <= '0;
    end else if (u_ring.leave_clear) begin
      since_restart_q <= '0;
    end else if (word_strobe && (since_restart_q != '1)) begin
      since_restart_q <= since_restart_q + 1'b1;
    end
  end

  // Reader
  logic                          active_q;
  block_index_t                  block_q;
  logic         [BlockWordW-1:0] offset_q;
  logic                          block_ready;
  logic                          overrun;
  block_index_t                  behind;
  word_index_t                   read_word;
  word_index_t                   read_distance;
  word_index_t                   start_distance;
  logic                          start;

  assign behind         = block_index_t'(write_block) - block_q;
  assign block_ready    = (behind != '0) && (behind <= block_index_t'(Blocks - 2));
  assign overrun        = (behind != '0) && !block_ready && (behind < block_index_t'(-MaxAhead));
  assign read_word      = {block_q, offset_q};
  assign read_distance  = written_words - read_word;
  assign start_distance = written_words - {block_index_t'(start_block_i), BlockWordW'(0)};
  // Between blocks the reader may wait for any time, as a channel waits for the lane
  assign lane_req       = active_q && ((offset_q != '0) || (block_ready && !pause_i));
  assign lane_addr      = ring_addr_t'(read_word);
  assign start          = !active_q && start_i && !clearing_i && !u_ring.round_pending_q;

  // A clear stops the reader at once, as the stream break stops every channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      block_q  <= '0;
      offset_q <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      block_q  <= block_index_t'(start_block_i);
      offset_q <= '0;
    end else if (active_q) begin
      if (clearing_i || (offset_q == '0 && overrun)) begin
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

`ifdef FORMAL
  logic past_valid_q;

  initial past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  // Environment
  // The FIFO has no word in a clear or in the cycle after, and at the scaled rate the
  // ring gets a free cycle after every word. Capture is left out. A start is at or after
  // the first word written since the last clear and not yet overrun, or a few blocks ahead.
  always_comb begin
    if (!past_valid_q) assume (!rst_ni);
    if (word_valid_i) assume (!clearing_i);
    if (start) begin
      assume ((start_distance <= word_index_t'(since_restart_q) &&
               start_distance <= word_index_t'((Blocks - 1) * BlockWords)) ||
              start_distance >= word_index_t'(-(MaxAhead * BlockWords)));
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
        assert (read_distance != '0);
        assert (read_distance <= word_index_t'(Depth));
        assert (u_ring.u_ram.gen_flops.mem_q[lane_addr[3:0]][TagW-1:0] == read_word);
      end
      if (lane_valid && $past(rst_ni, RingReadLatency)) begin
        assert (lane_data[TagW-1:0] == tag_pipe_q[RingReadLatency-1]);
      end
    end
  end

  // Reachability: reads of a full block, also after a round-up that moved the index
  logic rounded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rounded_q <= 1'b0;
    end else if (u_ring.leave_clear && u_ring.mid_block) begin
      rounded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni) begin
      cover (lane_valid && offset_q == BlockWordW'(BlockWords - 1));
      cover (lane_valid && rounded_q && active_q);
    end
  end

  // Invariants for the induction
  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni) begin
      // The registered word carries the index it will be written at
      if (u_ring.word_valid_q) begin
        assert (u_ring.word_q[TagW-1:0] == written_words);
      end
      // Every word written since the round-up and not yet overwritten is in place
      for (int a = 0; a < Depth; a++) begin
        if (word_index_t'(((written_words - a - 1) % Depth) + 1) <=
            word_index_t'(since_restart_q)) begin
          assert (u_ring.u_ram.gen_flops.mem_q[a][TagW-1:0] ==
                  written_words - word_index_t'(((written_words - a - 1) % Depth) + 1));
        end
      end
      // An active reader is within the ring behind the writer, or a few blocks ahead
      if (active_q) begin
        assert ((read_distance <= word_index_t'(since_restart_q) &&
                 read_distance < word_index_t'(Depth)) ||
                read_distance >= word_index_t'(-(MaxAhead * BlockWords)));
      end
      if (active_q && offset_q != '0) begin
        assert (read_distance != '0 && read_distance <= word_index_t'(Depth));
      end
      if ($past(lane_gnt) && $past(rst_ni)) begin
        assert (u_ring.u_ram.gen_flops.rdata_q[TagW-1:0] == tag_pipe_q[0]);
      end
    end
  end
`else
  `MSL_ASSERT(ReadWritten, lane_gnt |-> read_distance != '0, clk_i, rst_ni)
  `MSL_ASSERT(ReadNotOverwritten, lane_gnt |-> read_distance <= word_index_t'(Depth), clk_i, rst_ni)
  `MSL_ASSERT(ReadTag, lane_valid && $past(rst_ni, RingReadLatency)
                       |-> lane_data[TagW-1:0] == tag_pipe_q[RingReadLatency-1], clk_i, rst_ni)
`endif

endmodule
