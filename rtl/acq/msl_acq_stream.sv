// Search sequencer: the snapshot streamed once per code-phase group and bin
//
// Groups run outermost, then bins, then dwells and milliseconds, one snapshot sample a cycle
// with no gap between bins. A snapshot word is read at every 32nd sample and the RAM output
// holds it while its samples are picked. The rotator increment of each bin rides along with
// its samples, starting from the lowest bin's and stepping by one bin.
`include "msl_assert.svh"

module msl_acq_stream
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // rotator base, formed while capture runs
    input  logic                         prepare_i,
    input  logic        [          31:0] step_inc_i,
    output logic                         prepared_o,
    // search
    input  logic                         start_i,
    input  logic                         stop_i,
    input  logic        [BinsFieldW-1:0] bin_count_i,
    input  logic        [  MsFieldW-1:0] coherent_i,
    input  logic        [  MsFieldW-1:0] dwells_i,
    output logic                         busy_o,
    output logic                         rd_req_o,
    output logic        [ SnapAddrW-1:0] rd_addr_o,
    input  logic        [ SnapWordW-1:0] rd_data_i,
    output logic                         valid_o,
    output logic        [     SlotW-1:0] sample_o,
    output stream_tag_t                  tag_o,
    output logic        [      NcoW-1:0] rot_inc_o
);

  localparam int unsigned SampleInMsW = HalfChipW;

  // Lowest bin's increment, -floor(NB / 2) steps
  logic [      NcoW-1:0] step_q;
  logic [      NcoW-1:0] base_q;
  logic [BinsFieldW-1:0] base_count_q;
  logic                  preparing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      base_q       <= '0;
      base_count_q <= '0;
      preparing_q  <= 1'b0;
    end else if (prepare_i) begin
      step_q       <= step_inc_i;
      base_q       <= '0;
      base_count_q <= bin_count_i >> 1;
      preparing_q  <= 1'b1;
    end else if (preparing_q) begin
      if (base_count_q == '0) begin
        preparing_q <= 1'b0;
      end else begin
        base_q       <= base_q - step_q;
        base_count_q <= base_count_q - 1'b1;
      end
    end
  end

  assign prepared_o = !preparing_q;

  // Sequencer
  logic                   running_q;
  logic [SampleInMsW-1:0] sample_q;
  logic [   MsFieldW-1:0] ms_q;
  logic [   MsFieldW-1:0] dwell_q;
  bin_t                   bin_q;
  logic [     GroupW-1:0] group_q;
  logic [ SnapIndexW-1:0] index_q;
  logic [       NcoW-1:0] rot_q;
  bin_t                   last_bin_q;
  logic [   MsFieldW-1:0] last_ms_q;
  logic [   MsFieldW-1:0] last_dwell_q;

  logic                   ms_end;
  logic                   dwell_end;
  logic                   unit_end;
  logic                   bin_end;
  logic                   search_end;

  assign ms_end     = sample_q == SampleInMsW'(SamplesPerMs - 1);
  assign dwell_end  = ms_end && (ms_q == last_ms_q);
  assign unit_end   = dwell_end && (dwell_q == last_dwell_q);
  assign bin_end    = bin_q == last_bin_q;
  assign search_end = unit_end && bin_end && (group_q == GroupW'(NumGroups - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      sample_q     <= '0;
      ms_q         <= '0;
      dwell_q      <= '0;
      bin_q        <= '0;
      group_q      <= '0;
      index_q      <= '0;
      rot_q        <= '0;
      last_bin_q   <= '0;
      last_ms_q    <= '0;
      last_dwell_q <= '0;
    end else if (stop_i) begin
      running_q <= 1'b0;
    end else if (start_i) begin
      running_q    <= 1'b1;
      sample_q     <= '0;
      ms_q         <= '0;
      dwell_q      <= '0;
      bin_q        <= '0;
      group_q      <= '0;
      index_q      <= '0;
      rot_q        <= base_q;
      last_bin_q   <= BinW'(bin_count_i - 1'b1);
      last_ms_q    <= coherent_i - 1'b1;
      last_dwell_q <= dwells_i - 1'b1;
    end else if (running_q) begin
      sample_q <= ms_end ? '0 : sample_q + 1'b1;
      index_q  <= index_q + 1'b1;
      if (ms_end) begin
        ms_q <= (ms_q == last_ms_q) ? '0 : ms_q + 1'b1;
      end
      if (dwell_end) begin
        dwell_q <= (dwell_q == last_dwell_q) ? '0 : dwell_q + 1'b1;
      end
      if (unit_end) begin
        index_q <= '0;
        if (bin_end) begin
          bin_q   <= '0;
          group_q <= group_q + 1'b1;
          rot_q   <= base_q;
        end else begin
          bin_q <= bin_q + 1'b1;
          rot_q <= rot_q + step_q;
        end
      end
      if (search_end) begin
        running_q <= 1'b0;
      end
    end
  end

  assign busy_o    = running_q;

  // Snapshot read
  assign rd_req_o  = running_q && !stop_i && (index_q[CodeInWordW-1:0] == '0);
  assign rd_addr_o = SnapAddrW'(index_q >> CodeInWordW);

  // Tag of the sample in flight
  stream_tag_t tag;

  always_comb begin
    tag.unit_first      = index_q == '0;
    tag.ms_first        = sample_q == '0;
    tag.ms_last         = ms_end;
    tag.ctx.group       = group_q;
    tag.ctx.bin         = bin_q;
    tag.ctx.first_ms    = ms_q == '0;
    tag.ctx.last_ms     = ms_q == last_ms_q;
    tag.ctx.first_dwell = dwell_q == '0;
    tag.ctx.last_dwell  = dwell_q == last_dwell_q;
    tag.ctx.first_bin   = bin_q == '0;
    tag.ctx.last_bin    = bin_end;
  end

  // Word pick, one cycle after the read
  logic                          valid1_q;
  stream_tag_t                   tag1_q;
  logic        [CodeInWordW-1:0] pick1_q;
  logic        [       NcoW-1:0] rot1_q;
  logic                          valid2_q;
  stream_tag_t                   tag2_q;
  logic        [      SlotW-1:0] sample2_q;
  logic        [       NcoW-1:0] rot2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
    end else begin
      valid1_q <= running_q && !stop_i;
      valid2_q <= valid1_q && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tag1_q    <= tag;
    pick1_q   <= index_q[CodeInWordW-1:0];
    rot1_q    <= rot_q;
    tag2_q    <= tag1_q;
    sample2_q <= rd_data_i[SlotW*pick1_q+:SlotW];
    rot2_q    <= rot1_q;
  end

  assign valid_o   = valid2_q;
  assign sample_o  = sample2_q;
  assign tag_o     = tag2_q;
  assign rot_inc_o = rot2_q;

  `MSL_ASSERT(StartWhenIdle, start_i |-> !running_q, clk_i, rst_ni)
  `MSL_ASSERT(IndexInSnapshot, running_q |-> 32'(index_q) < MaxSnapshotMs * SamplesPerMs, clk_i,
              rst_ni)

endmodule
