// Register codes, fields and interrupt bits shared by the parts of the register file.
package tev_regs_pkg;

  localparam int unsigned DataWidth = 32;

  typedef logic [DataWidth-1:0] data_t;

  // FIELDS
  localparam int unsigned CtrlRunEn = 0;
  localparam int unsigned CtrlForceBusy = 1;
  localparam int unsigned CmdHaltClear = 0;
  localparam int unsigned CmdBuilderReset = 1;
  localparam int unsigned CmdCounterClear = 2;
  localparam int unsigned CmdRunClear = 3;
  localparam int unsigned CmdSnapshot = 4;
  localparam int unsigned ReservePageLsb = 16;

  // INTERRUPT BITS
  typedef enum int unsigned {
    IRQ_VIOLATION          = 0,
    IRQ_LINK_ERROR         = 1,
    IRQ_HALT               = 2,
    IRQ_BUILDER_RESET_DONE = 3,
    IRQ_LINK_RESET_DONE    = 4,
    IRQ_RUN_CLEAR_DONE     = 5,
    IRQ_LOG_OVERFLOW       = 6
  } irq_bit_e;

  localparam int unsigned NumIrqBits = 7;
  typedef logic [NumIrqBits-1:0] irq_bits_t;

  // REGISTER CODES
  typedef logic [5:0] reg_code_t;

  localparam reg_code_t RegNone = 6'd0;
  localparam reg_code_t RegId = 6'd1;
  localparam reg_code_t RegVersion = 6'd2;
  localparam reg_code_t RegCtrl = 6'd3;
  localparam reg_code_t RegCmd = 6'd4;
  localparam reg_code_t RegLinkReset = 6'd5;
  localparam reg_code_t RegLinkEn = 6'd6;
  localparam reg_code_t RegOrbitLen = 6'd7;
  localparam reg_code_t RegL1Window = 6'd8;
  localparam reg_code_t RegL1Timeout = 6'd9;
  localparam reg_code_t RegL2Window = 6'd10;
  localparam reg_code_t RegL2Timeout = 6'd11;
  localparam reg_code_t RegLinkTimeout = 6'd12;
  localparam reg_code_t RegReactionTime = 6'd13;
  localparam reg_code_t RegReserve = 6'd14;
  localparam reg_code_t RegHaltMask = 6'd15;
  localparam reg_code_t RegStatus = 6'd16;
  localparam reg_code_t RegSlots = 6'd17;
  localparam reg_code_t RegPages = 6'd18;
  localparam reg_code_t RegIrqStatus = 6'd19;
  localparam reg_code_t RegIrqEnable = 6'd20;
  localparam reg_code_t RegDtTotal = 6'd21;
  localparam reg_code_t RegDtCause = 6'd22;
  localparam reg_code_t RegRunCycles = 6'd23;
  localparam reg_code_t RegL0WhileBusy = 6'd24;
  localparam reg_code_t RegAcqLast = 6'd25;
  localparam reg_code_t RegAcqMax = 6'd26;
  localparam reg_code_t RegRdoLast = 6'd27;
  localparam reg_code_t RegRdoMax = 6'd28;
  localparam reg_code_t RegEventsRead = 6'd29;
  localparam reg_code_t RegEventsDiscarded = 6'd30;
  localparam reg_code_t RegSnapshot = 6'd31;
  localparam reg_code_t RegSnapStatus = 6'd32;
  localparam reg_code_t RegViolCount = 6'd33;
  localparam reg_code_t RegLinkCap = 6'd34;
  localparam reg_code_t RegBcOffset = 6'd35;
  localparam reg_code_t RegInjCtrl = 6'd36;
  localparam reg_code_t RegLinkErr = 6'd37;
  localparam reg_code_t RegLog = 6'd38;
  localparam reg_code_t RegPattern = 6'd39;

endpackage
