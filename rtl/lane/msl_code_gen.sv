// Code chip window for the lane: six consecutive chips from two LFSRs or the code memory.
// The window starts at the base chip and moves forward by up to five chips per word.
// Both LFSRs are reloaded from the seeds whenever the window passes chip L-1, and a
// memory code is read through a two-word buffer plus a copy of the slot's first word.
// A fresh channel is slewed from the seeds to its start chip at five chips per cycle.
`include "msl_assert.svh"

module msl_code_gen
  import msl_pkg::*;
  import msl_lane_pkg::*;
#(
    localparam int unsigned MaxAdvance = 5,
    localparam int unsigned AdvanceW   = 3
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  code_gen_cfg_t                     cfg_i,
    // job start
    input  logic                              load_i,
    input  chan_code_cfg_t                    code_cfg_i,
    input  logic                              fresh_i,
    input  chip_t                             base_i,
    input  logic           [       LfsrW-1:0] lfsr1_i,
    input  logic           [       LfsrW-1:0] lfsr2_i,
    output logic                              ready_o,
    // per-word advance
    input  logic                              advance_i,
    input  logic           [    AdvanceW-1:0] advance_chips_i,
    output logic           [ WindowChips-1:0] window_o,
    output logic           [       LfsrW-1:0] lfsr1_o,
    output logic           [       LfsrW-1:0] lfsr2_o,
    // code memory
    output logic                              mem_req_o,
    output logic           [CodeMemAddrW-1:0] mem_addr_o,
    input  logic           [CodeMemWordW-1:0] mem_data_i
);

  localparam int unsigned WordChipW = $clog2(CodeMemWordW);
  localparam int unsigned SlotWordW = ChipW - WordChipW;
  localparam int unsigned SeedIndexW = $clog2(MaxAdvance);

  // Memory fetch: slot word 0, the base word and the word after it, then one cycle for the last
  // read data
  localparam int unsigned FetchReads = 3;
  localparam int unsigned FetchW = $clog2(FetchReads + 1);
  localparam logic [FetchW-1:0] FetchZero = FetchW'(0);
  localparam logic [FetchW-1:0] FetchBase = FetchW'(1);
  localparam logic [FetchW-1:0] FetchNext = FetchW'(2);
  localparam logic [FetchW-1:0] FetchDone = FetchW'(FetchReads);

  code_gen_state_e                      state_q;
  code_src_e                            source_q;
  logic            [     CodeSlotW-1:0] slot_q;
  logic            [         LfsrW-1:0] seed1_q;
  logic            [         LfsrW-1:0] seed2_q;
  logic            [         LfsrW-1:0] lfsr1_q;
  logic            [         LfsrW-1:0] lfsr2_q;
  chip_t                                base_q;
  chip_t                                slew_target_q;
  logic            [  CodeMemWordW-1:0] word_cur_q;
  logic            [  CodeMemWordW-1:0] word_next_q;
  logic            [  CodeMemWordW-1:0] word_zero_q;
  logic            [        FetchW-1:0] fetch_count_q;
  logic                                 fetch_valid_q;
  logic            [        FetchW-1:0] fetch_dest_q;

  logic            [         LfsrW-1:0] mask1;
  logic            [         LfsrW-1:0] mask2;
  logic            [         LfsrW-1:0] run1          [WindowChips];
  logic            [         LfsrW-1:0] run2          [WindowChips];
  logic            [         LfsrW-1:0] seed_run1     [ MaxAdvance];
  logic            [         LfsrW-1:0] seed_run2     [ MaxAdvance];
  logic            [   WindowChips-1:0] run_chips;
  logic            [    MaxAdvance-1:0] seed_chips;
  logic            [   WindowChips-1:0] lfsr_window;
  logic            [   WindowChips-1:0] mem_window;
  logic            [2*CodeMemWordW-1:0] mem_pair;
  logic            [           ChipW:0] to_end;

  assign mask1 = lfsr_stage_mask(cfg_i.stages1);
  assign mask2 = lfsr_stage_mask(cfg_i.stages2);

  // Sequences from the current state and from the seeds
  always_comb begin
    run1[0] = lfsr1_q;
    run2[0] = lfsr2_q;
    for (int j = 1; j < WindowChips; j++) begin
      run1[j] = lfsr_step(run1[j-1], cfg_i.taps1, mask1);
      run2[j] = lfsr_step(run2[j-1], cfg_i.taps2, mask2);
    end
    seed_run1[0] = seed1_q & mask1;
    seed_run2[0] = seed2_q & mask2;
    for (int j = 1; j < MaxAdvance; j++) begin
      seed_run1[j] = lfsr_step(seed_run1[j-1], cfg_i.taps1, mask1);
      seed_run2[j] = lfsr_step(seed_run2[j-1], cfg_i.taps2, mask2);
    end
    for (int j = 0; j < WindowChips; j++) begin
      run_chips[j] = lfsr_out(run1[j], cfg_i.stages1) ^ lfsr_out(run2[j], cfg_i.stages2);
    end
    for (int j = 0; j < MaxAdvance; j++) begin
      seed_chips[j] = lfsr_out(seed_run1[j], cfg_i.stages1) ^ lfsr_out(seed_run2[j], cfg_i.stages2);
    end
  end

  // Window with the wrap at L
  assign to_end   = {1'b0, cfg_i.length} - {1'b0, base_q};
  assign mem_pair = {word_next_q, word_cur_q};

  always_comb begin
    for (int j = 0; j < WindowChips; j++) begin
      logic [  WordChipW:0] bit_index;
      logic [WordChipW-1:0] past_end;
      bit_index      = {1'b0, base_q[WordChipW-1:0]} + (WordChipW + 1)'(j);
      past_end       = WordChipW'((ChipW + 1)'(j) - to_end);
      lfsr_window[j] = run_chips[j];
      mem_window[j]  = mem_pair[bit_index];
      if ((ChipW + 1)'(j) >= to_end) begin
        lfsr_window[j] = seed_chips[past_end[SeedIndexW-1:0]];
        mem_window[j]  = word_zero_q[past_end[WordChipW-1:0]];
      end
    end
  end

  assign window_o = (source_q == CodeSrcMemory) ? mem_window : lfsr_window;
  assign lfsr1_o  = lfsr1_q;
  assign lfsr2_o  = lfsr2_q;
  assign ready_o  = (state_q == GenRun);

  // Next state for every step count
  // The LFSR chains and the wrap compares hang off registers only. The step count then
  // drives just the last select, so no chain waits for a compare.
  chip_t                base_step  [MaxAdvance+1];
  logic  [MaxAdvance:0] wraps_step;
  logic  [MaxAdvance:0] move_step;
  logic  [   LfsrW-1:0] step1      [MaxAdvance+1];
  logic  [   LfsrW-1:0] step2      [MaxAdvance+1];

  always_comb begin
    for (int j = 0; j <= MaxAdvance; j++) begin
      logic [  ChipW-1:0] past_end;
      logic [WordChipW:0] low_sum;
      past_end      = ChipW'((ChipW + 1)'(j) - to_end);
      low_sum       = {1'b0, base_q[WordChipW-1:0]} + (WordChipW + 1)'(j);
      wraps_step[j] = ((ChipW + 1)'(j) >= to_end);
      move_step[j]  = wraps_step[j] || low_sum[WordChipW];
      base_step[j]  = wraps_step[j] ? past_end : base_q + ChipW'(j);
      step1[j]      = wraps_step[j] ? seed_run1[past_end[SeedIndexW-1:0]] : run1[j];
      step2[j]      = wraps_step[j] ? seed_run2[past_end[SeedIndexW-1:0]] : run2[j];
    end
  end

  // Step count and the final select
  logic  [AdvanceW-1:0] step_chips;
  logic  [AdvanceW-1:0] slew_chips;
  chip_t                base_next;
  logic                 wraps;
  logic                 moves;
  logic  [   LfsrW-1:0] next1;
  logic  [   LfsrW-1:0] next2;
  logic  [     ChipW:0] slew_left;

  assign slew_left = {1'b0, slew_target_q} - {1'b0, base_q};
  assign slew_chips = (slew_left > (ChipW + 1)'(MaxAdvance)) ? AdvanceW'(MaxAdvance)
      : AdvanceW'(slew_left);
  assign step_chips = (state_q == GenSlew) ? slew_chips : advance_chips_i;

  always_comb begin
    base_next = base_q;
    wraps     = 1'b0;
    moves     = 1'b0;
    next1     = lfsr1_q;
    next2     = lfsr2_q;
    for (int j = 0; j <= MaxAdvance; j++) begin
      if (step_chips == AdvanceW'(j)) begin
        base_next = base_step[j];
        wraps     = wraps_step[j];
        moves     = move_step[j];
        next1     = step1[j];
        next2     = step2[j];
      end
    end
  end

  // Memory word moves and reads
  logic                 word_move;
  logic [SlotWordW-1:0] new_word;

  assign new_word  = wraps ? '0 : base_next[ChipW-1:WordChipW];
  assign word_move = (state_q == GenRun) && advance_i && moves;

  always_comb begin
    mem_req_o  = 1'b0;
    mem_addr_o = '0;
    if (state_q == GenFetch && fetch_count_q != FetchDone) begin
      mem_req_o = 1'b1;
      unique case (fetch_count_q)
        FetchZero: mem_addr_o = {slot_q, SlotWordW'(0)};
        FetchBase: mem_addr_o = {slot_q, base_q[ChipW-1:WordChipW]};
        default:   mem_addr_o = {slot_q, base_q[ChipW-1:WordChipW] + SlotWordW'(1)};
      endcase
    end else if (word_move && source_q == CodeSrcMemory) begin
      mem_req_o  = 1'b1;
      mem_addr_o = {slot_q, SlotWordW'(0)} + CodeMemAddrW'(new_word) + CodeMemAddrW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= GenIdle;
      source_q      <= CodeSrcLfsr;
      slot_q        <= '0;
      seed1_q       <= '0;
      seed2_q       <= '0;
      lfsr1_q       <= '0;
      lfsr2_q       <= '0;
      base_q        <= '0;
      slew_target_q <= '0;
      word_cur_q    <= '0;
      word_next_q   <= '0;
      word_zero_q   <= '0;
      fetch_count_q <= '0;
      fetch_valid_q <= 1'b0;
      fetch_dest_q  <= '0;
    end else begin
      // Read data land one cycle after the request
      fetch_valid_q <= mem_req_o;
      fetch_dest_q  <= (state_q == GenFetch) ? fetch_count_q : FetchNext;
      if (fetch_valid_q) begin
        unique case (fetch_dest_q)
          FetchZero: word_zero_q <= mem_data_i;
          FetchBase: word_cur_q <= mem_data_i;
          default:   word_next_q <= mem_data_i;
        endcase
      end

      if (load_i) begin
        source_q      <= code_cfg_i.source;
        slot_q        <= code_cfg_i.slot;
        seed1_q       <= code_cfg_i.seed1;
        seed2_q       <= code_cfg_i.seed2;
        fetch_count_q <= '0;
        if (code_cfg_i.source == CodeSrcMemory) begin
          state_q <= GenFetch;
          base_q  <= base_i;
        end else if (fresh_i) begin
          state_q       <= GenSlew;
          base_q        <= '0;
          slew_target_q <= base_i;
          lfsr1_q       <= code_cfg_i.seed1 & mask1;
          lfsr2_q       <= code_cfg_i.seed2 & mask2;
        end else begin
          state_q <= GenRun;
          base_q  <= base_i;
          lfsr1_q <= lfsr1_i;
          lfsr2_q <= lfsr2_i;
        end
      end else begin
        unique case (state_q)
          GenSlew: begin
            base_q  <= base_next;
            lfsr1_q <= next1;
            lfsr2_q <= next2;
            if (slew_left <= (ChipW + 1)'(MaxAdvance)) begin
              state_q <= GenRun;
            end
          end
          GenFetch: begin
            fetch_count_q <= fetch_count_q + 1'b1;
            if (fetch_count_q == FetchDone) begin
              state_q <= GenRun;
            end
          end
          GenRun: begin
            if (advance_i) begin
              base_q  <= base_next;
              lfsr1_q <= next1;
              lfsr2_q <= next2;
              if (word_move) begin
                word_cur_q <= wraps ? word_zero_q : word_next_q;
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  `MSL_ASSERT(AdvanceInRange, advance_i |-> advance_chips_i <= AdvanceW'(MaxAdvance), clk_i, rst_ni)
  `MSL_ASSERT(AdvanceOnlyWhenReady, advance_i && !load_i |-> ready_o, clk_i, rst_ni)
  `MSL_ASSERT(BaseBelowLength, ready_o |-> base_q < cfg_i.length, clk_i, rst_ni)
  `MSL_ASSERT(StagesLegal, lfsr_stages_legal(cfg_i.stages1, cfg_i.stages2), clk_i, rst_ni)

endmodule
