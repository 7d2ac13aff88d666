// Data-extraction registers behind the unit register port
`include "msl_assert.svh"

module msl_data_regs
  import msl_pkg::*;
  import msl_data_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     req_valid_i,
    input  unit_reg_req_t            req_i,
    output logic                     rsp_valid_o,
    output unit_reg_rsp_t            rsp_o,
    output data_cfg_t                cfg_o,
    // Bits completed and records handed on
    input  logic                     bit_valid_i,
    input  chan_t                    bit_chan_i,
    input  logic                     raw_bit_i,
    input  logic          [MagW-1:0] magnitude_i,
    input  logic                     nav_valid_i
);

  localparam int unsigned EnableBit = 0;
  localparam int unsigned MonValidBit = 31;
  localparam int unsigned MonRawBit = 24;
  localparam int unsigned MonChanLsb = 8;
  localparam int unsigned MarginLsb = 8;

  logic [UnitOffsetW-1:0] offset;
  logic                   write_ctrl;
  logic                   write_bit_sync;

  assign offset         = {req_i.addr[UnitOffsetW-1:2], 2'b00};
  assign write_ctrl     = req_valid_i && req_i.write && (offset == RegCtrl);
  assign write_bit_sync = req_valid_i && req_i.write && (offset == RegBitSync);

  // Settings
  data_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.enable   <= 1'b0;
      cfg_q.mon_chan <= '0;
      cfg_q.count    <= BitSyncReset[BinW-1:0];
      cfg_q.margin   <= BitSyncReset[MarginLsb+:BinW];
    end else begin
      if (write_ctrl) begin
        cfg_q.enable   <= req_i.wdata[EnableBit];
        cfg_q.mon_chan <= req_i.wdata[MonChanLsb+:ChanW];
      end
      if (write_bit_sync) begin
        cfg_q.count  <= req_i.wdata[BinW-1:0];
        cfg_q.margin <= req_i.wdata[MarginLsb+:BinW];
      end
    end
  end

  assign cfg_o = cfg_q;

  // Monitor and record count
  logic            mon_valid_q;
  logic            mon_raw_q;
  logic [MagW-1:0] mon_magnitude_q;
  logic [    31:0] nav_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_valid_q     <= 1'b0;
      mon_raw_q       <= 1'b0;
      mon_magnitude_q <= '0;
      nav_count_q     <= '0;
    end else begin
      if (write_ctrl) begin
        mon_valid_q     <= 1'b0;
        mon_raw_q       <= 1'b0;
        mon_magnitude_q <= '0;
      end else if (bit_valid_i && (bit_chan_i == cfg_q.mon_chan)) begin
        mon_valid_q     <= 1'b1;
        mon_raw_q       <= raw_bit_i;
        mon_magnitude_q <= magnitude_i;
      end
      if (nav_valid_i) begin
        nav_count_q <= nav_count_q + 1'b1;
      end
    end
  end

  // Response one cycle after the request
  logic [AxilDataW-1:0] rdata;
  logic                 error;

  always_comb begin
    rdata = '0;
    error = 1'b0;
    unique case (offset)
      RegCtrl: begin
        rdata[EnableBit]         = cfg_q.enable;
        rdata[MonChanLsb+:ChanW] = cfg_q.mon_chan;
      end
      RegBitSync: begin
        rdata[BinW-1:0]        = cfg_q.count;
        rdata[MarginLsb+:BinW] = cfg_q.margin;
      end
      RegMon: begin
        rdata[MonValidBit] = mon_valid_q;
        rdata[MonRawBit]   = mon_raw_q;
        rdata[MagW-1:0]    = mon_magnitude_q;
        error              = req_i.write;
      end
      RegNavCount: begin
        rdata = nav_count_q;
        error = req_i.write;
      end
      default: error = 1'b1;
    endcase
    if (error || req_i.write) begin
      rdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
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

  // Address bits outside the unit's window and 1:0 are decoded by the host
  logic unused_addr;

  assign unused_addr = ^{req_i.addr[AxilAddrW-1:UnitOffsetW], req_i.addr[1:0]};

  `MSL_ASSERT(InUnitRange, req_valid_i |-> reg_unit_of(req_i.addr) == UnitData, clk_i, rst_ni)
  `MSL_ASSERT(OneResponsePerRequest, rsp_valid_o == $past(req_valid_i), clk_i, rst_ni)

endmodule
