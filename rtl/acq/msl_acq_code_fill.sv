// Code fill: 1,024 chips into the code register, four a cycle
//
// The LFSRs run four steps a cycle from the seeds. A memory code is read one 64-bit word at a
// time through the code-memory port and shifted out four chips a cycle. A read that is in
// flight when the fill stops still waits for its acknowledge, and a start that arrives
// meanwhile begins once it has come.
`include "msl_assert.svh"

module msl_acq_code_fill
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic                              stop_i,
    input  chan_code_cfg_t                    code_i,
    input  code_gen_cfg_t                     gen_cfg_i,
    output logic                              fill_valid_o,
    output logic           [   FillChips-1:0] fill_chips_o,
    output logic                              done_o,
    output logic                              cm_req_o,
    output logic           [CodeMemAddrW-1:0] cm_addr_o,
    input  logic                              cm_ack_i,
    input  logic           [CodeMemWordW-1:0] cm_rdata_i
);

  localparam int unsigned Steps = CodeRegW / FillChips;
  localparam int unsigned StepW = $clog2(Steps);
  localparam int unsigned WordsPerCode = CodeRegW / CodeMemWordW;
  localparam int unsigned WordW = $clog2(WordsPerCode);
  localparam int unsigned ShiftsPerWord = CodeMemWordW / FillChips;
  localparam int unsigned ShiftW = $clog2(ShiftsPerWord);

  code_fill_state_e                    state_q;
  logic                                start_pending_q;
  logic             [       LfsrW-1:0] lfsr1_q;
  logic             [       LfsrW-1:0] lfsr2_q;
  logic             [       StepW-1:0] step_q;
  logic             [       WordW-1:0] word_q;
  logic             [      ShiftW-1:0] shift_q;
  logic             [CodeMemWordW-1:0] data_q;
  logic             [   CodeSlotW-1:0] slot_q;
  logic             [       LfsrW-1:0] mask1;
  logic             [       LfsrW-1:0] mask2;
  logic             [       LfsrW-1:0] next1           [FillChips+1];
  logic             [       LfsrW-1:0] next2           [FillChips+1];
  logic             [   FillChips-1:0] lfsr_chips;
  logic                                begin_fill;

  assign mask1 = lfsr_stage_mask(gen_cfg_i.stages1);
  assign mask2 = lfsr_stage_mask(gen_cfg_i.stages2);

  always_comb begin
    next1[0] = lfsr1_q;
    next2[0] = lfsr2_q;
    for (int t = 0; t < FillChips; t++) begin
      lfsr_chips[t] = lfsr_out(next1[t], gen_cfg_i.stages1) ^ lfsr_out(next2[t], gen_cfg_i.stages2);
      next1[t+1] = lfsr_step(next1[t], gen_cfg_i.taps1, mask1);
      next2[t+1] = lfsr_step(next2[t], gen_cfg_i.taps2, mask2);
    end
  end

  assign begin_fill = (start_i || start_pending_q) && !stop_i &&
      ((state_q == FillIdle) || ((state_q == FillDrain) && cm_ack_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= FillIdle;
      start_pending_q <= 1'b0;
      lfsr1_q         <= '0;
      lfsr2_q         <= '0;
      step_q          <= '0;
      word_q          <= '0;
      shift_q         <= '0;
      data_q          <= '0;
      slot_q          <= '0;
    end else begin
      if (start_i && !begin_fill) begin
        start_pending_q <= 1'b1;
      end else if (begin_fill || stop_i) begin
        start_pending_q <= 1'b0;
      end

      if (begin_fill) begin
        step_q  <= '0;
        word_q  <= '0;
        shift_q <= '0;
        slot_q  <= code_i.slot;
        if (code_i.source == CodeSrcMemory) begin
          state_q <= FillRequest;
        end else begin
          lfsr1_q <= code_i.seed1 & mask1;
          lfsr2_q <= code_i.seed2 & mask2;
          state_q <= FillLfsr;
        end
      end else begin
        unique case (state_q)
          FillLfsr: begin
            lfsr1_q <= next1[FillChips];
            lfsr2_q <= next2[FillChips];
            step_q  <= step_q + 1'b1;
            if (stop_i || (step_q == StepW'(Steps - 1))) begin
              state_q <= FillIdle;
            end
          end
          FillRequest: begin
            if (cm_ack_i) begin
              data_q  <= cm_rdata_i;
              state_q <= stop_i ? FillIdle : FillShift;
            end else if (stop_i) begin
              state_q <= FillDrain;
            end
          end
          FillShift: begin
            data_q  <= data_q >> FillChips;
            shift_q <= shift_q + 1'b1;
            if (stop_i) begin
              state_q <= FillIdle;
            end else if (shift_q == ShiftW'(ShiftsPerWord - 1)) begin
              word_q  <= word_q + 1'b1;
              state_q <= (word_q == WordW'(WordsPerCode - 1)) ? FillIdle : FillRequest;
            end
          end
          FillDrain: begin
            if (cm_ack_i) begin
              state_q <= FillIdle;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign fill_valid_o = ((state_q == FillLfsr) || (state_q == FillShift)) && !stop_i;
  assign fill_chips_o = (state_q == FillLfsr) ? lfsr_chips : data_q[FillChips-1:0];
  assign done_o       = !stop_i && (((state_q == FillLfsr) && (step_q == StepW'(Steps - 1))) ||
                                    ((state_q == FillShift) &&
                                     (shift_q == ShiftW'(ShiftsPerWord - 1)) &&
                                     (word_q == WordW'(WordsPerCode - 1))));
  assign cm_req_o = (state_q == FillRequest) || (state_q == FillDrain);
  assign cm_addr_o = {slot_q, word_q};

  logic unused_length;

  assign unused_length = ^gen_cfg_i.length;

  `MSL_ASSERT(AckOnlyWhenAsked, cm_ack_i |-> cm_req_o, clk_i, rst_ni)
  `MSL_ASSERT(StagesLegal, lfsr_stages_legal(gen_cfg_i.stages1, gen_cfg_i.stages2), clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(CodeRequest, cm_req_o, cm_ack_i, cm_addr_o, clk_i, rst_ni)

endmodule
