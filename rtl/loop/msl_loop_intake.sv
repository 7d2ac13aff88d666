// Record intake, mailboxes and grant of the loop engine
//
// A lane record of the current generation is written into its channel's mailbox and flags the
// channel pending. The arbiter grants a pending channel that is not busy once per slot of
// GrantInterval cycles, and the granted record is read back in the cycle after the grant. The
// read always has the mailbox port, so a record write that meets it waits one cycle in the
// intake register and never delays a grant.
`include "msl_assert.svh"

module msl_loop_intake
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    // The formal proof narrows the channel count, so the package constant is shadowed here
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned NumChannels = msl_pkg::NumChannels,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned IndexW      = $clog2(NumChannels)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           mem_sleep_i,
    input  logic                           rec_valid_i,
    input  epoch_rec_t                     rec_i,
    input  chan_status_t [NumChannels-1:0] status_i,
    input  logic                           done_valid_i,
    input  logic         [     IndexW-1:0] done_index_i,
    output logic                           rec_current_o,
    output logic                           intake_valid_o,
    output logic         [     IndexW-1:0] intake_index_o,
    output logic         [NumChannels-1:0] pending_o,
    output logic         [NumChannels-1:0] busy_o,
    output logic                           grant_valid_o,
    output logic         [     IndexW-1:0] grant_index_o,
    output logic                           read_valid_o,
    output logic                           read_issue_o,
    output logic         [     IndexW-1:0] read_index_o,
    output logic                           data_valid_o,
    output logic         [     IndexW-1:0] data_index_o,
    output epoch_rec_t                     data_rec_o
);

  localparam int unsigned MailboxW = 256;
  localparam int unsigned RecW = $bits(epoch_rec_t);
  localparam int unsigned GapW = $clog2(GrantInterval);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [NumChannels-1:0] mask_t;

  function automatic mask_t one_hot(index_t index);
    mask_t mask;
    mask        = '0;
    mask[index] = 1'b1;
    return mask;
  endfunction

  // Record intake
  index_t     rec_index;
  logic       rec_current;
  logic       intake_valid_q;
  epoch_rec_t intake_rec_q;
  index_t     intake_index;
  logic       intake_write;
  logic       read_issue;

  assign rec_index    = rec_i.chan[IndexW-1:0];
  assign rec_current  = rec_valid_i && (rec_i.gen == status_i[rec_index].gen);
  assign intake_index = intake_rec_q.chan[IndexW-1:0];
  assign intake_write = intake_valid_q && !read_issue;

  // A held record stays put for one cycle only. Reads are a slot apart and the lane posts at
  // most one record every other cycle, so no new record can arrive while one is held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_valid_q <= 1'b0;
    end else begin
      intake_valid_q <= rec_current || (intake_valid_q && read_issue);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_current) begin
      intake_rec_q <= rec_i;
    end
  end

  // Pending and busy flags
  mask_t  pending_q;
  mask_t  busy_q;
  logic   grant_valid;
  index_t grant_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      busy_q    <= '0;
    end else begin
      pending_q <= (pending_q | (intake_write ? one_hot(
          intake_index
      ) : '0)) & ~(grant_valid ? one_hot(
          grant_index
      ) : '0);
      busy_q <= (busy_q | (grant_valid ? one_hot(
          grant_index
      ) : '0)) & ~(done_valid_i ? one_hot(
          done_index_i
      ) : '0);
    end
  end

  // Grant
  msl_loop_arbiter #(
      .NumChannels(NumChannels)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (pending_q & ~busy_q),
      .grant_valid_o(grant_valid),
      .grant_index_o(grant_index)
  );

  // Mailbox read
  logic   read_valid_q;
  index_t read_index_q;

  assign read_issue = read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_index_q <= '0;
    end else begin
      read_valid_q <= grant_valid;
      if (grant_valid) begin
        read_index_q <= grant_index;
      end
    end
  end

  // Mailboxes
  logic [MailboxW-1:0] mailbox_rdata;

  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(MailboxW),
      .MACRO("fakeram7_64x256")
  ) u_mailbox (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .ce_i   (intake_write || read_issue),
      .we_i   (intake_write),
      .addr_i (read_issue ? read_index_q : intake_index),
      .wdata_i(MailboxW'(intake_rec_q)),
      .rdata_o(mailbox_rdata)
  );

  // Data stage
  logic   data_valid_q;
  index_t data_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_index_q <= '0;
    end else begin
      data_valid_q <= read_issue;
      if (read_issue) begin
        data_index_q <= read_index_q;
      end
    end
  end

  assign rec_current_o  = rec_current;
  assign intake_valid_o = intake_valid_q;
  assign intake_index_o = intake_index;
  assign pending_o      = pending_q;
  assign busy_o         = busy_q;
  assign grant_valid_o  = grant_valid;
  assign grant_index_o  = grant_index;
  assign read_valid_o   = read_valid_q;
  assign read_issue_o   = read_issue;
  assign read_index_o   = read_index_q;
  assign data_valid_o   = data_valid_q;
  assign data_index_o   = data_index_q;
  assign data_rec_o     = mailbox_rdata[RecW-1:0];

  // Reserved
  logic unused_mailbox;

  assign unused_mailbox = ^mailbox_rdata[MailboxW-1:RecW];

  // Assertions
`ifndef SYNTHESIS
  `define MSL_LOOP_INTAKE_CHECKS
`endif
`ifdef FORMAL
  `define MSL_LOOP_INTAKE_CHECKS
