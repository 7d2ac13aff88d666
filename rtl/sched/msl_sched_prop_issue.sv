// Context reads for msl_sched_prop and rescale requests to the loop engine
//
// We register the lowest channel that waits for propagation or a rescale and read its context
// in the next cycle in which the scheduler leaves the RAM port free and msl_sched_prop is ready.
// The context goes to msl_sched_prop one cycle after the read, and a rescale also loads the
// channel's request for the loop engine.
`include "msl_assert.svh"

module msl_sched_prop_issue
  import msl_pkg::*;
#(
    // The formal proof narrows the channel count, so the package constant is shadowed here
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumChannels = msl_pkg::NumChannels
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic         [NumChannels-1:0] cand_i,
    input  logic         [NumChannels-1:0] sleeping_i,
    input  gen_t                           gen_i          [NumChannels],
    input  block_t                         next_block_i   [NumChannels],
    input  block_t                         wake_block_i,
    input  block_t                         switch_block_i,
    input  logic                           port_free_i,
    output logic                           read_o,
    output chan_t                          read_chan_o,
    input  context_t                       rdata_i,
    output logic                           req_valid_o,
    input  logic                           req_ready_i,
    output prop_req_t                      req_o,
    output logic                           rescale_valid_o,
    input  logic                           rescale_ready_i,
    output rescale_req_t                   rescale_o,
    output logic                           rescale_take_o,
    input  chan_t                          pick_chan_i,
    output logic                           pick_late_o
);

  logic                           sel_valid_q;
  chan_t                          sel_chan_q;
  logic                           sel_sleeping;
  logic                           read;
  logic                           rd_valid_q;
  prop_mode_e                     rd_mode_q;
  chan_t                          rd_chan_q;
  gen_t                           rd_gen_q;
  logic         [PropBlocksW-1:0] rd_blocks_q;
  logic                           rd_dead_q;
  logic                           rescale_valid_q;
  rescale_req_t                   rescale_q;
  logic                           rescale_take;
  logic                           took_q;
  chan_t                          took_chan_q;

  // Lowest candidate, leaving out the one read in this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_chan_q  <= '0;
    end else begin
      logic [NumChannels-1:0] pool;
      pool = cand_i;
      if (read) begin
        pool[sel_chan_q] = 1'b0;
      end
      sel_valid_q <= 1'b0;
      sel_chan_q  <= '0;
      for (int chan = NumChannels - 1; chan >= 0; chan--) begin
        if (pool[chan]) begin
          sel_valid_q <= 1'b1;
          sel_chan_q  <= chan_t'(chan);
        end
      end
    end
  end

  // The context comes straight from the RAM and cannot wait, so we read only while the unit is
  // ready and no request is on its way to it. Its ready falls only when it takes a request.
  // A rescale also loads the loop-engine request, so it waits until that register is free.
  assign sel_sleeping = sleeping_i[sel_chan_q];
  assign read = sel_valid_q && cand_i[sel_chan_q] && port_free_i && req_ready_i && !rd_valid_q
      && (sel_sleeping || !rescale_valid_q || rescale_ready_i);

  // Request fields, sent with the context one cycle after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      rd_mode_q   <= PropWake;
      rd_chan_q   <= '0;
      rd_gen_q    <= '0;
      rd_blocks_q <= '0;
      rd_dead_q   <= 1'b0;
    end else begin
      rd_valid_q <= read;
      if (read) begin
        rd_chan_q <= sel_chan_q;
        rd_gen_q  <= gen_i[sel_chan_q];
        if (sel_sleeping) begin
          rd_mode_q   <= PropWake;
          rd_blocks_q <= PropBlocksW'(wake_block_i - next_block_i[sel_chan_q]);
          rd_dead_q   <= 1'b0;
        end else begin
          rd_mode_q   <= PropRescale;
          rd_blocks_q <= '0;
          rd_dead_q   <= (next_block_i[sel_chan_q] == switch_block_i);
        end
      end
    end
  end

  always_comb begin
    req_valid_o        = rd_valid_q;
    req_o.mode         = rd_mode_q;
    req_o.chan         = rd_chan_q;
    req_o.gen          = rd_gen_q;
    req_o.ctx          = rdata_i;
    req_o.blocks       = rd_blocks_q;
    req_o.dead_advance = rd_dead_q;
  end

  assign read_o       = read;
  assign read_chan_o  = sel_chan_q;

  // Loop-engine rescale request
  assign rescale_take = rescale_valid_q && rescale_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescale_valid_q <= 1'b0;
      rescale_q       <= '0;
    end else if (read && !sel_sleeping) begin
      rescale_valid_q <= 1'b1;
      rescale_q.chan  <= sel_chan_q;
      rescale_q.gen   <= gen_i[sel_chan_q];
    end else if (rescale_take) begin
      rescale_valid_q <= 1'b0;
    end
  end

  assign rescale_valid_o = rescale_valid_q;
  assign rescale_o       = rescale_q;
  assign rescale_take_o  = rescale_take;

  // Last handshake, so the scheduler commits no block of the channel in the next two cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      took_q      <= 1'b0;
      took_chan_q <= '0;
    end else begin
      took_q      <= rescale_take;
      took_chan_q <= rescale_q.chan;
    end
  end

  assign pick_late_o = (rescale_take && (rescale_q.chan == pick_chan_i))
      || (took_q && (took_chan_q == pick_chan_i));

  `MSL_ASSERT_HANDSHAKE(RescaleHandshake, rescale_valid_o, rescale_ready_i, rescale_o, clk_i,
                        rst_ni)
  `MSL_ASSERT(RequestTaken, req_valid_o |-> req_ready_i, clk_i, rst_ni)
  `MSL_ASSERT(ReadOnlyCandidate, read |-> cand_i[sel_chan_q], clk_i, rst_ni)

endmodule
