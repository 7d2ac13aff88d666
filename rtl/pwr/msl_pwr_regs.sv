// Power registers and statistics behind the unit register port
//
// Settings and status answer in the cycle after the request, on a clock that the request opens.
// Each enable counter runs on its own gate, opened by the enable it counts, so it adds one per
// edge. The core-cycle counter is a short free-running prescaler whose carry opens the gate of
// its upper part, and the block counts tick only when the writer's block changes.
`include "msl_assert.svh"

module msl_pwr_regs
  import msl_pkg::*;
  import msl_pwr_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             test_mode_i,
    input  logic                             req_valid_i,
    input  unit_reg_req_t                    req_i,
    output logic                             rsp_valid_o,
    output unit_reg_rsp_t                    rsp_o,
    output pwr_cfg_t                         cfg_o,
    output logic                             duty_set_o,
    input  pwr_state_e                       state_i,
    input  block_t                           off_block_i,
    input  block_t                           wake_block_i,
    input  logic          [NumPwrCounts-1:1] clk_en_i,
    input  logic                             fe_enable_i,
    input  block_t                           write_block_i
);

  localparam int unsigned HalfW = 32;
  localparam int unsigned PrescaleW = 4;
  localparam int unsigned UpperW = HalfW - PrescaleW;

  logic [UnitOffsetW-1:0] offset;
  logic                   write;
  logic                   read;
  logic                   write_ctrl;
  logic                   stats_clear;

  assign offset      = {req_i.addr[UnitOffsetW-1:2], 2'b00};
  assign write       = req_valid_i && req_i.write;
  assign read        = req_valid_i && !req_i.write;
  assign write_ctrl  = write && (offset == RegCtrl);
  assign stats_clear = write_ctrl && req_i.wdata[CtrlStatsClear];
  assign duty_set_o  = write_ctrl && req_i.wdata[CtrlDutyEnable] && !cfg_o.duty_enable;

  // Register clock
  // Open for the request and for the edge that ends the response
  pwr_cfg_t cfg_q;
  logic     reg_en;
  logic     reg_clk;

  assign reg_en = req_valid_i || rsp_valid_o || cfg_q.force_clocks || !rst_ni;

  msl_clock_gate u_reg_clock_gate (
      .clk_i      (clk_i),
      .en_i       (reg_en),
      .test_mode_i(test_mode_i),
      .clk_o      (reg_clk)
  );

  // Settings
  always_ff @(posedge reg_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.duty_enable  <= 1'b0;
      cfg_q.force_clocks <= 1'b0;
      cfg_q.on_blocks    <= OnBlocksReset;
      cfg_q.off_blocks   <= OffBlocksReset;
      cfg_q.wake_blocks  <= WakeBlocksReset;
      cfg_q.guard        <= GuardReset;
    end else if (write) begin
      unique case (offset)
        RegCtrl: begin
          cfg_q.duty_enable  <= req_i.wdata[CtrlDutyEnable];
          cfg_q.force_clocks <= req_i.wdata[CtrlForceClocks];
        end
        RegOnBlocks:   cfg_q.on_blocks <= req_i.wdata[OnBlocksW-1:0];
        RegOffBlocks:  cfg_q.off_blocks <= req_i.wdata[OffBlocksW-1:0];
        RegWakeBlocks: cfg_q.wake_blocks <= req_i.wdata[WakeBlocksW-1:0];
        RegLatchGuard: cfg_q.guard <= req_i.wdata[GuardW-1:0];
        default:       ;
      endcase
    end
  end

  assign cfg_o = cfg_q;

  // Enable counters
  // Counter u ticks on a gate that its enable opens, and a statistics clear opens every gate
  // once to zero them.
  logic [NumPwrCounts-1:0][HalfW-1:0] count_lo;
  logic [NumPwrCounts-1:0][HalfW-1:0] count_hi;
  logic [NumPwrCounts-1:0]            count_carry;
  logic [NumPwrCounts-1:1][HalfW-1:0] count_lo_q;
  logic [NumPwrCounts-1:1][HalfW-1:0] count_hi_q;
  logic [NumPwrCounts-1:1]            count_carry_q;
  logic [NumPwrCounts-1:1]            count_en;
  logic [NumPwrCounts-1:1]            count_clk;
  logic [NumPwrCounts-1:0]            read_lo;
  logic [NumPwrCounts-1:0]            read_hi;

  for (genvar u = 0; u < NumPwrCounts; u++) begin : gen_decode
    assign read_lo[u] = offset == count_offset(u);
    assign read_hi[u] = offset == (count_offset(u) + 8'd4);
  end

  for (genvar u = 1; u < NumPwrCounts; u++) begin : gen_count
    assign count_en[u] = clk_en_i[u] || stats_clear || !rst_ni;

    msl_clock_gate u_count_clock_gate (
        .clk_i      (clk_i),
        .en_i       (count_en[u]),
        .test_mode_i(test_mode_i),
        .clk_o      (count_clk[u])
    );

    always_ff @(posedge count_clk[u] or negedge rst_ni) begin
      if (!rst_ni) begin
        count_lo_q[u]    <= '0;
        count_hi_q[u]    <= '0;
        count_carry_q[u] <= 1'b0;
      end else if (stats_clear) begin
        count_lo_q[u]    <= '0;
        count_hi_q[u]    <= '0;
        count_carry_q[u] <= 1'b0;
      end else begin
        count_lo_q[u]    <= count_lo_q[u] + 1'b1;
        count_carry_q[u] <= count_lo_q[u] == '1;
        count_hi_q[u]    <= count_hi_q[u] + HalfW'(count_carry_q[u]);
      end
    end

    assign count_lo[u]    = count_lo_q[u];
    assign count_hi[u]    = count_hi_q[u];
    assign count_carry[u] = count_carry_q[u];
  end

  // Core cycles
  // Only the prescaler sees every edge. Its carry opens the upper part in the cycle it wraps, so
  // both change on the same edge and the count reads as one binary number.
  logic [PrescaleW-1:0] cycle_prescale_q;
  logic [   UpperW-1:0] cycle_upper_q;
  logic [    HalfW-1:0] cycle_hi_q;
  logic                 cycle_carry_q;
  logic                 cycle_en;
  logic                 cycle_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_prescale_q <= '0;
    end else if (stats_clear) begin
      cycle_prescale_q <= '0;
    end else begin
      cycle_prescale_q <= cycle_prescale_q + 1'b1;
    end
  end

  assign cycle_en = (cycle_prescale_q == '1) || stats_clear || !rst_ni;

  msl_clock_gate u_cycle_clock_gate (
      .clk_i      (clk_i),
      .en_i       (cycle_en),
      .test_mode_i(test_mode_i),
      .clk_o      (cycle_clk)
  );

  always_ff @(posedge cycle_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_upper_q <= '0;
      cycle_hi_q    <= '0;
      cycle_carry_q <= 1'b0;
    end else if (stats_clear) begin
      cycle_upper_q <= '0;
      cycle_hi_q    <= '0;
      cycle_carry_q <= 1'b0;
    end else begin
      cycle_upper_q <= cycle_upper_q + 1'b1;
      cycle_carry_q <= cycle_upper_q == '1;
      cycle_hi_q    <= cycle_hi_q + HalfW'(cycle_carry_q);
    end
  end

  assign count_lo[0]    = {cycle_upper_q, cycle_prescale_q};
  assign count_hi[0]    = cycle_hi_q;
  assign count_carry[0] = cycle_carry_q;

  // High halves captured by low reads
  logic [NumPwrCounts-1:0][HalfW-1:0] count_hi_seen_q;

  always_ff @(posedge reg_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_hi_seen_q <= '0;
    end else if (stats_clear) begin
      count_hi_seen_q <= '0;
    end else begin
      for (int u = 0; u < NumPwrCounts; u++) begin
        if (read && read_lo[u]) begin
          count_hi_seen_q[u] <= count_hi[u] + HalfW'(count_carry[u]);
        end
      end
    end
  end

  // Blocks started with the front end on and off
  // The gate opens at a block tick, so the block counts move only then
  block_t             block_last_q;
  logic               block_seen_q;
  logic               block_start;
  logic               block_en;
  logic               block_clk;
  logic   [HalfW-1:0] on_count_q;
  logic   [HalfW-1:0] off_count_q;

  assign block_start = block_seen_q && (write_block_i != block_last_q);
  assign block_en    = block_start || !block_seen_q || stats_clear || !rst_ni;

  msl_clock_gate u_block_clock_gate (
      .clk_i      (clk_i),
      .en_i       (block_en),
      .test_mode_i(test_mode_i),
      .clk_o      (block_clk)
  );

  always_ff @(posedge block_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      block_last_q <= '0;
      block_seen_q <= 1'b0;
      on_count_q   <= '0;
      off_count_q  <= '0;
    end else begin
      block_last_q <= write_block_i;
      block_seen_q <= 1'b1;
      if (stats_clear) begin
        on_count_q  <= '0;
        off_count_q <= '0;
      end else if (block_start && fe_enable_i) begin
        on_count_q <= on_count_q + 1'b1;
      end else if (block_start) begin
        off_count_q <= off_count_q + 1'b1;
      end
    end
  end

  // Read data and errors
  logic [AxilDataW-1:0] rdata;
  logic                 error;
  logic                 read_only;
  logic                 known;

  always_comb begin
    rdata     = '0;
    read_only = 1'b1;
    known     = 1'b1;
    unique case (offset)
      RegCtrl: begin
        rdata[CtrlDutyEnable]  = cfg_q.duty_enable;
        rdata[CtrlForceClocks] = cfg_q.force_clocks;
        read_only              = 1'b0;
      end
      RegOnBlocks: begin
        rdata     = AxilDataW'(cfg_q.on_blocks);
        read_only = 1'b0;
      end
      RegOffBlocks: begin
        rdata     = AxilDataW'(cfg_q.off_blocks);
        read_only = 1'b0;
      end
      RegWakeBlocks: begin
        rdata     = AxilDataW'(cfg_q.wake_blocks);
        read_only = 1'b0;
      end
      RegLatchGuard: begin
        rdata     = AxilDataW'(cfg_q.guard);
        read_only = 1'b0;
      end
      RegStatus:    rdata = AxilDataW'(state_i);
      RegOffBlock:  rdata = off_block_i;
      RegWakeBlock: rdata = wake_block_i;
      RegOnCount:   rdata = on_count_q;
      RegOffCount:  rdata = off_count_q;
      default: begin
        known = 1'b0;
        for (int u = 0; u < NumPwrCounts; u++) begin
          if (read_lo[u]) begin
            rdata = count_lo[u];
            known = 1'b1;
          end
          if (read_hi[u]) begin
            rdata = count_hi_seen_q[u];
            known = 1'b1;
          end
        end
      end
    endcase
    error = !known || (req_i.write && read_only);
    if (error || req_i.write) begin
      rdata = '0;
    end
  end

  always_ff @(posedge reg_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o       <= '0;
    end else begin
      rsp_valid_o <= req_valid_i;
      if (req_valid_i) begin
        rsp_o <= '{error: error, rdata: rdata};
      end
    end
  end

  // Address bits outside the page and 1:0 are decoded by the host
  logic unused_addr;

  assign unused_addr = ^{req_i.addr[AxilAddrW-1:UnitOffsetW], req_i.addr[1:0]};

  `MSL_ASSERT(InUnitRange, req_valid_i |-> reg_unit_of(req_i.addr) == UnitPower, clk_i, rst_ni)
  `MSL_ASSERT(OneResponsePerRequest, rsp_valid_o == $past(req_valid_i), clk_i, rst_ni)

  // A request and the response edge after it always find the register clock open
  `MSL_ASSERT(RegGateOpen, (req_valid_i || rsp_valid_o) |-> reg_en, clk_i, rst_ni)
  `MSL_ASSERT(CountGateOpen, clk_en_i == (clk_en_i & count_en), clk_i, rst_ni)
  `MSL_ASSERT(BlockGateOpen, (write_block_i != block_last_q) |-> block_en, clk_i, rst_ni)

endmodule