`endif

`ifdef MSL_LOOP_INTAKE_CHECKS
  logic record_kept;
  logic done_in_loop;

  assign record_kept = !(intake_valid_q && read_issue && rec_current);
  assign done_in_loop = busy_q[done_index_i] && !(read_valid_q && read_index_q == done_index_i)
      && !(data_valid_q && data_index_q == done_index_i);
`endif
  `undef MSL_LOOP_INTAKE_CHECKS

  `MSL_ASSERT(
      OneRecordPerChannel,
      rec_current |-> !pending_q[rec_index] && !busy_q[rec_index] && !(intake_valid_q && intake_index == rec_index),
      clk_i, rst_ni)
  `MSL_ASSERT(RecordChannelInRange, rec_valid_i |-> 32'(rec_i.chan) < NumChannels, clk_i, rst_ni)
  `MSL_ASSERT(RecordsApart, rec_valid_i |=> !rec_valid_i, clk_i, rst_ni)
  `MSL_ASSERT(HeldRecordKept, record_kept, clk_i, rst_ni)
  `MSL_ASSERT(GrantNotBusy, grant_valid |-> !busy_q[grant_index] && pending_q[grant_index], clk_i,
              rst_ni)
  `MSL_ASSERT(GrantWhileIdle, grant_valid |-> !read_valid_q, clk_i, rst_ni)
  `MSL_ASSERT(ReadHoldsBusy, read_valid_q |-> busy_q[read_index_q], clk_i, rst_ni)
  `MSL_ASSERT(DataHoldsBusy, data_valid_q |-> busy_q[data_index_q], clk_i, rst_ni)
  `MSL_ASSERT(PendingNotBusy, (pending_q & busy_q) == '0, clk_i, rst_ni)
  `MSL_ASSERT(DoneAfterData, done_valid_i |-> done_in_loop, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Cycles since the last read, saturating
  logic [GapW:0] since_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_read_q <= '1;
    end else if (read_issue) begin
      since_read_q <= '0;
    end else if (since_read_q != '1) begin
      since_read_q <= since_read_q + 1'b1;
    end
  end

  `MSL_ASSERT(ReadsApart, read_issue |-> 32'(since_read_q) >= GrantInterval - 1, clk_i, rst_ni)

  // Record to completion: intake, a cycle held behind a read, pending, the grant bound, read,
  // data, the datapath and the loop stage. The acknowledgement follows a cycle later.
  localparam int unsigned UpdateBound = GrantInterval * NumChannels + 6 + DatapathLatency;
  localparam int unsigned AgeW = $clog2(UpdateBound + 2);

  logic [NumChannels-1:0][AgeW-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (rec_current && rec_index == index_t'(c)) begin
          age_q[c] <= AgeW'(1);
        end else if (done_valid_i && done_index_i == index_t'(c)) begin
          age_q[c] <= '0;
        end else if ((age_q[c] != '0) && (age_q[c] <= AgeW'(UpdateBound))) begin
          age_q[c] <= age_q[c] + 1'b1;
        end
      end
    end
  end

  `MSL_ASSERT(UpdateInBound, done_valid_i |-> 32'(age_q[done_index_i]) <= UpdateBound, clk_i,
              rst_ni)
`endif

`ifdef FORMAL
  logic rec_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= rec_valid_i;
    end
  end

  // The record rule is the lane's, so the proof assumes it
  always_comb begin
    if (rst_ni) begin
      if (rec_valid_q) begin
        assume (!rec_valid_i);
      end
      assert (record_kept);
      if (done_valid_i) begin
        assert (done_in_loop);
      end
    end
  end
`endif

endmodule
