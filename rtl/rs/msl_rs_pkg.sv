// Rate-switch constants and the types it shares with the front-end port and the measurement unit
package msl_rs_pkg;

  import msl_pkg::*;

  // Register offsets within 0x00C0-0x00FF
  localparam logic [7:0] RegRsCtrl = 8'hC0;
  localparam logic [7:0] RegRsRateK = 8'hC4;
  localparam logic [7:0] RegRsRatio = 8'hC8;
  localparam logic [7:0] RegRsPeriodInt = 8'hCC;
  localparam logic [7:0] RegRsPeriodFrac = 8'hD0;
  localparam logic [7:0] RegRsCoreRatio = 8'hD4;
  localparam logic [7:0] RegRsBlock = 8'hD8;
  localparam logic [7:0] RegRsDead = 8'hDC;
  localparam logic [7:0] RegRsIncScale = 8'hE0;
  localparam logic [7:0] RegRsCycles = 8'hE4;

  // RS_CTRL bits
  localparam int unsigned CtrlArm = 0;
  localparam int unsigned CtrlArmed = 1;
  localparam int unsigned CtrlDone = 2;
  localparam int unsigned CtrlCancelled = 3;
  localparam int unsigned CtrlStrobed = 4;

  // B is taken this many blocks past the writer's current block
  localparam int unsigned SwitchLead = 4;

  // The front-end port knows the switch block only relative to the first block of its stream,
  // modulo 2^RsTargetW blocks
  localparam int unsigned RsTargetW = 8;
  localparam int unsigned BlockSampleW = SampleInWordW + WordInBlockW;
  typedef logic [RsTargetW-1:0] rs_target_t;

  // Arm level and target block from the rate switch to the front-end port
  typedef struct packed {
    logic       arm;
    rs_target_t target;
  } rs_fe_arm_t;

  // Front-end events, Gray coded so that both edges pass one synchronizer
  typedef enum logic [1:0] {
    RsEventNone  = 2'b00,
    RsEventLast  = 2'b01,
    RsEventFirst = 2'b11
  } rs_event_e;

  // Rate switch to the measurement latch. RS_RATIO carries RsDeadShift fraction bits and the
  // dead interval RsDeadFracW, and the ratio's integer part sits RsRatioShift bits below the top.
  localparam int unsigned PeriodFracW = 16;
  localparam int unsigned RsDeadShift = 24;
  localparam int unsigned RsDeadFracW = 8;
  localparam int unsigned RsRatioShift = 8;

  typedef logic [PeriodFracW-1:0] period_frac_t;

  typedef struct packed {
    logic go;
    block_t block;
    logic [31:0] ratio;
    logic [RsDeadW-1:0] dead;
    logic [31:0] period_int;
    logic [PeriodFracW-1:0] period_frac;
  } rs_meas_t;

  // Rate switch and front-end port switch states
  typedef enum logic [2:0] {
    StIdle,
    StWaitOn,
    StWaitStream,
    StWaitLast,
    StTiming,
    StCompute,
    StGo
  } rs_state_e;

  typedef enum logic [1:0] {
    SwitchIdle,
    SwitchArmed,
    SwitchOld,
    SwitchDone
  } fe_switch_e;

endpackage
