// Sample FIFO checker: clear epochs, word order, dropped words and the end of a one-side reset
// handshake
//
// We keep a tag beside every FIFO word, written at the FIFO's own write address, holding the
// clear generations of both sides at the push, a first-of-epoch flag and a push count. The read
// side checks the tag of every popped word. After its own clear the reader must take the first
// word of an epoch that began no earlier than that clear, and after that every word in turn.
`include "msl_assert.svh"

/* verilator coverage_off */
module msl_async_fifo_checker #(
    parameter  int unsigned WIDTH = 72,
    parameter  int unsigned DEPTH = 16,
    localparam int unsigned AddrW = $clog2(DEPTH),
    localparam int unsigned PtrW  = AddrW + 1
) (
    input logic             wr_clk_i,
    input logic             wr_rst_ni,
    input logic             wr_valid_i,
    input logic             wr_ready_i,
    input logic [WIDTH-1:0] wr_data_i,
    input logic [ PtrW-1:0] wr_ptr_i,
    input logic             wr_clearing_i,
    input logic [   PtrW:0] wr_dropped_i,
    input logic             rd_clk_i,
    input logic             rd_rst_ni,
    input logic             rd_valid_i,
    input logic             rd_ready_i,
    input logic [WIDTH-1:0] rd_data_i,
    input logic [ PtrW-1:0] rd_ptr_i,
    input logic             rd_clearing_i
);

  typedef logic [31:0] count_t;

  typedef struct packed {
    count_t wr_gen;
    count_t rd_gen;
    logic   first;
    count_t seq;
  } tag_t;

  // Modular order of two generation counts
  function automatic logic not_before(count_t gen, count_t floor);
    return $signed(gen - floor) >= 0;
  endfunction

  // Write side
  // A generation starts at every reset edge and every rise of the clearing level. The first
  // push after either side has started one is the first word of a new epoch.
  logic               wr_push;
  logic               wr_rst_seen_q = 1'b0;
  logic               wr_clearing_seen_q = 1'b0;
  logic               wr_gen_step;
  count_t             wr_gen_q = '0;
  count_t             wr_seq_q = '0;
  count_t             wr_open_seq_q = '0;
  count_t             last_wr_gen_q = '0;
  count_t             last_rd_gen_q = '0;
  count_t             rd_gen_q = '0;
  tag_t               wr_tag;
  tag_t               tag_q                     [DEPTH];
  logic   [WIDTH-1:0] data_q                    [DEPTH];

  assign wr_push     = wr_valid_i && wr_ready_i;
  assign wr_gen_step = (wr_rst_seen_q && !wr_rst_ni) || (wr_clearing_i && !wr_clearing_seen_q);

  always_comb begin
    wr_tag.wr_gen = wr_gen_q;
    wr_tag.rd_gen = rd_gen_q;
    wr_tag.first  = (wr_gen_q != last_wr_gen_q) || (rd_gen_q != last_rd_gen_q);
    wr_tag.seq    = wr_seq_q;
  end

  always_ff @(posedge wr_clk_i) begin
    wr_rst_seen_q      <= wr_rst_ni;
    wr_clearing_seen_q <= wr_clearing_i;
    if (wr_gen_step) begin
      wr_gen_q <= wr_gen_q + 1'b1;
    end
    if (wr_clearing_i) begin
      wr_open_seq_q <= wr_seq_q;
    end
    if (wr_push) begin
      tag_q[wr_ptr_i[AddrW-1:0]]  <= wr_tag;
      data_q[wr_ptr_i[AddrW-1:0]] <= wr_data_i;
      wr_seq_q                    <= wr_seq_q + 1'b1;
      last_wr_gen_q               <= wr_gen_q;
      last_rd_gen_q               <= rd_gen_q;
    end
  end

  // Read side
  logic   rd_take;
  logic   rd_rst_seen_q = 1'b0;
  logic   rd_clearing_seen_q = 1'b0;
  logic   rd_gen_step;
  logic   rd_fresh_q = 1'b1;
  count_t rd_floor_q = '0;
  tag_t   rd_tag;
  tag_t   rd_last_q = '0;

  assign rd_take     = rd_valid_i && rd_ready_i;
  assign rd_gen_step = (rd_rst_seen_q && !rd_rst_ni) || (rd_clearing_i && !rd_clearing_seen_q);
  assign rd_tag      = tag_q[rd_ptr_i[AddrW-1:0]];

  always_ff @(posedge rd_clk_i) begin
    rd_rst_seen_q      <= rd_rst_ni;
    rd_clearing_seen_q <= rd_clearing_i;
    if (rd_gen_step) begin
      rd_gen_q   <= rd_gen_q + 1'b1;
      rd_floor_q <= rd_gen_q + 1'b1;
    end
    if (rd_gen_step || !rd_rst_ni) begin
      rd_fresh_q <= 1'b1;
    end else if (rd_take) begin
      rd_fresh_q <= 1'b0;
      rd_last_q  <= rd_tag;
    end
  end

  // The pop checks are formed in flops and asserted one read edge later. An assertion that
  // indexes the tag array makes Verilator copy the whole array on every eval.
  logic fresh_not_first_q;
  logic fresh_too_old_q;
  logic out_of_order_q;
  logic epoch_changed_q;
  logic data_changed_q;

  always_ff @(posedge rd_clk_i) begin
    fresh_not_first_q <= rd_rst_ni && rd_take && rd_fresh_q && !rd_tag.first;
    fresh_too_old_q <= rd_rst_ni && rd_take && rd_fresh_q && !not_before(rd_tag.rd_gen, rd_floor_q);
    out_of_order_q    <= rd_rst_ni && rd_take && !rd_fresh_q
        && (rd_tag.first || (rd_tag.seq != rd_last_q.seq + 1'b1));
    epoch_changed_q   <= rd_rst_ni && rd_take && !rd_fresh_q
        && ((rd_tag.wr_gen != rd_last_q.wr_gen) || (rd_tag.rd_gen != rd_last_q.rd_gen));
    data_changed_q <= rd_rst_ni && rd_take && (rd_data_i != data_q[rd_ptr_i[AddrW-1:0]]);
  end

  `MSL_ASSERT(FreshReadStartsEpoch, !fresh_not_first_q, rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(FreshReadAfterClear, !fresh_too_old_q, rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(ReadInOrder, !out_of_order_q, rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(ReadSameEpoch, !epoch_changed_q, rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(ReadDataAsWritten, !data_changed_q, rd_clk_i, rd_rst_ni)

  // One-side reset of a running FIFO
  // We follow the handshake on the read clock, which in the top level is by far the faster
  // one, from the edge that first sees one side in reset while both sides were open and the
  // other side out of reset, to the first edge at which both sides are open again after each
  // has closed. A reset of either side in between drops it. The write side's closes are also
  // counted on its own clock, because a serve can close it for less than a read cycle.
  logic   wr_rst_rd_seen_q = 1'b0;
  logic   wr_clearing_rd_seen_q = 1'b1;
  logic   wr_reset_start;
  logic   rd_reset_start;
  logic   wr_single_start;
  logic   rd_single_start;
  logic   single_q = 1'b0;
  logic   single_wr_closed_q = 1'b0;
  logic   single_rd_closed_q = 1'b0;
  count_t single_wr_gen_q = '0;
  logic   single_wr_closed;
  logic   single_end;

  assign wr_reset_start = wr_rst_rd_seen_q && !wr_rst_ni;
  assign rd_reset_start = rd_rst_seen_q && !rd_rst_ni;
  assign wr_single_start = wr_reset_start && rd_rst_ni && !wr_clearing_rd_seen_q
      && !rd_clearing_seen_q;
  assign rd_single_start = rd_reset_start && wr_rst_ni && !wr_clearing_rd_seen_q
      && !rd_clearing_seen_q;
  assign single_wr_closed = single_wr_closed_q || (wr_gen_q != single_wr_gen_q);
  assign single_end = single_q && single_wr_closed && single_rd_closed_q && !wr_clearing_i
      && !rd_clearing_i;

  always_ff @(posedge rd_clk_i) begin
    wr_rst_rd_seen_q      <= wr_rst_ni;
    wr_clearing_rd_seen_q <= wr_clearing_i;
    if (wr_single_start || rd_single_start) begin
      single_q           <= 1'b1;
      single_wr_closed_q <= wr_clearing_i;
      single_rd_closed_q <= rd_clearing_i;
      single_wr_gen_q    <= wr_gen_q;
    end else if (wr_reset_start || rd_reset_start || single_end) begin
      single_q <= 1'b0;
    end else if (single_q) begin
      single_wr_closed_q <= single_wr_closed_q || wr_clearing_i;
      single_rd_closed_q <= single_rd_closed_q || rd_clearing_i;
    end
  end

  // Dropped words
  // The consumer registers every word it pops and keeps it only if the next read edge is out
  // of reset, as the ring does. When the write side closes, every word pushed in its epoch must
  // be kept or reported dropped. An epoch into which a write reset falls is not counted.
  localparam int unsigned ReadDownEdges = 3;

  count_t      gen_pushed_q = '0;
  logic        gen_whole_q = 1'b0;
  count_t      kept_of_gen                 [count_t];
  logic        rd_held_q = 1'b0;
  count_t      rd_held_gen_q = '0;
  int unsigned rd_down_edges_q = 0;
  logic        drop_wrong_q = 1'b0;
  logic        push_in_read_reset_q = 1'b0;
  count_t      kept_now;

  always @(posedge rd_clk_i) begin
    if (rd_held_q && rd_rst_ni) begin
      kept_of_gen[rd_held_gen_q] = (kept_of_gen.exists(rd_held_gen_q) ? kept_of_gen[rd_held_gen_q] :
                                    '0) + 1'b1;
    end
    rd_held_q     = rd_rst_ni && rd_take;
    rd_held_gen_q = rd_tag.wr_gen;
  end

  assign kept_now = kept_of_gen.exists(wr_gen_q) ? kept_of_gen[wr_gen_q] : '0;

  always_ff @(posedge wr_clk_i) begin
    drop_wrong_q         <= 1'b0;
    push_in_read_reset_q <= wr_rst_ni && wr_push && (rd_down_edges_q >= ReadDownEdges);
    rd_down_edges_q      <= rd_rst_ni ? 0 : rd_down_edges_q + 1;
    if (wr_gen_step) begin
      drop_wrong_q <= wr_rst_ni && gen_whole_q
          && (gen_pushed_q != kept_now + count_t'(wr_dropped_i));
      gen_pushed_q <= '0;
      gen_whole_q <= 1'b1;
    end else begin
      if (!wr_rst_ni && (gen_pushed_q != '0)) gen_whole_q <= 1'b0;
      if (wr_push) gen_pushed_q <= gen_pushed_q + 1'b1;
      if (wr_dropped_i != '0) drop_wrong_q <= 1'b1;
    end
  end

  `MSL_ASSERT(DropsMatchWords, !drop_wrong_q, wr_clk_i, wr_rst_ni)
  `MSL_ASSERT(NoPushIntoReadReset, !push_in_read_reset_q, wr_clk_i, wr_rst_ni)

  `MSL_ASSERT(HandshakeEndsUnread, single_end |-> rd_fresh_q, rd_clk_i, rd_rst_ni)
  `MSL_ASSERT(HandshakeEndsAtNewWord, single_end && rd_valid_i |-> wr_seq_q != wr_open_seq_q,
              rd_clk_i, rd_rst_ni)

endmodule
/* verilator coverage_on */
