// Snapshot capture: ring reads, carrier wipe-off and decimation offsets
//
// Ring words are requested in order, each only once it is written and while its block passes
// the overrun rule. For every returned word we form the 16 carrier phases and decimation
// positions from per-search multiples of the increments, then wipe off the carrier. The
// request and both checks are registered, with the checks of the word after a grant formed in
// parallel, so the ring port sees only flops.
`include "msl_assert.svh"

module msl_acq_capture
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  sample_fmt_e                                                 format_i,
    // multiples of the increments
    input  logic                                                        prepare_i,
    input  logic          [                      NcoW-1:0]              carr_inc_i,
    input  logic          [                      NcoW-1:0]              dec_inc_i,
    output logic                                                        prepared_o,
    // capture run
    input  logic                                                        start_i,
    input  logic          [SampleIndexW-SampleInWordW-1:0]              word_i,
    input  logic                                                        stop_i,
    output logic                                                        error_o,
    output acq_error_e                                                  error_code_o,
    // time base
    input  sample_index_t                                               sample_index_i,
    input  block_t                                                      write_block_i,
    input  block_t                                                      stream_start_block_i,
    input  logic                                                        stream_break_i,
    input  logic                                                        clearing_i,
    // ring capture port
    output logic                                                        cap_req_o,
    output ring_addr_t                                                  cap_addr_o,
    input  logic                                                        cap_gnt_i,
    input  logic                                                        cap_valid_i,
    input  ring_word_t                                                  cap_data_i,
    // wiped samples and their decimation offsets, with the completion count in offset 16
    output logic                                                        valid_o,
    output wipe_t         [            SamplesPerWord-1:0]              wipe_i_o,
    output wipe_t         [            SamplesPerWord-1:0]              wipe_q_o,
    output logic          [              SamplesPerWord:0][OffsetW-1:0] offset_o
);

  localparam int unsigned WordIndexW = SampleIndexW - SampleInWordW;
  localparam int unsigned OverrunBlocks = RingBlocks - 1;
  localparam int unsigned MultCountW = $clog2(SamplesPerWord + 1);

  typedef logic [WordIndexW-1:0] word_index_t;
  typedef logic [DecPosW-1:0] dec_pos_t;

  // Multiples 0 to 16 of both increments, one add a cycle
  logic     [SamplesPerWord:0][NcoW-1:0] carr_mult_q;
  dec_pos_t [SamplesPerWord:0]           dec_mult_q;
  logic     [        NcoW-1:0]           carr_inc_q;
  dec_pos_t                              dec_inc_q;
  logic     [  MultCountW-1:0]           mult_count_q;
  logic                                  preparing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mult_count_q <= '0;
      preparing_q  <= 1'b0;
    end else if (prepare_i) begin
      mult_count_q <= MultCountW'(1);
      preparing_q  <= 1'b1;
    end else if (preparing_q) begin
      mult_count_q <= mult_count_q + 1'b1;
      if (mult_count_q == MultCountW'(SamplesPerWord)) begin
        preparing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prepare_i) begin
      carr_inc_q     <= carr_inc_i;
      dec_inc_q      <= DecPosW'(dec_inc_i);
      carr_mult_q[0] <= '0;
      dec_mult_q[0]  <= '0;
    end else if (preparing_q) begin
      for (int k = 1; k <= SamplesPerWord; k++) begin
        if (mult_count_q == MultCountW'(k)) begin
          carr_mult_q[k] <= carr_mult_q[k-1] + carr_inc_q;
          dec_mult_q[k]  <= dec_mult_q[k-1] + dec_inc_q;
        end
      end
    end
  end

  assign prepared_o = !preparing_q;

  // Request side
  logic               active_q;
  logic               req_q;
  word_index_t        word_q;
  logic        [31:0] ahead;
  block_t             block;
  block_t             behind;
  block_t             since_start;
  logic               last_in_block;
  logic               avail_now;
  logic               avail_next;
  logic               overrun_now;
  logic               overrun_next;
  logic               granted;
  logic               avail;
  logic               overrun;
  logic               broken;

  assign granted = req_q && cap_gnt_i;
  assign ahead = sample_index_i[SampleInWordW+:32] - word_q[31:0];
  assign block = block_t'(word_q >> WordInBlockW);
  assign behind = write_block_i - block;
  assign since_start = block - stream_start_block_i;
  assign last_in_block = word_q[WordInBlockW-1:0] == '1;
  assign avail_now = $signed(ahead) > 0;
  assign avail_next = $signed(ahead) > 1;
  assign overrun_now = avail_now && ((behind >= block_t'(OverrunBlocks)) || since_start[BlockW-1]);
  assign overrun_next  = avail_next && (last_in_block ?
      (behind >= block_t'(OverrunBlocks + 1)) || ($signed(
      since_start
  ) < -1) : (behind >= block_t'(OverrunBlocks)) || since_start[BlockW-1]);
  assign avail = granted ? avail_next : avail_now;
  assign overrun = granted ? overrun_next : overrun_now;
  assign broken = stream_break_i || clearing_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      req_q    <= 1'b0;
      word_q   <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      req_q    <= 1'b0;
      word_q   <= word_i;
    end else if (stop_i || !active_q) begin
      active_q <= 1'b0;
      req_q    <= 1'b0;
    end else begin
      if (granted) begin
        word_q <= word_q + 1'b1;
      end
      req_q <= avail && !overrun && !broken;
      if (overrun || broken) begin
        active_q <= 1'b0;
      end
    end
  end

  logic       error_q;
  acq_error_e error_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q      <= 1'b0;
      error_code_q <= AcqErrNone;
    end else begin
      error_q <= active_q && !start_i && !stop_i && (overrun || broken);
      if (active_q && !start_i && !stop_i && (overrun || broken)) begin
        error_code_q <= broken ? AcqErrStreamBreak : AcqErrOverrun;
      end
    end
  end

  assign error_o      = error_q;
  assign error_code_o = error_code_q;
  assign cap_req_o    = req_q;
  assign cap_addr_o   = ring_addr_t'(word_q);

  // C0: carrier phases and decimation positions of one word
  logic     [        NcoW-1:0] carr_phase_q;
  logic     [        NcoW-1:0] dec_frac_q;
  logic                        take;
  dec_pos_t [SamplesPerWord:0] position;

  assign take = cap_valid_i && active_q;

  for (genvar k = 0; k <= SamplesPerWord; k++) begin : gen_position
    assign position[k] = DecPosW'(dec_frac_q) + dec_mult_q[k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carr_phase_q <= '0;
      dec_frac_q   <= '0;
    end else if (start_i) begin
      carr_phase_q <= '0;
      dec_frac_q   <= '0;
    end else if (take) begin
      carr_phase_q <= carr_phase_q + carr_mult_q[SamplesPerWord];
      dec_frac_q   <= position[SamplesPerWord][NcoW-1:0];
    end
  end

  logic                                         valid1_q;
  ring_word_t                                   word1_q;
  logic       [SamplesPerWord-1:0][  TrigW-1:0] octant1_q;
  logic       [  SamplesPerWord:0][OffsetW-1:0] offset1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= take && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    word1_q <= cap_data_i;
    for (int k = 0; k < SamplesPerWord; k++) begin
      octant1_q[k] <= TrigW'((carr_phase_q + carr_mult_q[k]) >> (NcoW - TrigW));
    end
    for (int k = 0; k <= SamplesPerWord; k++) begin
      offset1_q[k] <= position[k][DecPosW-1-:OffsetW];
    end
  end

  // C1: sample values and wipe-off
  logic                                    valid2_q;
  wipe_t [SamplesPerWord-1:0]              wipe_i2_q;
  wipe_t [SamplesPerWord-1:0]              wipe_q2_q;
  logic  [  SamplesPerWord:0][OffsetW-1:0] offset2_q;
  logic                                    complex_format;

  assign complex_format = (format_i != FmtReal1) && (format_i != FmtReal2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    offset2_q <= offset1_q;
    for (int k = 0; k < SamplesPerWord; k++) begin
      level_t               i_level;
      level_t               q_level;
      logic   [2*WipeW-1:0] wiped;
      i_level =
          sample_level(word1_q.slot[k].i_sign, (format_i != FmtReal1) && word1_q.slot[k].i_mag);
      q_level = complex_format ? sample_level(word1_q.slot[k].q_sign, word1_q.slot[k].q_mag) : '0;
      wiped = rotate(i_level, q_level, octant1_q[k]);
      if (word1_q.blank[k/2]) begin
        wipe_i2_q[k] <= '0;
        wipe_q2_q[k] <= '0;
      end else begin
        wipe_i2_q[k] <= wiped[2*WipeW-1-:WipeW];
        wipe_q2_q[k] <= wiped[WipeW-1:0];
      end
    end
  end

  assign valid_o  = valid2_q;
  assign wipe_i_o = wipe_i2_q;
  assign wipe_q_o = wipe_q2_q;
  assign offset_o = offset2_q;

  `MSL_ASSERT(RequestOnlyActive, cap_req_o |-> active_q, clk_i, rst_ni)
  `MSL_ASSERT(OffsetInRange, valid_o |-> offset_o[SamplesPerWord] <= OffsetW'(MaxOffset), clk_i,
              rst_ni)
  logic unused_index;

  assign unused_index = ^{sample_index_i[SampleIndexW-1:SampleInWordW+32],
                          sample_index_i[SampleInWordW-1:0]};

  `MSL_ASSERT(PreparedBeforeStart, start_i |-> prepared_o, clk_i, rst_ni)

endmodule
