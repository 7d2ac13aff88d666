// Context store of the scheduler.
// The 512-bit contexts sit in two 64 x 256 RAMs behind one port, which serves in turn the
// answers of msl_sched_prop, the commit read, the write-back buffer, Init commands and the
// propagation reads. Write-backs wait in a one-entry buffer and Init commands in a command
// register until the port is free, and every access waits while the memories sleep or settle.
`include "msl_assert.svh"

module msl_sched_store
  import msl_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumChannels = msl_pkg::NumChannels
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  chip_t                          code_length_i,
    input  logic                           cmd_valid_i,
    output logic                           cmd_ready_o,
    input  sched_cmd_t                     cmd_i,
    input  logic                           cmd_hold_i,
    input  logic                           stream_break_i,
    input  logic                           break_i,
    input  logic                           propagate_i,
    input  block_t                         wake_block_i,
    input  logic                           armed_i,
    input  block_t                         switch_block_i,
    input  rs_scale_t                      scale_i,
    input  logic                           mem_sleep_i,
    input  logic                           awake_i,
    input  chan_state_e                    state_i             [NumChannels],
    input  gen_t                           gen_i               [NumChannels],
    input  block_t                         next_block_i        [NumChannels],
    input  logic         [NumChannels-1:0] woken_i,
    input  logic         [NumChannels-1:0] prop_busy_i,
    input  logic         [NumChannels-1:0] rescaled_i,
    input  logic         [NumChannels-1:0] loop_told_i,
    input  logic         [NumChannels-1:0] quiet_i,
    input  logic         [NumChannels-1:0] sleep_hold_i,
    input  logic         [NumChannels-1:0] rescale_hold_i,
    input  logic                           wb_accept_i,
    input  chan_t                          wb_chan_i,
    input  context_t                       wb_ctx_i,
    input  logic                           ram_read_i,
    input  chan_t                          pick_chan_i,
    output context_t                       ram_rdata_o,
    output logic                           wb_pending_o,
    output chan_t                          wb_pending_chan_o,
    output context_t                       wb_pending_ctx_o,
    output logic                           cmd_pending_o,
    output chan_t                          cmd_chan_o,
    output logic                           init_accept_o,
    output logic                           init_refuse_o,
    output logic                           init_has_epoch_o,
    output block_t                         init_block_o,
    output context_t                       init_ctx_o,
    output logic         [NumChannels-1:0] wake_skip_o,
    output logic                           prop_cand_any_o,
    output logic                           prop_read_o,
    output chan_t                          prop_sel_chan_o,
    output logic                           prop_req_valid_o,
    output logic                           prop_rsp_valid_o,
    output prop_rsp_t                      prop_rsp_o,
    output logic                           prop_write_wake_o,
    output logic                           prop_write_rescale_o,
    output logic                           prop_write_o,
    output logic                           rescale_valid_o,
    input  logic                           rescale_ready_i,
    output rescale_req_t                   rescale_o,
    output logic                           rescale_take_o,
    output logic                           pick_rescaled_late_o
);

  localparam int unsigned HalfW = ContextW / 2;
  localparam int unsigned BlockShift = $clog2(BlockSamples);
  localparam int unsigned PhaseW = ChipW + PhaseFracW;
  localparam int unsigned RamAddrW = $clog2(NumChannels);

  logic      ram_awake;
  logic      ram_we;
  chan_t     ram_addr;
  context_t  ram_wdata;
  context_t  ram_rdata;
  logic      ram_ce;
  logic      ram_write_wb;
  logic      prop_write;
  logic      prop_read;
  chan_t     prop_sel_chan;
  logic      prop_rsp_valid;
  prop_rsp_t prop_rsp;
  logic      wb_pending_q;
  chan_t     wb_pending_chan_q;
  context_t  wb_pending_ctx_q;
  // The power controller tells when the contexts have settled after a wake
  assign ram_awake = awake_i;

  // Command stage
  logic       cmd_pending_q;
  sched_cmd_t cmd_q;
  logic       cmd_apply;
  logic       init_accept;
  logic       init_refuse;
  logic       init_has_epoch;
  context_t   init_ctx;

  assign cmd_ready_o = !cmd_pending_q && ram_awake && !cmd_hold_i;
  assign cmd_apply = cmd_pending_q && ram_awake && !ram_read_i && !wb_pending_q && !prop_write;
  assign init_refuse = cmd_apply && (cmd_q.refuse
      || (state_i[cmd_q.chan] != ChIdle) || stream_break_i || break_i || armed_i);
  assign init_accept = cmd_apply && !init_refuse;
  assign init_ctx = context_init(cmd_q);

  // First block holds a boundary when the phase after 1024 samples reaches L chips
  always_comb begin
    logic [PhaseW:0] phase_end;
    logic [PhaseW:0] code_end;
    phase_end      = {1'b0, cmd_q.code_phase} + ((PhaseW + 1)'(cmd_q.code_inc) << BlockShift);
    code_end       = {1'b0, code_length_i, PhaseFracW'(0)};
    init_has_epoch = (phase_end >= code_end);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_pending_q <= 1'b0;
      cmd_q         <= '0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_pending_q <= 1'b1;
      cmd_q         <= cmd_i;
    end else if (cmd_apply) begin
      cmd_pending_q <= 1'b0;
    end
  end

  // Write-back buffer, drained whenever the pick leaves the RAM port free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_pending_q      <= 1'b0;
      wb_pending_chan_q <= '0;
      wb_pending_ctx_q  <= '0;
    end else if (wb_accept_i) begin
      wb_pending_q      <= 1'b1;
      wb_pending_chan_q <= wb_chan_i;
      wb_pending_ctx_q  <= wb_ctx_i;
    end else if (ram_write_wb) begin
      wb_pending_q <= 1'b0;
    end
  end

  // Propagation and rescale candidates
  // A sleeping channel already at or past the wake block needs no propagation.
  logic [NumChannels-1:0] prop_cand;
  logic [NumChannels-1:0] sleeping;

  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      block_t to_wake;
      logic   wake_due;
      logic   rescale_due;
      to_wake = wake_block_i - next_block_i[chan];
      wake_due = propagate_i && (state_i[chan] == ChSleeping) && !woken_i[chan]
          && !prop_busy_i[chan];
      rescale_due = rescale_hold_i[chan] && !sleep_hold_i[chan] && (state_i[chan] == ChActive)
          && quiet_i[chan] && !prop_busy_i[chan] && !rescaled_i[chan] && !loop_told_i[chan];
      wake_skip_o[chan] = wake_due && (to_wake[BlockW-1] || (to_wake == '0));
      prop_cand[chan] = (wake_due && !wake_skip_o[chan]) || rescale_due;
      sleeping[chan] = (state_i[chan] == ChSleeping);
    end
  end

  logic      prop_port_free;
  logic      prop_req_valid;
  logic      prop_req_ready;
  prop_req_t prop_req;

  assign prop_port_free = ram_awake && !ram_read_i && !ram_write_wb && !init_accept && !prop_write;

  msl_sched_prop_issue #(
      .NumChannels(NumChannels)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cand_i         (prop_cand),
      .sleeping_i     (sleeping),
      .gen_i          (gen_i),
      .next_block_i   (next_block_i),
      .wake_block_i   (wake_block_i),
      .switch_block_i (switch_block_i),
      .port_free_i    (prop_port_free),
      .read_o         (prop_read),
      .read_chan_o    (prop_sel_chan),
      .rdata_i        (ram_rdata),
      .req_valid_o    (prop_req_valid),
      .req_ready_i    (prop_req_ready),
      .req_o          (prop_req),
      .rescale_valid_o(rescale_valid_o),
      .rescale_ready_i(rescale_ready_i),
      .rescale_o      (rescale_o),
      .rescale_take_o (rescale_take_o),
      .pick_chan_i    (pick_chan_i),
      .pick_late_o    (pick_rescaled_late_o)
  );

  msl_sched_prop u_prop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (prop_req_valid),
      .req_ready_o  (prop_req_ready),
      .req_i        (prop_req),
      .code_length_i(code_length_i),
      .scale_i      (scale_i),
      .rsp_valid_o  (prop_rsp_valid),
      .rsp_o        (prop_rsp)
  );

  // Answers are written as they arrive. One of a channel stopped in the meantime is dropped,
  // and so is a wake whose wake block has moved since its read. That happens only to a channel
  // propagated in ON when the next interval is decided under it, and the channel then stays
  // asleep and is propagated again in the next WAKE.
  logic   prop_write_wake;
  logic   prop_write_rescale;
  block_t prop_wake_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_wake_block_q <= '0;
    end else if (prop_read) begin
      prop_wake_block_q <= wake_block_i;
    end
  end

  assign prop_write_wake = prop_rsp_valid && prop_busy_i[prop_rsp.chan]
      && (prop_rsp.gen == gen_i[prop_rsp.chan]) && (state_i[prop_rsp.chan] == ChSleeping)
      && (prop_wake_block_q == wake_block_i);
  assign prop_write_rescale = prop_rsp_valid && prop_busy_i[prop_rsp.chan]
      && (prop_rsp.gen == gen_i[prop_rsp.chan]) && (state_i[prop_rsp.chan] == ChActive);
  assign prop_write = prop_write_wake || prop_write_rescale;

  // Context RAM port: answers of msl_sched_prop, pick read, write-back, Init, propagation read
  assign ram_write_wb = wb_pending_q && ram_awake && !ram_read_i && !prop_write;
  assign ram_ce = prop_write || ram_read_i || ram_write_wb || init_accept || prop_read;
  assign ram_we = !(ram_read_i || prop_read);

  always_comb begin
    if (prop_write) begin
      ram_addr  = prop_rsp.chan;
      ram_wdata = prop_rsp.ctx;
    end else if (ram_read_i) begin
      ram_addr  = pick_chan_i;
      ram_wdata = init_ctx;
    end else if (ram_write_wb) begin
      ram_addr  = wb_pending_chan_q;
      ram_wdata = wb_pending_ctx_q;
    end else if (init_accept) begin
      ram_addr  = cmd_q.chan;
      ram_wdata = init_ctx;
    end else begin
      ram_addr  = prop_sel_chan;
      ram_wdata = init_ctx;
    end
  end

  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(HalfW),
      .MACRO("fakeram7_64x256")
  ) u_ctx_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr[RamAddrW-1:0]),
      .wdata_i(ram_wdata[HalfW-1:0]),
      .rdata_o(ram_rdata[HalfW-1:0])
  );

  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(HalfW),
      .MACRO("fakeram7_64x256")
  ) u_ctx_high (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr[RamAddrW-1:0]),
      .wdata_i(ram_wdata[ContextW-1:HalfW]),
      .rdata_o(ram_rdata[ContextW-1:HalfW])
  );

  assign ram_rdata_o          = ram_rdata;
  assign wb_pending_o         = wb_pending_q;
  assign wb_pending_chan_o    = wb_pending_chan_q;
  assign wb_pending_ctx_o     = wb_pending_ctx_q;
  assign cmd_pending_o        = cmd_pending_q;
  assign cmd_chan_o           = cmd_q.chan;
  assign init_accept_o        = init_accept;
  assign init_refuse_o        = init_refuse;
  assign init_has_epoch_o     = init_has_epoch;
  assign init_block_o         = cmd_q.start_block;
  assign init_ctx_o           = init_ctx;
  assign prop_cand_any_o      = (prop_cand != '0);
  assign prop_read_o          = prop_read;
  assign prop_sel_chan_o      = prop_sel_chan;
  assign prop_req_valid_o     = prop_req_valid;
  assign prop_rsp_valid_o     = prop_rsp_valid;
  assign prop_rsp_o           = prop_rsp;
  assign prop_write_wake_o    = prop_write_wake;
  assign prop_write_rescale_o = prop_write_rescale;
  assign prop_write_o         = prop_write;

  `MSL_ASSERT_HANDSHAKE(CmdHandshake, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni)
  `MSL_ASSERT(WriteBufferDrained, wb_accept_i |-> !wb_pending_q || ram_write_wb, clk_i, rst_ni)
  `MSL_ASSERT_ONEHOT0(RamPortOnce, {init_accept, ram_read_i, ram_write_wb, prop_write, prop_read},
                      clk_i, rst_ni)
  `MSL_ASSERT(RamAwake, ram_ce |-> ram_awake, clk_i, rst_ni)
  `MSL_ASSERT(PropAnswerExpected, prop_rsp_valid |-> prop_busy_i[prop_rsp.chan], clk_i, rst_ni)

endmodule
