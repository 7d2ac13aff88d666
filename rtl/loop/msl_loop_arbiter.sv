// Round-robin grant over the loop-engine mailboxes, at most one per slot
//
// Every cycle we register the requests, the requests above the last grant and an any-bit per
// group of channels. Once a slot has passed since the last grant, the pick finds the first group
// of that snapshot and then the first channel inside it, so the 64-wide find-first is split over
// two stages. The snapshot is a cycle old, but a slot is longer, so it never holds a channel
// granted earlier.
`include "msl_assert.svh"

module msl_loop_arbiter #(
    parameter  int unsigned NumChannels = msl_pkg::NumChannels,
    parameter  int unsigned SlotCycles  = msl_loop_pkg::GrantInterval,
    localparam int unsigned IndexW      = $clog2(NumChannels)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [NumChannels-1:0] request_i,
    output logic                   grant_valid_o,
    output logic [     IndexW-1:0] grant_index_o
);

  localparam int unsigned GroupW = IndexW / 2;
  localparam int unsigned MemberW = IndexW - GroupW;
  localparam int unsigned GroupSize = 1 << MemberW;
  localparam int unsigned NumGroups = NumChannels / GroupSize;
  localparam int unsigned SlotW = $clog2(SlotCycles);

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

  // Slot
  logic [SlotW-1:0] slot_q;
  logic             ready;

  assign ready = (slot_q == '0);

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

  assign grant_valid_o = ready && (|groups);
  assign grant_index_o = {group_sel, member_sel};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q        <= '0;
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
        slot_q <= SlotW'(SlotCycles - 1);
        last_q <= grant_index_o;
      end else if (!ready) begin
        slot_q <= slot_q - 1'b1;
      end
    end
  end

  `MSL_ASSERT(GrantIsRequested, grant_valid_o |-> request_i[grant_index_o], clk_i, rst_ni)
  `MSL_ASSERT(SnapshotStillRequested, ready |-> (all_q & ~request_i) == '0, clk_i, rst_ni)

  // Grant bound
  // These checks run as concurrent assertions in simulation and as immediate ones in the proof.
  // A channel that requests is granted within GrantBound cycles, whatever the other requests do.
  // The proof is by induction on a potential per channel: its wait, plus a slot for every channel
  // between the last grant and it, plus the cycles left in the slot. No cycle raises that sum
  // while the channel requests, and the other three checks hold the snapshot to the requests.
`ifndef SYNTHESIS
  `define MSL_LOOP_ARBITER_CHECKS
`endif
`ifdef FORMAL
  `define MSL_LOOP_ARBITER_CHECKS
`endif

`ifdef MSL_LOOP_ARBITER_CHECKS
  localparam int unsigned GrantBound = SlotCycles * NumChannels;
  localparam int unsigned WaitW = $clog2(GrantBound + 1);
  localparam int unsigned PotentialW = WaitW + 1;

  logic [NumChannels-1:0][    WaitW-1:0] wait_q;
  logic [NumChannels-1:0][PotentialW-1:0] potential;
  logic [NumChannels-1:0]                 snapshot_holds;
  logic                                   snapshot_above;
  logic                                   snapshot_groups;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (!request_i[c] || (grant_valid_o && grant_index_o == IndexW'(c))) begin
          wait_q[c] <= '0;
        end else if (wait_q[c] < WaitW'(GrantBound)) begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end
      end
    end
  end

  // The channel count is a power of two, so the index difference wraps round the ring
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      potential[c] = PotentialW'(wait_q[c]) + PotentialW'(slot_q)
          + PotentialW'(SlotCycles) * PotentialW'(IndexW'(IndexW'(c) - last_q - 1'b1));
      snapshot_holds[c] = (wait_q[c] == '0) || all_q[c];
    end
    snapshot_above  = !ready || (above_q == (all_q & above_last));
    snapshot_groups = 1'b1;
    for (int g = 0; g < NumGroups; g++) begin
      snapshot_groups = snapshot_groups
          && (group_all_q[g] == |all_q[g*GroupSize+:GroupSize])
          && (group_above_q[g] == |above_q[g*GroupSize+:GroupSize]);
    end
  end
`endif
  `undef MSL_LOOP_ARBITER_CHECKS

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumChannels; c++) begin : gen_channel_checks
    `MSL_ASSERT(GrantInBound, wait_q[c] < WaitW'(GrantBound), clk_i, rst_ni)
    `MSL_ASSERT(PotentialInBound, potential[c] < PotentialW'(GrantBound), clk_i, rst_ni)
    `MSL_ASSERT(SnapshotHoldsWaiting, snapshot_holds[c], clk_i, rst_ni)
  end

  `MSL_ASSERT(SnapshotAboveLast, snapshot_above, clk_i, rst_ni)
  `MSL_ASSERT(SnapshotGroups, snapshot_groups, clk_i, rst_ni)
  `MSL_COVER(WorstWait, wait_q[0] == WaitW'(GrantBound - 1), clk_i, rst_ni)
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        assert (wait_q[c] < WaitW'(GrantBound));
        assert (potential[c] < PotentialW'(GrantBound));
        assert (snapshot_holds[c]);
      end
      assert (snapshot_above);
      assert (snapshot_groups);
      cover (wait_q[0] == WaitW'(GrantBound - 1));
    end
  end
`endif

endmodule
