// Integrate-and-dump decimation to two samples per chip, requantization and snapshot packing
//
// Each wiped sample goes whole into the decimated sample of its offset within the word. We sum
// the samples of each offset in two stages, add the partial sum carried from the last word to
// offset 0, and keep the last offset as the next carry. Completed samples are cut to 2 bits
// and packed 32 to a snapshot word. A word can complete up to eight samples, so the packer
// holds up to 39 codes, and the last word of a snapshot may need a second write.
`include "msl_assert.svh"

module msl_acq_decim
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  logic                                    stop_i,
    input  logic  [    SnapIndexW-1:0]              length_i,
    input  logic  [      RequantW-1:0]              requant_i,
    input  logic                                    valid_i,
    input  wipe_t [SamplesPerWord-1:0]              wipe_i_i,
    input  wipe_t [SamplesPerWord-1:0]              wipe_q_i,
    input  logic  [  SamplesPerWord:0][OffsetW-1:0] offset_i,
    output logic                                    we_o,
    output logic  [     SnapAddrW-1:0]              waddr_o,
    output logic  [     SnapWordW-1:0]              wdata_o,
    output logic                                    done_o
);

  localparam int unsigned Groups = SamplesPerWord / 4;
  localparam int unsigned PartW = 7;
  localparam int unsigned BufferCodes = CodesPerWord + MaxOffset;
  localparam int unsigned CountW = OffsetW;
  localparam int unsigned FillW = CodeInWordW + 1;

  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [DecSumW-1:0] sum_t;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (stop_i) begin
      run_q <= 1'b0;
    end else if (start_i) begin
      run_q <= 1'b1;
    end else if (done_o) begin
      run_q <= 1'b0;
    end
  end

  // E1: masked sums of four samples per offset
  logic                               valid1_q;
  part_t [NumOffsets-1:0][Groups-1:0] part_i1_q;
  part_t [NumOffsets-1:0][Groups-1:0] part_q1_q;
  logic  [    CountW-1:0]             count1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid_i && run_q && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    count1_q <= offset_i[SamplesPerWord];
    for (int o = 0; o < NumOffsets; o++) begin
      for (int g = 0; g < Groups; g++) begin
        part_t sum_i;
        part_t sum_q;
        sum_i = '0;
        sum_q = '0;
        for (int k = 4 * g; k < 4 * g + 4; k++) begin
          if (offset_i[k] == OffsetW'(o)) begin
            sum_i = sum_i + PartW'(wipe_i_i[k]);
            sum_q = sum_q + PartW'(wipe_q_i[k]);
          end
        end
        part_i1_q[o][g] <= sum_i;
        part_q1_q[o][g] <= sum_q;
      end
    end
  end

  // E2: segment sums
  logic                  valid2_q;
  sum_t [NumOffsets-1:0] seg_i2_q;
  sum_t [NumOffsets-1:0] seg_q2_q;
  logic [    CountW-1:0] count2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    count2_q <= count1_q;
    for (int o = 0; o < NumOffsets; o++) begin
      seg_i2_q[o] <= DecSumW'(part_i1_q[o][0]) + DecSumW'(part_i1_q[o][1]) +
          DecSumW'(part_i1_q[o][2]) + DecSumW'(part_i1_q[o][3]);
      seg_q2_q[o] <= DecSumW'(part_q1_q[o][0]) + DecSumW'(part_q1_q[o][1]) +
          DecSumW'(part_q1_q[o][2]) + DecSumW'(part_q1_q[o][3]);
    end
  end

  // E3: carry between words
  sum_t                 carry_i_q;
  sum_t                 carry_q_q;
  logic                 valid3_q;
  sum_t [MaxOffset-1:0] out_i3_q;
  sum_t [MaxOffset-1:0] out_q3_q;
  logic [   CountW-1:0] count3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q  <= 1'b0;
      carry_i_q <= '0;
      carry_q_q <= '0;
    end else if (start_i) begin
      valid3_q  <= 1'b0;
      carry_i_q <= '0;
      carry_q_q <= '0;
    end else begin
      valid3_q <= valid2_q && !stop_i;
      if (valid2_q) begin
        if (count2_q == '0) begin
          carry_i_q <= carry_i_q + seg_i2_q[0];
          carry_q_q <= carry_q_q + seg_q2_q[0];
        end else begin
          carry_i_q <= seg_i2_q[count2_q];
          carry_q_q <= seg_q2_q[count2_q];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    count3_q <= count2_q;
    for (int o = 0; o < MaxOffset; o++) begin
      out_i3_q[o] <= seg_i2_q[o];
      out_q3_q[o] <= seg_q2_q[o];
    end
    out_i3_q[0] <= seg_i2_q[0] + carry_i_q;
    out_q3_q[0] <= seg_q2_q[0] + carry_q_q;
  end

  // E4: requantization and the snapshot length
  function automatic logic [1:0] requant(sum_t value, logic [RequantW-1:0] threshold);
    sum_t magnitude;
    magnitude = value[DecSumW-1] ? -value : value;
    return {value[DecSumW-1], RequantW'(magnitude) >= threshold};
  endfunction

  logic                             valid4_q;
  logic                             last4_q;
  logic [ MaxOffset-1:0][SlotW-1:0] code4_q;
  logic [    CountW-1:0]            count4_q;
  logic [SnapIndexW-1:0]            total_q;
  logic [SnapIndexW-1:0]            remaining;
  logic [    CountW-1:0]            count_cut;

  assign remaining = length_i - total_q;
  assign count_cut = (SnapIndexW'(count3_q) >= remaining) ? CountW'(remaining) : count3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
      last4_q  <= 1'b0;
      total_q  <= '0;
    end else if (start_i) begin
      valid4_q <= 1'b0;
      last4_q  <= 1'b0;
      total_q  <= '0;
    end else begin
      valid4_q <= valid3_q && !stop_i && (remaining != '0);
      last4_q  <= valid3_q && !stop_i && (remaining != '0) && (SnapIndexW'(count3_q) >= remaining);
      if (valid3_q && (remaining != '0)) begin
        total_q <= total_q + SnapIndexW'(count_cut);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    count4_q <= count_cut;
    for (int o = 0; o < MaxOffset; o++) begin
      code4_q[o] <= {requant(out_i3_q[o], requant_i), requant(out_q3_q[o], requant_i)};
    end
  end

  // E5: packer
  logic [BufferCodes-1:0][SlotW-1:0] buffer_q;
  logic [BufferCodes-1:0][SlotW-1:0] appended;
  logic [      FillW-1:0]            fill_q;
  logic [        FillW:0]            new_fill;
  logic [  SnapAddrW-1:0]            addr_q;
  logic                              we_q;
  logic [  SnapWordW-1:0]            wdata_q;
  logic                              flush_q;
  logic                              done_q;

  assign new_fill = (FillW + 1)'(fill_q) + (FillW + 1)'(count4_q);

  always_comb begin
    appended = buffer_q;
    for (int p = 0; p < BufferCodes; p++) begin
      for (int o = 0; o < MaxOffset; o++) begin
        if ((CountW'(o) < count4_q) && ((FillW + 1)'(p) == (FillW + 1)'(fill_q) +
                                                         (FillW + 1)'(o))) begin
          appended[p] = code4_q[o];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= '0;
      fill_q   <= '0;
      addr_q   <= '0;
      we_q     <= 1'b0;
      wdata_q  <= '0;
      flush_q  <= 1'b0;
      done_q   <= 1'b0;
    end else if (start_i || stop_i) begin
      buffer_q <= '0;
      fill_q   <= '0;
      addr_q   <= '0;
      we_q     <= 1'b0;
      flush_q  <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      we_q   <= 1'b0;
      done_q <= 1'b0;
      if (we_q) begin
        addr_q <= addr_q + 1'b1;
      end
      if (flush_q) begin
        we_q     <= 1'b1;
        wdata_q  <= buffer_q[CodesPerWord-1:0];
        buffer_q <= '0;
        fill_q   <= '0;
        flush_q  <= 1'b0;
        done_q   <= 1'b1;
      end else if (valid4_q) begin
        if (new_fill >= (FillW + 1)'(CodesPerWord)) begin
          we_q     <= 1'b1;
          wdata_q  <= appended[CodesPerWord-1:0];
          buffer_q <= (BufferCodes * SlotW)'(appended >> (CodesPerWord * SlotW));
          fill_q   <= FillW'(new_fill - (FillW + 1)'(CodesPerWord));
          if (last4_q) begin
            flush_q <= new_fill != (FillW + 1)'(CodesPerWord);
            done_q  <= new_fill == (FillW + 1)'(CodesPerWord);
          end
        end else begin
          buffer_q <= appended;
          fill_q   <= FillW'(new_fill);
          if (last4_q) begin
            we_q     <= new_fill != '0;
            wdata_q  <= appended[CodesPerWord-1:0];
            buffer_q <= '0;
            fill_q   <= '0;
            done_q   <= 1'b1;
          end
        end
      end
    end
  end

  assign we_o    = we_q;
  assign waddr_o = addr_q;
  assign wdata_o = wdata_q;
  assign done_o  = done_q;

  `MSL_ASSERT(FillBelowWord, fill_q < FillW'(CodesPerWord), clk_i, rst_ni)
  `MSL_ASSERT(AddrInSnapshot, we_o |-> 32'(addr_q) < SnapWords, clk_i, rst_ni)
  `MSL_ASSERT(CarryNoWrap, valid2_q && count2_q == '0 |-> carry_i_q[DecSumW-1:DecSumW-2] != 2'b01,
              clk_i, rst_ni)

endmodule
