// Sample ring: ring RAM, writer pointer, time base and read arbitration
//
// Words from the front-end FIFO are registered and written at the write pointer, which is
// always the word part of the sample index modulo the ring depth. When the FIFO leaves a
// clear we round the index and the pointer up to the next block before the first new
// word. The single RAM port goes to a write first, then to capture, then to the lane, and
// read data come back RingReadLatency cycles after the grant from an output register.
`include "msl_assert.svh"

module msl_sample_ring
  import msl_pkg::*;
#(
    parameter int unsigned DEPTH           = RingDepth,
    parameter int unsigned WORDS_PER_BLOCK = WordsPerBlock,
    parameter string       MACRO           = "fakeram7_2048x39",
    // Narrower than the sample index only for the formal proof, where it wraps early
    parameter int unsigned INDEX_W         = SampleIndexW
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             sleep_i,
    input  logic             awake_i,
    output logic             clk_req_o,
    input  logic             write_enable_i,
    input  ring_word_write_t word_i,
    input  logic             clearing_i,
    output sample_index_t    sample_index_o,
    output block_t           write_block_o,
    output block_t           stream_start_block_o,
    output logic             word_strobe_o,
    output ring_word_t       word_written_o,
    input  ring_read_req_t   cap_req_i,
    output ring_read_rsp_t   cap_rsp_o,
    input  ring_read_req_t   lane_req_i,
    output ring_read_rsp_t   lane_rsp_o
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned WordInBlockBits = $clog2(WORDS_PER_BLOCK);
  localparam int unsigned BlockOfRingW = AddrW - WordInBlockBits;
  localparam int unsigned WordShift = SampleInWordW;
  localparam int unsigned BlockShift = WordShift + WordInBlockBits;
  localparam int unsigned UpperW = INDEX_W - BlockShift;
  localparam int unsigned WordIndexW = INDEX_W - WordShift;

  typedef logic [INDEX_W-1:0] index_t;
  localparam int unsigned WordW = $bits(ring_word_t);

  // Parameter checks
  if ((DEPTH != (1 << AddrW)) || (AddrW > RingAddrW) || (INDEX_W > SampleIndexW) ||
      (INDEX_W < BlockShift + AddrW)) begin : gen_depth_check
    $error("msl_sample_ring needs a power-of-two DEPTH that fits ring_addr_t");
  end
  if ((WORDS_PER_BLOCK != (1 << WordInBlockBits)) || (WORDS_PER_BLOCK > DEPTH / 2))
  begin : gen_block_check
    $error("msl_sample_ring needs a power-of-two block of at most half the ring");
  end

  // Incoming word
  logic       word_valid_q;
  ring_word_t word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_q       <= '0;
    end else begin
      word_valid_q <= word_i.valid;
      if (word_i.valid) begin
        word_q <= word_i.word;
      end
    end
  end

  // Time base
  index_t             index_q;
  index_t             index_d;
  index_t             index_base;
  index_t             index_rounded;
  logic   [AddrW-1:0] pointer_q;
  logic   [AddrW-1:0] pointer_d;
  logic   [AddrW-1:0] pointer_base;
  logic   [AddrW-1:0] pointer_rounded;
  logic               round_pending_q;
  block_t             stream_start_q;
  logic               leave_clear;
  logic               mid_block;

  // The pointer and the index agree on the word within the block, so the pointer alone
  // tells whether rounding is needed.
  assign mid_block   = pointer_q[WordInBlockBits-1:0] != '0;
  assign leave_clear = round_pending_q && !clearing_i;

  always_comb begin
    index_rounded   = index_q;
    pointer_rounded = pointer_q;
    if (mid_block) begin
      index_rounded = {index_q[INDEX_W-1:BlockShift] + UpperW'(1), BlockShift'(0)};
      pointer_rounded = {
        pointer_q[AddrW-1:WordInBlockBits] + BlockOfRingW'(1), WordInBlockBits'(0)
      };
    end
  end

  assign index_base   = leave_clear ? index_rounded : index_q;
  assign pointer_base = leave_clear ? pointer_rounded : pointer_q;

  always_comb begin
    index_d   = index_base;
    pointer_d = pointer_base;
    if (word_valid_q) begin
      index_d   = {index_base[INDEX_W-1:WordShift] + WordIndexW'(1), WordShift'(0)};
      pointer_d = pointer_base + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q         <= '0;
      pointer_q       <= '0;
      round_pending_q <= 1'b0;
      stream_start_q  <= '0;
    end else begin
      index_q         <= index_d;
      pointer_q       <= pointer_d;
      round_pending_q <= clearing_i;
      if (leave_clear) begin
        stream_start_q <= BlockW'(index_base >> BlockShift);
      end
    end
  end

  // First block of the stream since the last clear. Older blocks hold words of another stream.
  assign stream_start_block_o = stream_start_q;

  assign sample_index_o       = sample_index_t'(index_q);
  assign write_block_o        = BlockW'(index_q >> BlockShift);
  assign word_strobe_o        = word_valid_q;
  assign word_written_o       = word_q;

  // Port arbitration
  logic             ram_write;
  logic             ram_access;
  logic [AddrW-1:0] ram_addr;
  logic [WordW-1:0] ram_rdata;

  // The port stays closed until the power controller reports the RAM settled after a wake. A word
  // with write_enable_i low still advances the pointer but leaves the port free.
  assign ram_write      = word_valid_q && write_enable_i && awake_i;
  assign cap_rsp_o.gnt  = cap_req_i.req && !ram_write && awake_i;
  assign lane_rsp_o.gnt = lane_req_i.req && !ram_write && !cap_req_i.req && awake_i;
  assign ram_access     = ram_write || cap_rsp_o.gnt || lane_rsp_o.gnt;

  always_comb begin
    if (ram_write) begin
      ram_addr = pointer_base;
    end else if (cap_req_i.req) begin
      ram_addr = cap_req_i.addr[AddrW-1:0];
    end else begin
      ram_addr = lane_req_i.addr[AddrW-1:0];
    end
  end

  msl_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WordW),
      .MACRO(MACRO)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .ce_i   (ram_access),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(word_q),
      .rdata_o(ram_rdata)
  );

  // Read return
  logic       cap_read_q;
  logic       lane_read_q;
  logic       cap_valid_q;
  logic       lane_valid_q;
  ring_word_t read_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_read_q   <= 1'b0;
      lane_read_q  <= 1'b0;
      cap_valid_q  <= 1'b0;
      lane_valid_q <= 1'b0;
      read_data_q  <= '0;
    end else begin
      cap_read_q   <= cap_rsp_o.gnt;
      lane_read_q  <= lane_rsp_o.gnt;
      cap_valid_q  <= cap_read_q;
      lane_valid_q <= lane_read_q;
      if (cap_read_q || lane_read_q) begin
        read_data_q <= ram_rdata;
      end
    end
  end

  assign cap_rsp_o.valid  = cap_valid_q;
  assign cap_rsp_o.data   = read_data_q;
  assign lane_rsp_o.valid = lane_valid_q;
  assign lane_rsp_o.data  = read_data_q;

  // Clock request
  // We run on a gated clock. It must be open whenever a word, a read request or a read return
  // is under way, the FIFO enters or leaves a clear, or the RAM is settling after a wake, so
  // that its wrapper counts the wake cycles in step with the power controller.
  logic sleep_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_seen_q <= 1'b0;
    end else begin
      sleep_seen_q <= sleep_i;
    end
  end

  assign clk_req_o = word_i.valid || word_valid_q || cap_req_i.req || lane_req_i.req || cap_read_q
      || lane_read_q || cap_valid_q || lane_valid_q || (clearing_i != round_pending_q)
      || (sleep_i != sleep_seen_q) || (!sleep_i && !awake_i);

  // Time base checks
  `MSL_ASSERT(PointerFollowsIndex, pointer_q == index_q[WordShift+:AddrW], clk_i, rst_ni)
  `MSL_ASSERT(IndexWordAligned, index_q[WordShift-1:0] == '0, clk_i, rst_ni)
  `MSL_ASSERT(NoWordWhileClearing, word_i.valid |-> !clearing_i, clk_i, rst_ni)
  `MSL_ASSERT(RoundedOnLeave, leave_clear |=> index_q[BlockShift-1:0] == '0, clk_i, rst_ni)
  `MSL_ASSERT(IndexSteps, index_q != $past(index_q) |-> $past(word_valid_q || leave_clear), clk_i,
              rst_ni)

  // Arbitration checks
  `MSL_ASSERT(WordOnlyWhenAwake, word_valid_q && write_enable_i |-> awake_i, clk_i, rst_ni)
  `MSL_ASSERT(NoReadGrantOnWrite, ram_write |-> !cap_rsp_o.gnt && !lane_rsp_o.gnt, clk_i, rst_ni)
  `MSL_ASSERT(CapGrantNeedsRequest, cap_rsp_o.gnt |-> cap_req_i.req, clk_i, rst_ni)
  `MSL_ASSERT(LaneGrantNeedsRequest, lane_rsp_o.gnt |-> lane_req_i.req, clk_i, rst_ni)
  `MSL_ASSERT(CapOutranksLane, cap_req_i.req |-> !lane_rsp_o.gnt, clk_i, rst_ni)
  `MSL_ASSERT(CapValidAfterGrant, cap_rsp_o.gnt |-> ##RingReadLatency cap_rsp_o.valid, clk_i,
              rst_ni)
  `MSL_ASSERT(LaneValidAfterGrant, lane_rsp_o.gnt |-> ##RingReadLatency lane_rsp_o.valid, clk_i,
              rst_ni)
  `MSL_ASSERT(CapValidFromGrant, cap_rsp_o.valid |-> $past(cap_rsp_o.gnt, RingReadLatency), clk_i,
              rst_ni)
  `MSL_ASSERT(LaneValidFromGrant, lane_rsp_o.valid |-> $past(lane_rsp_o.gnt, RingReadLatency),
              clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(GrantsKnown, {cap_rsp_o.gnt, lane_rsp_o.gnt, word_strobe_o}, clk_i, rst_ni)

  // Requester side. Capture withdraws a request that is waiting when its search is stopped, so
  // only the address is held there.
  `MSL_ASSERT_HANDSHAKE(LaneRequest, lane_req_i.req, lane_rsp_o.gnt, lane_req_i.addr, clk_i, rst_ni)
  `MSL_ASSERT(CapAddressHeld, cap_req_i.req && !cap_rsp_o.gnt |=> !cap_req_i.req || $stable
                              (cap_req_i.addr), clk_i, rst_ni)

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (pointer_q == index_q[WordShift+:AddrW]);
      assert (index_q[WordShift-1:0] == '0);
      assert (!(ram_write && (cap_rsp_o.gnt || lane_rsp_o.gnt)));
      assert (!cap_rsp_o.gnt || cap_req_i.req);
      assert (!lane_rsp_o.gnt || lane_req_i.req);
      assert (!(cap_rsp_o.gnt && lane_rsp_o.gnt));
    end
  end
`endif

endmodule
