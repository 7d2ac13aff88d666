// Loop-engine registers behind the unit register port: profiles, IF, code rate, loss of lock
`include "msl_assert.svh"

module msl_loop_regs
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    // The formal proof narrows the channel count, so the package constant is shadowed here
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumChannels = msl_pkg::NumChannels
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            req_valid_i,
    input  unit_reg_req_t                   req_i,
    output logic                            rsp_valid_o,
    output unit_reg_rsp_t                   rsp_o,
    output profile_t      [NumProfiles-1:0] profiles_o,
    output logic signed   [      FreqW-1:0] if_freq_o,
    output logic          [      FreqW-1:0] code_nominal_o,
    input  logic          [NumChannels-1:0] lol_set_i,
    input  logic          [NumChannels-1:0] lol_clear_i
);

  localparam int unsigned LolW = 64;

  localparam profile_t ProfileReset = '{
      dll_gain: GainW'(2048),
      pll_k1: GainW'(6523),
      pll_k2: GainW'(131),
      fll_gain: GainW'(6523),
      assist: 1'b0,
      handoff_start: 16'd400,
      handoff_wake: 16'd50,
      pll_threshold: 8'd96,
      fll_threshold: 8'd96,
      count: CountW'(20),
      cn0_shift: 3'd3
  };
  localparam logic [FreqW-1:0] CodeNominalReset = 32'd261_888_000;

  typedef enum logic [3:0] {
    WordDllGain = 4'd0,
    WordPllK1 = 4'd1,
    WordPllK2 = 4'd2,
    WordFllGain = 4'd3,
    WordHandoff = 4'd4,
    WordLock = 4'd5,
    WordCn0 = 4'd6
  } profile_word_e;

  typedef enum logic [5:0] {
    WordIf = 6'd0,
    WordCodeFreq = 6'd1,
    WordLolLo = 6'd2,
    WordLolHi = 6'd3
  } global_word_e;

  profile_t    [NumProfiles-1:0] profiles_q;
  logic signed [      FreqW-1:0] if_freq_q;
  logic        [      FreqW-1:0] code_nominal_q;
  logic        [       LolW-1:0] lol_q;

  // Decode
  logic                          in_range;
  logic                          is_profile;
  logic        [   ProfileW-1:0] profile_index;
  logic        [            3:0] profile_word;
  logic        [            5:0] global_word;
  logic                          hit;
  logic        [  AxilDataW-1:0] read_data;
  profile_t                      selected;

  assign in_range      = req_i.addr[AxilAddrW-1:9] == 7'h01;
  assign is_profile    = !req_i.addr[8];
  assign profile_index = req_i.addr[7:6];
  assign profile_word  = req_i.addr[5:2];
  assign global_word   = req_i.addr[7:2];
  assign selected      = profiles_q[profile_index];

  always_comb begin
    hit       = 1'b0;
    read_data = '0;
    if (in_range && is_profile) begin
      hit = 1'b1;
      unique case (profile_word)
        WordDllGain: read_data = 32'(selected.dll_gain);
        WordPllK1: read_data = 32'(selected.pll_k1);
        WordPllK2: read_data = 32'(selected.pll_k2);
        WordFllGain: read_data = {15'd0, selected.assist, 1'b0, selected.fll_gain};
        WordHandoff: read_data = {selected.handoff_wake, selected.handoff_start};
        WordLock:
        read_data = {11'd0, selected.count, selected.fll_threshold, selected.pll_threshold};
        WordCn0: read_data = 32'(selected.cn0_shift);
        default: hit = 1'b0;
      endcase
    end else if (in_range) begin
      hit = 1'b1;
      unique case (global_word)
        WordIf:       read_data = if_freq_q;
        WordCodeFreq: read_data = code_nominal_q;
        WordLolLo:    read_data = lol_q[31:0];
        WordLolHi:    read_data = lol_q[63:32];
        default:      hit = 1'b0;
      endcase
    end
  end

  // Writes
  logic                 write;
  logic [     LolW-1:0] lol_write_clear;
  logic [AxilDataW-1:0] wdata;

  assign write = req_valid_i && req_i.write && hit;
  assign wdata = req_i.wdata;

  always_comb begin
    lol_write_clear = '0;
    if (write && !is_profile && (global_word == WordLolLo)) begin
      lol_write_clear[31:0] = wdata;
    end
    if (write && !is_profile && (global_word == WordLolHi)) begin
      lol_write_clear[63:32] = wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumProfiles; p++) begin
        profiles_q[p] <= ProfileReset;
      end
      if_freq_q      <= '0;
      code_nominal_q <= CodeNominalReset;
    end else if (write && is_profile) begin
      unique case (profile_word)
        WordDllGain: profiles_q[profile_index].dll_gain <= wdata[GainW-1:0];
        WordPllK1:   profiles_q[profile_index].pll_k1 <= wdata[GainW-1:0];
        WordPllK2:   profiles_q[profile_index].pll_k2 <= wdata[GainW-1:0];
        WordFllGain: begin
          profiles_q[profile_index].fll_gain <= wdata[GainW-1:0];
          profiles_q[profile_index].assist   <= wdata[16];
        end
        WordHandoff: begin
          profiles_q[profile_index].handoff_start <= wdata[15:0];
          profiles_q[profile_index].handoff_wake  <= wdata[31:16];
        end
        WordLock: begin
          profiles_q[profile_index].pll_threshold <= wdata[7:0];
          profiles_q[profile_index].fll_threshold <= wdata[15:8];
          profiles_q[profile_index].count         <= wdata[20:16];
        end
        WordCn0:     profiles_q[profile_index].cn0_shift <= wdata[2:0];
        default:     ;
      endcase
    end else if (write) begin
      if (global_word == WordIf) begin
        if_freq_q <= wdata;
      end
      if (global_word == WordCodeFreq) begin
        code_nominal_q <= wdata;
      end
    end
  end

  // A loss of lock in the same cycle as a clearing write leaves the bit set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lol_q <= '0;
    end else begin
      lol_q <= (lol_q & ~lol_write_clear & ~LolW'(lol_clear_i)) | LolW'(lol_set_i);
    end
  end

  // Response one cycle after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o       <= '0;
    end else begin
      rsp_valid_o <= req_valid_i;
      if (req_valid_i) begin
        rsp_o.error <= !hit;
        rsp_o.rdata <= (hit && !req_i.write) ? read_data : '0;
      end
    end
  end

  assign profiles_o     = profiles_q;
  assign if_freq_o      = if_freq_q;
  assign code_nominal_o = code_nominal_q;

  `MSL_ASSERT(SetAndClearApart, (lol_set_i & lol_clear_i) == '0, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(RequestKnown, req_valid_i, clk_i, rst_ni)

endmodule
