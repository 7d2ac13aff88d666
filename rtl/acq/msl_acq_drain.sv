// Drain of the result bank into the hypothesis stores and the per-phase maximum table
//
// After each millisecond the 512 results leave the bank one a cycle. Each one reads its
// hypothesis entry, adds into the coherent sum, and at the end of a dwell adds I^2 + Q^2 into
// the non-coherent sum and keeps the maximum over bins. The entry is written back nine cycles
// after its read, an odd distance, so even and odd hypotheses in two single-port banks never
// see a read and a write in the same cycle.
`include "msl_assert.svh"

module msl_acq_drain
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       sleep_i,
    input  logic                       stop_i,
    input  logic                       dump_i,
    input  ms_ctx_t                    ctx_i,
    input  corr_t                      bank_i_i,
    input  corr_t                      bank_q_i,
    output logic                       shift_o,
    output logic                       busy_o,
    output logic                       mt_we_o,
    output logic       [HalfChipW-1:0] mt_addr_o,
    output max_entry_t                 mt_data_o
);

  localparam int unsigned Stages = 9;
  localparam int unsigned BankAddrW = CorrIndexW - 1;
  localparam int unsigned HalfW = CohW / 2;

  typedef logic [CorrIndexW-1:0] hyp_t;
  typedef logic [HalfW-1:0] half_t;
  typedef logic [2*HalfW-1:0] product_t;

  // Bank shift
  logic    active_q;
  hyp_t    index_q;
  ms_ctx_t ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      index_q  <= '0;
      ctx_q    <= '0;
    end else if (stop_i) begin
      active_q <= 1'b0;
    end else if (dump_i) begin
      active_q <= 1'b1;
      index_q  <= '0;
      ctx_q    <= ctx_i;
    end else if (active_q) begin
      index_q <= index_q + 1'b1;
      if (index_q == hyp_t'(NumCorr - 1)) begin
        active_q <= 1'b0;
      end
    end
  end

  assign shift_o = active_q;

  // Pipeline valid and hypothesis index of stages D1 to D9
  logic [Stages:1] valid_q;
  hyp_t [Stages:1] index_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (stop_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], active_q};
    end
  end

  always_ff @(posedge clk_i) begin
    index_pipe_q[1] <= index_q;
    for (int s = 2; s <= Stages; s++) begin
      index_pipe_q[s] <= index_pipe_q[s-1];
    end
  end

  // Hypothesis stores, even and odd
  logic       [1:0]                bank_ce;
  logic       [1:0]                bank_we;
  logic       [1:0][BankAddrW-1:0] bank_addr;
  hyp_entry_t                      write_entry;
  hyp_entry_t [1:0]                read_entry;
  logic                            write_now;
  hyp_t                            write_index;

  assign write_now   = valid_q[Stages];
  assign write_index = index_pipe_q[Stages];

  for (genvar b = 0; b < 2; b++) begin : gen_store
    logic read_here;
    logic write_here;

    assign read_here    = active_q && (index_q[0] == 1'(b));
    assign write_here   = write_now && (write_index[0] == 1'(b));
    assign bank_ce[b]   = read_here || write_here;
    assign bank_we[b]   = write_here;
    assign bank_addr[b] = write_here ? write_index[CorrIndexW-1:1] : index_q[CorrIndexW-1:1];

    msl_ram_1p #(
        .DEPTH(NumCorr / 2),
        .WIDTH(SnapWordW),
        .MACRO("fakeram_256x128")
    ) u_store (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .sleep_i(sleep_i),
        .ce_i   (bank_ce[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(write_entry),
        .rdata_o(read_entry[b])
    );
  end

  // D1: bank output
  corr_t a_i1_q;
  corr_t a_q1_q;

  always_ff @(posedge clk_i) begin
    a_i1_q <= bank_i_i;
    a_q1_q <= bank_q_i;
  end

  // D2: entry registered
  corr_t      a_i2_q;
  corr_t      a_q2_q;
  hyp_entry_t entry2_q;

  always_ff @(posedge clk_i) begin
    a_i2_q   <= a_i1_q;
    a_q2_q   <= a_q1_q;
    entry2_q <= read_entry[index_pipe_q[1][0]];
  end

  // D3: coherent sums
  coh_t       coh_i3_q;
  coh_t       coh_q3_q;
  hyp_entry_t entry3_q;

  always_ff @(posedge clk_i) begin
    coh_i3_q <= (ctx_q.first_ms ? '0 : entry2_q.coh_i) + CohW'(a_i2_q);
    coh_q3_q <= (ctx_q.first_ms ? '0 : entry2_q.coh_q) + CohW'(a_q2_q);
    entry3_q <= entry2_q;
  end

  // D4: magnitudes
  coh_t       mag_i4_q;
  coh_t       mag_q4_q;
  coh_t       coh_i4_q;
  coh_t       coh_q4_q;
  hyp_entry_t entry4_q;

  always_ff @(posedge clk_i) begin
    mag_i4_q <= coh_i3_q[CohW-1] ? -coh_i3_q : coh_i3_q;
    mag_q4_q <= coh_q3_q[CohW-1] ? -coh_q3_q : coh_q3_q;
    coh_i4_q <= coh_i3_q;
    coh_q4_q <= coh_q3_q;
    entry4_q <= entry3_q;
  end

  // D5: partial products of the squares
  product_t   high_i5_q;
  product_t   cross_i5_q;
  product_t   low_i5_q;
  product_t   high_q5_q;
  product_t   cross_q5_q;
  product_t   low_q5_q;
  coh_t       coh_i5_q;
  coh_t       coh_q5_q;
  hyp_entry_t entry5_q;

  function automatic product_t mul_half(half_t a, half_t b);
    return product_t'(a) * product_t'(b);
  endfunction

  always_ff @(posedge clk_i) begin
    high_i5_q  <= mul_half(mag_i4_q[CohW-1-:HalfW], mag_i4_q[CohW-1-:HalfW]);
    cross_i5_q <= mul_half(mag_i4_q[CohW-1-:HalfW], mag_i4_q[HalfW-1:0]);
    low_i5_q   <= mul_half(mag_i4_q[HalfW-1:0], mag_i4_q[HalfW-1:0]);
    high_q5_q  <= mul_half(mag_q4_q[CohW-1-:HalfW], mag_q4_q[CohW-1-:HalfW]);
    cross_q5_q <= mul_half(mag_q4_q[CohW-1-:HalfW], mag_q4_q[HalfW-1:0]);
    low_q5_q   <= mul_half(mag_q4_q[HalfW-1:0], mag_q4_q[HalfW-1:0]);
    coh_i5_q   <= coh_i4_q;
    coh_q5_q   <= coh_q4_q;
    entry5_q   <= entry4_q;
  end

  // D6: squares. The high and low products do not overlap, so one add per square.
  power_t     square_i6_q;
  power_t     square_q6_q;
  coh_t       coh_i6_q;
  coh_t       coh_q6_q;
  hyp_entry_t entry6_q;

  always_ff @(posedge clk_i) begin
    square_i6_q <= {high_i5_q, low_i5_q} + (power_t'(cross_i5_q) << (HalfW + 1));
    square_q6_q <= {high_q5_q, low_q5_q} + (power_t'(cross_q5_q) << (HalfW + 1));
    coh_i6_q    <= coh_i5_q;
    coh_q6_q    <= coh_q5_q;
    entry6_q    <= entry5_q;
  end

  // D7: power
  power_t     power7_q;
  coh_t       coh_i7_q;
  coh_t       coh_q7_q;
  hyp_entry_t entry7_q;

  always_ff @(posedge clk_i) begin
    power7_q <= square_i6_q + square_q6_q;
    coh_i7_q <= coh_i6_q;
    coh_q7_q <= coh_q6_q;
    entry7_q <= entry6_q;
  end

  // D8: non-coherent sum at the end of a dwell
  power_t     noncoh8_q;
  coh_t       coh_i8_q;
  coh_t       coh_q8_q;
  hyp_entry_t entry8_q;

  always_ff @(posedge clk_i) begin
    noncoh8_q <= ctx_q.last_ms ? (ctx_q.first_dwell ? '0 : entry7_q.noncoh) + power7_q :
        entry7_q.noncoh;
    coh_i8_q <= coh_i7_q;
    coh_q8_q <= coh_q7_q;
    entry8_q <= entry7_q;
  end

  // D9: maximum over bins after the last dwell
  hyp_entry_t entry9_q;
  logic       take;

  assign take = ctx_q.first_bin || (noncoh8_q > entry8_q.max_value);

  always_ff @(posedge clk_i) begin
    entry9_q.spare  <= '0;
    entry9_q.coh_i  <= coh_i8_q;
    entry9_q.coh_q  <= coh_q8_q;
    entry9_q.noncoh <= noncoh8_q;
    if (ctx_q.last_ms && ctx_q.last_dwell && take) begin
      entry9_q.max_value <= noncoh8_q;
      entry9_q.max_bin   <= ctx_q.bin;
    end else begin
      entry9_q.max_value <= entry8_q.max_value;
      entry9_q.max_bin   <= entry8_q.max_bin;
    end
  end

  assign write_entry = entry9_q;

  // Maximum table, written at the last bin of a group
  logic [HalfChipW-1:0] phase;

  assign phase = {ctx_q.group, write_index};
  assign mt_we_o   = write_now && ctx_q.last_ms && ctx_q.last_dwell && ctx_q.last_bin &&
      (phase < HalfChipW'(HalfChips));
  assign mt_addr_o = phase;
  assign mt_data_o = '{spare: '0, bin: entry9_q.max_bin, value: entry9_q.max_value};

  assign busy_o = active_q || (valid_q != '0);

  `MSL_ASSERT(DumpWhenIdle, dump_i |-> !active_q, clk_i, rst_ni)
  logic unused_entry;

  assign unused_entry = ^{entry8_q.spare, entry8_q.coh_i, entry8_q.coh_q, entry8_q.noncoh};

  `MSL_ASSERT(ReadWriteOtherBank, active_q && write_now |-> index_q[0] != write_index[0], clk_i,
              rst_ni)

endmodule
