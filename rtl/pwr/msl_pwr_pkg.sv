// Power controller states, settings and register offsets
package msl_pwr_pkg;
  import msl_pkg::*;

  // Sequencer states, the encoding of PWR_STATUS.STATE
  typedef enum logic [1:0] {
    PwrOn    = 2'd0,
    PwrSleep = 2'd1,
    PwrOff   = 2'd2,
    PwrWake  = 2'd3
  } pwr_state_e;

  // Field widths of the settings
  localparam int unsigned OnBlocksW = 21;
  localparam int unsigned OffBlocksW = 21;
  localparam int unsigned WakeBlocksW = 8;
  localparam int unsigned GuardW = 32;

  // Reset values
  localparam logic [OnBlocksW-1:0] OnBlocksReset = OnBlocksW'(100);
  localparam logic [OffBlocksW-1:0] OffBlocksReset = OffBlocksW'(890);
  localparam logic [WakeBlocksW-1:0] WakeBlocksReset = WakeBlocksW'(10);
  localparam logic [GuardW-1:0] GuardReset = GuardW'(LatchLeadSamples);

  typedef struct packed {
    logic duty_enable;
    logic force_clocks;
    logic [OnBlocksW-1:0] on_blocks;
    logic [OffBlocksW-1:0] off_blocks;
    logic [WakeBlocksW-1:0] wake_blocks;
    logic [GuardW-1:0] guard;
  } pwr_cfg_t;

  // Cycles without a search or register access before the acquisition group sleeps
  localparam int unsigned AcqIdleCycles = 16;

  // Register offsets within the unit's page
  localparam logic [7:0] RegCtrl = 8'h00;
  localparam logic [7:0] RegOnBlocks = 8'h04;
  localparam logic [7:0] RegOffBlocks = 8'h08;
  localparam logic [7:0] RegStatus = 8'h0C;
  localparam logic [7:0] RegWakeBlocks = 8'h10;
  localparam logic [7:0] RegLatchGuard = 8'h14;
  localparam logic [7:0] RegOffBlock = 8'h18;
  localparam logic [7:0] RegWakeBlock = 8'h1C;
  localparam logic [7:0] RegCountBase = 8'h20;
  localparam logic [7:0] RegOnCount = 8'h58;
  localparam logic [7:0] RegOffCount = 8'h5C;
  localparam logic [7:0] RegCountUpperBase = 8'h60;

  // Counters 0 to 6 sit below PWR_ON_COUNT and the later ones from 0x60 on
  localparam int unsigned CountsBelowOn = 7;

  function automatic logic [7:0] count_offset(int unsigned u);
    if (u < CountsBelowOn) begin
      return RegCountBase + 8'(8 * u);
    end
    return RegCountUpperBase + 8'(8 * (u - CountsBelowOn));
  endfunction

  // PWR_CTRL bits
  localparam int unsigned CtrlDutyEnable = 0;
  localparam int unsigned CtrlForceClocks = 1;
  localparam int unsigned CtrlStatsClear = 2;

endpackage
