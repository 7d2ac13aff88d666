// Round-robin grant over the loop-engine mailboxes
//
// Every cycle we register the requests, the requests above the last grant and an any-bit per
// group of channels. When ready_i is high the pick finds the first group of that snapshot and then
// the first channel inside it, so the 64-wide find-first is split over two stages. The engine
// raises ready_i at most once in eight cycles, so a snapshot never holds a channel granted earlier.
`include "msl_assert.svh"

module msl_loop_arbiter #(
    parameter  int unsigned NumChannels = msl_pkg::NumChannels,
    localparam int unsigned IndexW      = $clog2(NumChannels)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [NumChannels-1:0] request_i,
    input  logic                   ready_i,
    output logic                   grant_valid_o,
    output logic [     IndexW-1:0] grant_index_o
);

  localparam int unsigned GroupW = IndexW / 2;
  localparam int unsigned MemberW = IndexW - GroupW;
  localparam int unsigned GroupSize = 1 << MemberW;
  localparam int unsigned NumGroups = NumChannels / GroupSize;

  typedef logic [NumGroups-1:0] groups_t;
  typedef logic [GroupSize-1:0] members_t;

  logic    [     IndexW-1:0] last_q;
  logic    [NumChannels-1:0] all_q;
  logic    [NumChannels-1:0] above_q;
  groups_t                   group_all_q;
  groups_t                   group_above_q;

  // Snapshot
  logic    [NumChannels-1:0] above_last;
  logic    [NumChannels-1:0] request_above;
  groups_t                   group_all;
  groups_t                   group_above;

  always_comb begin
    for (int i = 0; i < NumChannels; i++) begin
      above_last[i] = IndexW'(i) > last_q;
    end
    request_above = request_i & above_last;
    for (int g = 0; g < NumGroups; g++) begin
      group_all[g]   = |request_i[g*GroupSize+:GroupSize];
      group_above[g] = |request_above[g*GroupSize+:GroupSize];
    end
  end

  // Pick
  logic                       use_above;
  groups_t                    groups;
  logic     [NumChannels-1:0] candidates;
  logic     [     GroupW-1:0] group_sel;
  members_t                   members;
  logic     [    MemberW-1:0] member_sel;

  always_comb begin
    use_above  = |group_above_q;
    groups     = use_above ? group_above_q : group_all_q;
    candidates = use_above ? above_q : all_q;

    group_sel  = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (groups[g]) begin
        group_sel = GroupW'(g);
      end
    end

    members    = candidates[group_sel*GroupSize+:GroupSize];
    member_sel = '0;
    for (int m = GroupSize - 1; m >= 0; m--) begin
      if (members[m]) begin
        member_sel = MemberW'(m);
      end
    end
  end

  assign grant_valid_o = ready_i && (|groups);
  assign grant_index_o = {group_sel, member_sel};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q        <= '1;
      all_q         <= '0;
      above_q       <= '0;
      group_all_q   <= '0;
      group_above_q <= '0;
    end else begin
      all_q         <= request_i;
      above_q       <= request_above;
      group_all_q   <= group_all;
      group_above_q <= group_above;
      if (grant_valid_o) begin
        last_q <= grant_index_o;
      end
    end
  end

`ifndef SYNTHESIS
  // The snapshot lags the requests by a cycle, so ready_i must stay low in the cycle after a grant
  logic granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
    end else begin
      granted_q <= grant_valid_o;
    end
  end

  `MSL_ASSERT(ReadyApart, granted_q |-> !ready_i, clk_i, rst_ni)
`endif

  `MSL_ASSERT(GrantIsRequested, grant_valid_o |-> request_i[grant_index_o], clk_i, rst_ni)
  `MSL_ASSERT(SnapshotStillRequested, ready_i |-> (all_q & ~request_i) == '0, clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(ReadyKnown, ready_i, clk_i, rst_ni)

endmodule
