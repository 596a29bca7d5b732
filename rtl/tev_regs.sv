// APB4 register file: configuration, commands, status, counters, snapshots and interrupt.
module tev_regs #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type apb_req_t = tev_pkg::apb_req_t,
    parameter type apb_rsp_t = tev_pkg::apb_rsp_t,
    parameter type log_t = tev_pkg::trig_log_t,
    parameter type win_req_t = tev_pkg::win_req_t,
    parameter type win_rsp_t = tev_pkg::win_rsp_t
) (
    input  logic               clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  apb_req_t           apb_req,
    output apb_rsp_t           apb_rsp,
    output tev_pkg::tev_ctl_t  ctl,
    output tev_pkg::tev_cmd_t  cmd,                              // one-cycle pulses
    input  tev_pkg::tev_rcv_t  rcv,
    input  tev_pkg::tev_stat_t stat,
    input  logic               log_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  log_t               log,                              // only the code is counted here
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               log_overflow,                     // the trigger log dropped an entry
    output logic               counter_clear,
    input  tev_pkg::tev_fsm_t  fsm,
    input  tev_pkg::link_ev_t  link_ev          [Cfg.NumLinks],
    input  tev_pkg::tev_evt_t  events,
    output logic               log_win_valid,
    output win_req_t           log_win_req,
    input  logic               log_win_ready,
    input  logic               log_win_rsp_valid,
    input  win_rsp_t           log_win_rsp,
    output logic               inj_win_valid,
    output win_req_t           inj_win_req,
    input  logic               inj_win_ready,
    input  logic               inj_win_rsp_valid,
    input  win_rsp_t           inj_win_rsp,
    output logic               irq
);

  import tev_pkg::*;

  localparam int unsigned DataWidth = 32;
  localparam int unsigned WordBytes = 4;
  localparam int unsigned CountWidth = 32;  // wrapping counters
  localparam int unsigned SaturatingWidth = 16;  // violation and link counters
  localparam int unsigned LinkEvents = $bits(link_ev_t);
  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumLinkCounters = NumLinks * LinkEvents;
  localparam int unsigned NumRamCounters = NumLinkCounters + 32'(VIOL_BAD_TYPE);
  localparam int unsigned NumWrapping = NumBusyCauses + 5;
  localparam int unsigned CounterIndexWidth = $clog2(NumRamCounters + NumWrapping);

  typedef logic [ApbAddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;

  // ADDRESS MAP
  localparam addr_t AddrId = 'h000;
  localparam addr_t AddrVersion = 'h004;
  localparam addr_t AddrCtrl = 'h008;
  localparam addr_t AddrCmd = 'h00C;
  localparam addr_t AddrLinkReset = 'h010;
  localparam addr_t AddrLinkEn = 'h014;
  localparam addr_t AddrOrbitLen = 'h018;
  localparam addr_t AddrL1Window = 'h01C;
  localparam addr_t AddrL1Timeout = 'h020;
  localparam addr_t AddrL2Window = 'h024;
  localparam addr_t AddrL2Timeout = 'h028;
  localparam addr_t AddrLinkTimeout = 'h02C;
  localparam addr_t AddrReactionTime = 'h030;
  localparam addr_t AddrReserve = 'h034;
  localparam addr_t AddrHaltMask = 'h038;
  localparam addr_t AddrStatus = 'h040;
  localparam addr_t AddrSlots = 'h044;
  localparam addr_t AddrPages = 'h048;
  localparam addr_t AddrIrqStatus = 'h04C;
  localparam addr_t AddrIrqEnable = 'h050;
  localparam addr_t AddrDtTotal = 'h060;
  localparam addr_t AddrDtCause = 'h064;  // one word per busy cause
  localparam addr_t AddrRunCycles = 'h078;
  localparam addr_t AddrL0WhileBusy = 'h07C;
  localparam addr_t AddrAcqLast = 'h080;
  localparam addr_t AddrAcqMax = 'h084;
  localparam addr_t AddrRdoLast = 'h088;
  localparam addr_t AddrRdoMax = 'h08C;
  localparam addr_t AddrEventsRead = 'h090;
  localparam addr_t AddrEventsDiscarded = 'h094;
  localparam addr_t AddrSnapshot = 'h0A0;
  localparam addr_t AddrSnapStatus = 'h0B4;
  localparam addr_t AddrViolCount = 'h100;
  localparam addr_t AddrLinkCap = 'h200;
  localparam addr_t AddrBcOffset = 'h240;
  localparam addr_t AddrInjCtrl = 'h280;
  localparam addr_t AddrLinkErr = 'h300;
  localparam addr_t AddrLogWindow = 'h2000;
  localparam addr_t AddrPatternWindow = 'h4000;
  localparam int unsigned LogWindowWords = 'h400;
  localparam int unsigned PatternWindowWords = 'hC00;

  // FIXED VALUES
  localparam data_t IdValue = 32'h5445_5642;  // ASCII TEVB
  localparam data_t VersionValue = 32'h0001_0000;  // version 1.0

  // FIELDS
  localparam int unsigned CtrlRunEn = 0;
  localparam int unsigned CtrlForceBusy = 1;
  localparam int unsigned CmdHaltClear = 0;
  localparam int unsigned CmdBuilderReset = 1;
  localparam int unsigned CmdCounterClear = 2;
  localparam int unsigned CmdRunClear = 3;
  localparam int unsigned CmdSnapshot = 4;
  localparam int unsigned WindowMaxLsb = 16;
  localparam int unsigned ReservePageLsb = 16;
  localparam int unsigned HalfWidth = 16;
  localparam int unsigned FsmBits = $bits(tev_fsm_t);
  localparam int unsigned SnapshotWords = (FsmBits + DataWidth - 1) / DataWidth;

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

  // RESET VALUES
  function automatic tev_ctl_t ctl_reset_value();
    tev_ctl_t value;
    value = '0;
    value.link_en = link_mask_t'((1 << NumLinks) - 1);
    value.orbit_len = 12'd3564;
    value.l1_win_max = 16'd400;
    value.l1_timeout = 16'd520;
    value.l2_win_max = 16'd1600;
    value.l2_timeout = 16'd4000;
    value.link_timeout = 16'd2000;
    value.reaction_time = 16'd40;
    value.slot_reserve = 4'd1;
    value.page_reserve = 10'd108;  // one claim of twelve links at the default cap
    for (int unsigned reset_link = 0; reset_link < NumLinks; reset_link++) begin
      value.cap[reset_link] = 12'd1024;
    end
    return value;
  endfunction

  localparam tev_ctl_t CtlReset = ctl_reset_value();

  function automatic logic in_window(addr_t addr, addr_t base, int unsigned words);
    return addr >= base && addr < base + addr_t'(WordBytes * words);
  endfunction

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

  typedef logic [WinAddrWidth-1:0] offset_t;  // words from the base of the register or window

  typedef struct packed {
    reg_code_t target;
    offset_t   offset;
  } decode_t;

  function automatic decode_t offset_in(reg_code_t code, addr_t addr, addr_t base);
    decode_t result;
    result.target = code;
    result.offset = offset_t'((addr - base) >> 2);
    return result;
  endfunction

  function automatic decode_t decode(addr_t addr);
    decode_t result;
    result = '{target: RegNone, offset: '0};
    if (addr[1:0] != 2'b00) begin
      result.target = RegNone;
    end else if (in_window(addr, AddrLogWindow, LogWindowWords)) begin
      result = offset_in(RegLog, addr, AddrLogWindow);
    end else if (in_window(addr, AddrPatternWindow, PatternWindowWords)) begin
      result = offset_in(RegPattern, addr, AddrPatternWindow);
    end else if (in_window(addr, AddrSnapshot, SnapshotWords)) begin
      result = offset_in(RegSnapshot, addr, AddrSnapshot);
    end else if (in_window(addr, AddrInjCtrl, NumLinks)) begin
      result = offset_in(RegInjCtrl, addr, AddrInjCtrl);
    end else if (in_window(addr, AddrDtCause, NumBusyCauses)) begin
      result = offset_in(RegDtCause, addr, AddrDtCause);
    end else if (in_window(addr, AddrViolCount, NumViolCodes)) begin
      result = offset_in(RegViolCount, addr, AddrViolCount);
    end else if (in_window(addr, AddrLinkCap, NumLinks)) begin
      result = offset_in(RegLinkCap, addr, AddrLinkCap);
    end else if (in_window(addr, AddrBcOffset, NumLinks)) begin
      result = offset_in(RegBcOffset, addr, AddrBcOffset);
    end else if (in_window(addr, AddrLinkErr, NumLinks * LinkEvents)) begin
      result = offset_in(RegLinkErr, addr, AddrLinkErr);
    end else begin
      case (addr)
        AddrId: result.target = RegId;
        AddrVersion: result.target = RegVersion;
        AddrCtrl: result.target = RegCtrl;
        AddrCmd: result.target = RegCmd;
        AddrLinkReset: result.target = RegLinkReset;
        AddrLinkEn: result.target = RegLinkEn;
        AddrOrbitLen: result.target = RegOrbitLen;
        AddrL1Window: result.target = RegL1Window;
        AddrL1Timeout: result.target = RegL1Timeout;
        AddrL2Window: result.target = RegL2Window;
        AddrL2Timeout: result.target = RegL2Timeout;
        AddrLinkTimeout: result.target = RegLinkTimeout;
        AddrReactionTime: result.target = RegReactionTime;
        AddrReserve: result.target = RegReserve;
        AddrHaltMask: result.target = RegHaltMask;
        AddrStatus: result.target = RegStatus;
        AddrSlots: result.target = RegSlots;
        AddrPages: result.target = RegPages;
        AddrIrqStatus: result.target = RegIrqStatus;
        AddrIrqEnable: result.target = RegIrqEnable;
        AddrDtTotal: result.target = RegDtTotal;
        AddrRunCycles: result.target = RegRunCycles;
        AddrL0WhileBusy: result.target = RegL0WhileBusy;
        AddrAcqLast: result.target = RegAcqLast;
        AddrAcqMax: result.target = RegAcqMax;
        AddrRdoLast: result.target = RegRdoLast;
        AddrRdoMax: result.target = RegRdoMax;
        AddrEventsRead: result.target = RegEventsRead;
        AddrEventsDiscarded: result.target = RegEventsDiscarded;
        AddrSnapStatus: result.target = RegSnapStatus;
        default: result.target = RegNone;
      endcase
    end
    return result;
  endfunction

  function automatic logic is_locked(reg_code_t code);
    return code inside {RegOrbitLen, RegL1Window, RegL1Timeout, RegL2Window, RegL2Timeout,
                        RegLinkTimeout, RegLinkCap, RegBcOffset};
  endfunction

  // Writable registers and windows, and RegNone, which is refused as unmapped
  function automatic logic is_read_only(reg_code_t code);
    return !(code inside {RegNone, RegCtrl, RegCmd, RegLinkReset, RegLinkEn, RegReactionTime,
                          RegReserve, RegHaltMask, RegIrqStatus, RegIrqEnable, RegInjCtrl,
                          RegPattern, RegOrbitLen, RegL1Window, RegL1Timeout, RegL2Window,
                          RegL2Timeout, RegLinkTimeout, RegLinkCap, RegBcOffset});
  endfunction

  // SETUP PHASE
  // The address is decoded from the APB inputs in the setup phase and only the
  // register code and word offset are kept, so the access phase starts from a few
  // flops with a small load. The refusal of a write is decided here as well, so
  // PREADY and PSLVERR of the access phase leave flops.
  decode_t   setup_decode;
  reg_code_t target;
  offset_t   offset;
  data_t     write_data;
  logic      write_q;

  assign setup_decode = decode(apb_req.paddr);

  // A transfer whose setup phase fell in reset is decoded in its first access cycle,
  // in which PREADY is still low, and then goes on as if that cycle were its setup.
  logic ready;
  logic decode_load;

  assign decode_load = apb_req.psel && (!apb_req.penable || !ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
  end

  // The link and violation counters and the upper halves of the 32-bit counters
  // live in a RAM, which is read in the setup phase, so their reads have the timing
  // of every other register. The 32-bit counters follow the link and violation
  // counters in the order of the busy causes, then DT_TOTAL, RUN_CYCLES,
  // L0_WHILE_BUSY, EVENTS_READ and EVENTS_DISCARDED.
  typedef logic [CounterIndexWidth-1:0] counter_index_t;

  logic           count_read;
  counter_index_t count_read_index;

  always_comb begin
    count_read = 1'b1;
    count_read_index = '0;
    case (setup_decode.target)
      RegLinkErr: count_read_index = counter_index_t'(setup_decode.offset);
      RegViolCount: begin
        count_read = setup_decode.offset != offset_t'(VIOL_NONE)
                  && setup_decode.offset <= offset_t'(VIOL_BAD_TYPE);
        count_read_index = counter_index_t'(NumLinkCounters + 32'(setup_decode.offset) - 1);
      end
      RegDtCause: count_read_index = counter_index_t'(NumRamCounters + 32'(setup_decode.offset));
      RegDtTotal: count_read_index = counter_index_t'(NumRamCounters + NumBusyCauses);
      RegRunCycles: count_read_index = counter_index_t'(NumRamCounters + NumBusyCauses + 1);
      RegL0WhileBusy: count_read_index = counter_index_t'(NumRamCounters + NumBusyCauses + 2);
      RegEventsRead: count_read_index = counter_index_t'(NumRamCounters + NumBusyCauses + 3);
      RegEventsDiscarded: begin
        count_read_index = counter_index_t'(NumRamCounters + NumBusyCauses + 4);
      end
      default: count_read = 1'b0;
    endcase
    count_read = count_read && decode_load && !apb_req.pwrite;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target     <= RegNone;
      offset     <= '0;
      write_data <= '0;
      write_q    <= 1'b0;
    end else if (decode_load) begin
      target     <= setup_decode.target;
      offset     <= setup_decode.offset;
      write_data <= apb_req.pwdata;
      write_q    <= apb_req.pwrite;
    end
  end

  // COUNTERS
  logic                  violation;
  logic [ HalfWidth-1:0] acq_last;
  logic [ HalfWidth-1:0] acq_max;
  logic [ HalfWidth-1:0] rdo_last;
  logic [ HalfWidth-1:0] rdo_max;
  logic [CountWidth-1:0] count_read_value;

  assign violation = log_valid && log.code != VIOL_NONE;

  tev_counters #(
      .Cfg            (Cfg),
      .CountWidth     (CountWidth),
      .SaturatingWidth(SaturatingWidth)
  ) u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (counter_clear),
      .run_en          (ctl.run_en),
      .busy            (stat.busy),
      .busy_causes     (stat.busy_causes),
      .viol_valid      (violation),
      .viol_code       (log.code),
      .link_ev         (link_ev),
      .events          (events),
      .acq_last        (acq_last),
      .acq_max         (acq_max),
      .rdo_last        (rdo_last),
      .rdo_max         (rdo_max),
      .count_read      (count_read),
      .count_read_index(count_read_index),
      .count_read_value(count_read_value)
  );

  // ACCESS PHASE DECODE
  link_id_t  link_index;  // LINK_CAP, BC_OFFSET and INJ_CTRL
  irq_bits_t irq_status;
  irq_bits_t irq_enable;
  data_t     status_word;
  data_t     pages_word;
  data_t     read_data;
  logic      log_window;

  assign link_index = link_id_t'(offset);
  assign log_window = target == RegLog;

  // SNAPSHOT
  localparam int unsigned SnapshotIndexWidth = $clog2(SnapshotWords);

  typedef data_t [SnapshotWords-1:0] snapshot_t;

  snapshot_t snapshot;
  logic      snapshot_valid;
  logic      snapshot_frozen;

  // READ MULTIPLEXER
  assign status_word = {
    4'h0,
    stat.link_reset_active,
    3'h0,
    rcv.busy,
    rcv.run_clear_active,
    stat.builder_reset_active,
    stat.builder_idle,
    stat.busy_causes,
    stat.busy,
    stat.halted,
    stat.run_idle,
    stat.fill_done
  };

  assign pages_word = {HalfWidth'($signed(stat.avail_pages)), HalfWidth'(stat.free_pages)};

  always_comb begin
    read_data = '0;
    case (target)
      RegId: read_data = IdValue;
      RegVersion: read_data = VersionValue;
      RegCtrl: begin
        read_data[CtrlRunEn] = ctl.run_en;
        read_data[CtrlForceBusy] = ctl.force_busy;
      end
      RegLinkEn: read_data = DataWidth'(ctl.link_en);
      RegOrbitLen: read_data = DataWidth'(ctl.orbit_len);
      RegL1Window: read_data = {ctl.l1_win_max, ctl.l1_win_min};
      RegL1Timeout: read_data = DataWidth'(ctl.l1_timeout);
      RegL2Window: read_data = {ctl.l2_win_max, ctl.l2_win_min};
      RegL2Timeout: read_data = DataWidth'(ctl.l2_timeout);
      RegLinkTimeout: read_data = DataWidth'(ctl.link_timeout);
      RegReactionTime: read_data = DataWidth'(ctl.reaction_time);
      RegReserve: begin
        read_data[ReservePageLsb+:PageCountWidth] = ctl.page_reserve;
        read_data[0+:SlotWidth+1] = ctl.slot_reserve;
      end
      RegHaltMask: read_data = DataWidth'(ctl.halt_mask);
      RegStatus: read_data = status_word;
      RegSlots: read_data = DataWidth'(stat.free_slots);
      RegPages: read_data = pages_word;
      RegIrqStatus: read_data = DataWidth'(irq_status);
      RegIrqEnable: read_data = DataWidth'(irq_enable);
      RegDtTotal, RegDtCause, RegRunCycles, RegL0WhileBusy, RegEventsRead, RegEventsDiscarded:
      read_data = count_read_value;
      RegAcqLast: read_data = DataWidth'(acq_last);
      RegAcqMax: read_data = DataWidth'(acq_max);
      RegRdoLast: read_data = DataWidth'(rdo_last);
      RegRdoMax: read_data = DataWidth'(rdo_max);
      RegSnapshot: read_data = snapshot[offset[SnapshotIndexWidth-1:0]];
      RegSnapStatus: read_data = DataWidth'({snapshot_frozen, snapshot_valid});
      RegViolCount: begin
        if (offset != offset_t'(VIOL_NONE) && offset <= offset_t'(VIOL_BAD_TYPE)) begin
          read_data = count_read_value;
        end
      end
      RegLinkCap: read_data = DataWidth'(ctl.cap[link_index]);
      RegBcOffset: read_data = DataWidth'(ctl.bc_offset[link_index]);
      RegInjCtrl: read_data = DataWidth'(ctl.inj[link_index]);
      RegLinkErr: read_data = count_read_value;
      default: read_data = '0;
    endcase
  end

  // WRITE CHECK
  // Judged in the decode cycle from the APB inputs. RECOVERY_BUSY of the next cycle
  // is known here: it falls only after a request is done or with a halt clear,
  // and it rises only with a request that the register file forwards, which cannot
  // come from the decode cycle. The lock uses RUN_EN of this and the previous
  // cycle, because an L0 presented while RUN_EN was still set is taken in this
  // cycle and clears RUN_IDLE only in the next.
  logic run_en_previous;
  logic recovery_busy_next;
  logic setup_carries_request;
  logic setup_several_requests;
  logic setup_locked;
  logic setup_cap_in_range;
  logic setup_window;
  logic setup_refused;
  logic setup_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_en_previous <= 1'b0;
    end else begin
      run_en_previous <= ctl.run_en;
    end
  end

  assign recovery_busy_next = rcv.busy && !cmd.halt_clear && !rcv.builder_reset_done
                           && !rcv.link_reset_done && !rcv.run_clear_done;
  assign setup_carries_request = (setup_decode.target == RegCmd
                               && (apb_req.pwdata[CmdHaltClear] || apb_req.pwdata[CmdBuilderReset]
                               || apb_req.pwdata[CmdRunClear]))
                              || (setup_decode.target == RegLinkReset
                               && |apb_req.pwdata[NumLinks-1:0]);
  assign setup_several_requests = setup_decode.target == RegCmd
      && ((apb_req.pwdata[CmdHaltClear] && apb_req.pwdata[CmdBuilderReset])
       || (apb_req.pwdata[CmdHaltClear] && apb_req.pwdata[CmdRunClear])
       || (apb_req.pwdata[CmdBuilderReset] && apb_req.pwdata[CmdRunClear]));
  assign setup_locked = ctl.run_en || run_en_previous || !stat.run_idle;
  assign setup_cap_in_range = apb_req.pwdata >= data_t'(1)
                           && apb_req.pwdata <= data_t'(Cfg.MaxCapWords);
  assign setup_window = setup_decode.target == RegLog || setup_decode.target == RegPattern;
  always_comb begin
    setup_refused = apb_req.pstrb != 4'b1111 || is_read_only(setup_decode.target);
    if (is_locked(setup_decode.target) && setup_locked) begin
      setup_refused = 1'b1;
    end
    if (setup_decode.target == RegLinkCap && !setup_cap_in_range) begin
      setup_refused = 1'b1;
    end
    if ((setup_carries_request && recovery_busy_next) || setup_several_requests) begin
      setup_refused = 1'b1;
    end
  end

  assign setup_error = setup_decode.target == RegNone || (apb_req.pwrite && setup_refused);

  // REGISTER WINDOWS
  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_WAIT,
    WIN_ANSWER
  } win_state_e;

  logic       access;
  logic       forward;  // the access goes to a window unit
  logic       error_q;  // the access is refused
  win_state_e win_state;
  logic       window_access;
  logic       window_request;
  logic       window_taken;
  logic       window_answer;
  logic       window_capture;
  win_rsp_t   answer;
  win_req_t   window_req;

  assign access = apb_req.psel && apb_req.penable && ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward <= 1'b0;
      error_q <= 1'b0;
    end else if (decode_load) begin
      forward <= setup_window && !setup_error;
      error_q <= setup_error;
    end
  end

  assign window_access = access && forward;

  // A pattern access waits out a run clear, which resets the injector under it.
  assign window_request = window_access && win_state == WIN_IDLE
                       && !(target == RegPattern && rcv.run_clear_active);

  assign window_req = '{write: write_q, addr: offset, wdata: write_data};
  assign log_win_valid = window_request && log_window;
  assign inj_win_valid = window_request && !log_window;
  assign log_win_req = window_req;
  assign inj_win_req = window_req;
  assign window_taken = (log_win_valid && log_win_ready) || (inj_win_valid && inj_win_ready);
  assign window_answer = log_window ? log_win_rsp_valid : inj_win_rsp_valid;
  assign answer = log_window ? log_win_rsp : inj_win_rsp;
  assign window_capture = window_answer && (window_taken || win_state == WIN_WAIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_state <= WIN_IDLE;
    end else begin
      case (win_state)
        WIN_IDLE: begin
          if (window_taken) begin
            win_state <= window_answer ? WIN_ANSWER : WIN_WAIT;
          end
        end
        WIN_WAIT: begin
          if (window_answer) begin
            win_state <= WIN_ANSWER;
          end
        end
        WIN_ANSWER: win_state <= WIN_IDLE;
        default: win_state <= WIN_IDLE;
      endcase
    end
  end

  // APB RESPONSE
  // PRDATA, PREADY and PSLVERR leave flops. PREADY is high outside wait states. A
  // register write is answered in its first access cycle from the decode cycle, a
  // register read in the cycle after, in which the read multiplexer is registered,
  // and a window access in the cycle after the unit answers.
  logic  respond;  // PREADY
  logic  respond_error;
  logic  respond_next;
  logic  read_capture;
  logic  write_enable;  // the first access cycle of an accepted register write
  logic  write_accept;
  data_t response_data;

  assign read_capture = access && !write_q && !forward && !respond;
  assign write_accept = decode_load && apb_req.pwrite && !setup_window && !setup_error;

  always_comb begin
    if (decode_load) begin
      respond_next = apb_req.pwrite && !(setup_window && !setup_error);
    end else if (access && !respond) begin
      respond_next = read_capture || window_capture;
    end else begin
      respond_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      respond       <= 1'b0;
      respond_error <= 1'b0;
      write_enable  <= 1'b0;
      response_data <= '0;
    end else begin
      respond <= respond_next;
      respond_error <= (decode_load && apb_req.pwrite && setup_error)
                    || (read_capture && error_q) || (window_capture && answer.err);
      write_enable <= write_accept;
      if (read_capture) begin
        response_data <= read_data;
      end else if (window_capture) begin
        response_data <= answer.rdata;
      end
    end
  end

  assign apb_rsp.prdata  = response_data;
  assign apb_rsp.pready  = respond;
  assign apb_rsp.pslverr = respond_error;

  // CONFIGURATION
  // Every register, and every link's LINK_CAP, BC_OFFSET and INJ_CTRL, is a group of
  // flops loaded through its own clock gate, which replaces an enable multiplexer
  // per bit. The enables come from flops. A group is a contiguous field range of
  // tev_ctl_t, found from a mask of its fields.
  localparam int unsigned NumScalarGroups = 11;
  localparam int unsigned NumGroups = NumScalarGroups + 3 * NumLinks;
  localparam int unsigned CtlBits = $bits(tev_ctl_t);

  function automatic tev_ctl_t group_mask(int unsigned group);
    tev_ctl_t mask;
    mask = '0;
    case (group)
      0: begin
        mask.run_en = '1;
        mask.force_busy = '1;
      end
      1:  mask.link_en = '1;
      2:  mask.orbit_len = '1;
      3: begin
        mask.l1_win_min = '1;
        mask.l1_win_max = '1;
      end
      4:  mask.l1_timeout = '1;
      5: begin
        mask.l2_win_min = '1;
        mask.l2_win_max = '1;
      end
      6:  mask.l2_timeout = '1;
      7:  mask.link_timeout = '1;
      8:  mask.reaction_time = '1;
      9: begin
        mask.slot_reserve = '1;
        mask.page_reserve = '1;
      end
      10: mask.halt_mask = '1;
      default: begin
        if (group < NumScalarGroups + NumLinks) begin
          mask.cap[group-NumScalarGroups] = '1;
        end else if (group < NumScalarGroups + 2 * NumLinks) begin
          mask.bc_offset[group-NumScalarGroups-NumLinks] = '1;
        end else begin
          mask.inj[group-NumScalarGroups-2*NumLinks] = '1;
        end
      end
    endcase
    return mask;
  endfunction

  function automatic int unsigned mask_lsb(tev_ctl_t mask);
    for (int unsigned bit_index = 0; bit_index < CtlBits; bit_index++) begin
      if (mask[bit_index]) begin
        return bit_index;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned mask_width(tev_ctl_t mask);
    int unsigned width;
    width = 0;
    for (int unsigned bit_index = 0; bit_index < CtlBits; bit_index++) begin
      width += 32'(mask[bit_index]);
    end
    return width;
  endfunction

  function automatic reg_code_t group_code(int unsigned group);
    reg_code_t codes[NumScalarGroups];
    codes = '{
        RegCtrl,
        RegLinkEn,
        RegOrbitLen,
        RegL1Window,
        RegL1Timeout,
        RegL2Window,
        RegL2Timeout,
        RegLinkTimeout,
        RegReactionTime,
        RegReserve,
        RegHaltMask
    };
    if (group < NumScalarGroups) begin
      return codes[group];
    end else if (group < NumScalarGroups + NumLinks) begin
      return RegLinkCap;
    end else if (group < NumScalarGroups + 2 * NumLinks) begin
      return RegBcOffset;
    end
    return RegInjCtrl;
  endfunction

  // Every field as the write data sets it
  tev_ctl_t ctl_written;

  always_comb begin
    ctl_written = '0;
    ctl_written.run_en = write_data[CtrlRunEn];
    ctl_written.force_busy = write_data[CtrlForceBusy];
    ctl_written.link_en[NumLinks-1:0] = write_data[NumLinks-1:0];
    ctl_written.orbit_len = bc_cnt_t'(write_data);
    ctl_written.l1_win_min = write_data[TimeWidth-1:0];
    ctl_written.l1_win_max = write_data[WindowMaxLsb+:TimeWidth];
    ctl_written.l1_timeout = write_data[TimeWidth-1:0];
    ctl_written.l2_win_min = write_data[TimeWidth-1:0];
    ctl_written.l2_win_max = write_data[WindowMaxLsb+:TimeWidth];
    ctl_written.l2_timeout = write_data[TimeWidth-1:0];
    ctl_written.link_timeout = write_data[TimeWidth-1:0];
    ctl_written.reaction_time = write_data[TimeWidth-1:0];
    ctl_written.slot_reserve = write_data[0+:SlotWidth+1];
    ctl_written.page_reserve = write_data[ReservePageLsb+:PageCountWidth];
    ctl_written.halt_mask = write_data[NumViolCodes-1:0];
    for (int unsigned link = 0; link < NumLinks; link++) begin
      ctl_written.cap[link] = sec_len_t'(write_data);
      ctl_written.bc_offset[link] = bc_cnt_t'(write_data);
      ctl_written.inj[link] = write_data[$bits(inj_ctl_t)-1:0];
    end
  end

  logic [CtlBits-1:0] ctl_bits;
  logic [CtlBits-1:0] ctl_written_bits;
  logic [CtlBits-1:0] ctl_reset_bits;

  assign ctl_written_bits = ctl_written;
  assign ctl_reset_bits   = CtlReset;

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    localparam tev_ctl_t Mask = group_mask(group);
    localparam int unsigned Lsb = mask_lsb(Mask);
    localparam int unsigned Width = mask_width(Mask);
    localparam int unsigned Link = (group < NumScalarGroups) ? 0 :
        (group - NumScalarGroups) % NumLinks;

    if (Mask != tev_ctl_t'(((CtlBits + 1)'(1) << Width) - 1) << Lsb) begin : g_split
      $error("tev_regs: register group %0d is not one field range", group);
    end

    logic load;

    assign load = write_enable && target == group_code(
        group
    ) && (group < NumScalarGroups || link_index == link_id_t'(Link));

`ifdef SYNTHESIS
    logic gated_clk;

    tev_clock_gate u_gate (
        .clk      (clk),
        .enable   (load),
        .gated_clk(gated_clk)
    );

    always_ff @(posedge gated_clk or negedge rst_n) begin
      if (!rst_n) begin
        ctl_bits[Lsb+:Width] <= ctl_reset_bits[Lsb+:Width];
      end else begin
        ctl_bits[Lsb+:Width] <= ctl_written_bits[Lsb+:Width];
      end
    end
`else
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctl_bits[Lsb+:Width] <= ctl_reset_bits[Lsb+:Width];
      end else if (load) begin
        ctl_bits[Lsb+:Width] <= ctl_written_bits[Lsb+:Width];
      end
    end
`endif
  end

  // Fields outside the groups (links past NumLinks) keep their reset values.
  function automatic tev_ctl_t all_groups();
    tev_ctl_t mask;
    mask = '0;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      mask = mask | group_mask(group);
    end
    return mask;
  endfunction

  localparam logic [CtlBits-1:0] Grouped = all_groups();

  assign ctl = (ctl_bits & Grouped) | (ctl_reset_bits & ~Grouped);

  // COMMANDS
  // The counter clear is registered once more, because it fans out to every counter
  // and log register. It acts in the cycle after the access phase.
  logic command_write;
  logic link_reset_write;
  logic clear_request;

  assign command_write = write_enable && target == RegCmd;
  assign link_reset_write = write_enable && target == RegLinkReset;
  assign counter_clear = clear_request || rcv.counter_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd <= '0;
      clear_request <= 1'b0;
    end else begin
      cmd.run_clear <= command_write && write_data[CmdRunClear];
      cmd.halt_clear <= command_write && write_data[CmdHaltClear];
      cmd.builder_reset <= command_write && write_data[CmdBuilderReset];
      cmd.link_reset[NumLinks-1:0] <= link_reset_write ? write_data[NumLinks-1:0] : '0;
      clear_request <= command_write && write_data[CmdCounterClear];
    end
  end

  // SNAPSHOT CAPTURE
  // The halt capture freezes the snapshot for as long as the halt lasts, and
  // halted_previous is that freeze.
  logic     halted_previous;
  logic     halt_capture;
  logic     snapshot_request;
  tev_fsm_t snapshot_fsm;

  assign halt_capture = stat.halted && !halted_previous;
  assign snapshot_request = command_write && write_data[CmdSnapshot] && !snapshot_frozen;
  assign snapshot_frozen = halted_previous;
  assign snapshot = snapshot_t'($bits(snapshot_t)'(snapshot_fsm));

  logic snapshot_load;

  assign snapshot_load = halt_capture || snapshot_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_previous <= 1'b0;
      snapshot_valid  <= 1'b0;
    end else begin
      halted_previous <= stat.halted;
      if (snapshot_load) begin
        snapshot_valid <= 1'b1;
      end
    end
  end

  // The 144 snapshot flops are loaded through a clock gate.
`ifdef SYNTHESIS
  logic snapshot_clk;

  tev_clock_gate u_snapshot_gate (
      .clk      (clk),
      .enable   (snapshot_load),
      .gated_clk(snapshot_clk)
  );

  always_ff @(posedge snapshot_clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_fsm <= '0;
    end else begin
      snapshot_fsm <= fsm;
    end
  end
`else
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_fsm <= '0;
    end else if (snapshot_load) begin
      snapshot_fsm <= fsm;
    end
  end
`endif

  // INTERRUPT SOURCES
  logic      [NumLinks-1:0] link_error;
  irq_bits_t                irq_set;

  // Section pulses are counted but are not errors.
  for (genvar link = 0; link < NumLinks; link++) begin : g_link_error
    assign link_error[link] = |(link_ev[link] & ~link_ev_t'(1 << LINK_EV_SECTION));
  end

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_VIOLATION] = violation;
    irq_set[IRQ_LINK_ERROR] = |link_error;
    irq_set[IRQ_HALT] = halt_capture;
    irq_set[IRQ_BUILDER_RESET_DONE] = rcv.builder_reset_done;
    irq_set[IRQ_LINK_RESET_DONE] = rcv.link_reset_done;
    irq_set[IRQ_RUN_CLEAR_DONE] = rcv.run_clear_done;
    irq_set[IRQ_LOG_OVERFLOW] = log_overflow;
  end

  // INTERRUPT
  // irq is computed from the next register values, so it changes in the same cycle
  // as IRQ_STATUS and IRQ_ENABLE and still leaves from a flop.
  irq_bits_t irq_status_next;
  irq_bits_t irq_enable_next;
  irq_bits_t irq_clear;

  assign irq_clear = (write_enable && target == RegIrqStatus) ? write_data[NumIrqBits-1:0] : '0;
  assign irq_status_next = (irq_status & ~irq_clear) | irq_set;
  assign irq_enable_next = (write_enable && target == RegIrqEnable)
                         ? write_data[NumIrqBits-1:0] : irq_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq <= |(irq_status_next & irq_enable_next);
    end
  end

  // ASSERTIONS
  // Yosys reads only single-expression assertions, so these are left out of synthesis.
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic tev_ctl_t locked_field_mask();
    tev_ctl_t mask;
    mask = '0;
    mask.orbit_len = '1;
    mask.l1_win_min = '1;
    mask.l1_win_max = '1;
    mask.l1_timeout = '1;
    mask.l2_win_min = '1;
    mask.l2_win_max = '1;
    mask.l2_timeout = '1;
    mask.link_timeout = '1;
    mask.cap = '1;
    mask.bc_offset = '1;
    return mask;
  endfunction

  localparam tev_ctl_t LockedFields = locked_field_mask();

  logic                      setup;
  logic [$bits(apb_req)-2:0] request_fields;  // every request field but PENABLE

  assign setup = apb_req.psel && !apb_req.penable;
  assign request_fields = {
    apb_req.psel, apb_req.pwrite, apb_req.paddr, apb_req.pwdata, apb_req.pstrb, apb_req.pprot
  };

  assert property (access |-> $past(
      setup
  ) || $past(
      apb_req.psel && apb_req.penable && !apb_rsp.pready
  ))
  else $error("tev_regs: access phase without a setup phase");

  assert property (setup |=> access)
  else $error("tev_regs: setup phase not followed by an access phase");

  assert property (access |-> $stable(request_fields))
  else $error("tev_regs: request changed between setup and access phase");

  assert property (apb_rsp.pslverr |-> access && apb_rsp.pready)
  else $error("tev_regs: PSLVERR outside the last cycle of an access phase");

  assert property (write_enable |-> access && apb_rsp.pready)
  else $error("tev_regs: register write outside the last cycle of its access phase");

  assert property (decode_load |=> rcv.busy == $past(recovery_busy_next))
  else $error("tev_regs: RECOVERY_BUSY of the access phase mispredicted");

  assert property (irq == |(irq_status & irq_enable))
  else $error("tev_regs: irq differs from IRQ_STATUS & IRQ_ENABLE");

  assert property (|cmd |=> !(|cmd))
  else $error("tev_regs: command longer than one cycle");

  assert property (!$stable(ctl & LockedFields) |-> $past(!ctl.run_en && stat.run_idle))
  else $error("tev_regs: locked register changed while running or not idle");

  logic window_valid;

  assign window_valid = log_win_valid || inj_win_valid;

  assert property (window_valid |-> access && win_state == WIN_IDLE)
  else $error("tev_regs: window request outside an access phase or while one is open");

  assert property (window_valid && !window_taken |=> window_valid && $stable(window_req))
  else $error("tev_regs: window request withdrawn before it was taken");

  assert property (read_capture |=> access && apb_rsp.pready && !read_capture)
  else $error("tev_regs: register read not answered after one wait state");

  assert property (win_state == WIN_ANSWER |-> access && apb_rsp.pready)
  else $error("tev_regs: window answer without its access phase");

  assert property ($onehot0({cmd.run_clear, cmd.halt_clear, cmd.builder_reset, |cmd.link_reset}))
  else $error("tev_regs: more than one recovery request forwarded");

  assert property ((cmd.run_clear || cmd.halt_clear || cmd.builder_reset || |cmd.link_reset)
                   |-> $past(
      !rcv.busy
  ))
  else $error("tev_regs: recovery request forwarded while another one runs");

  assert property (snapshot_frozen |=> $stable(snapshot_fsm) || $past(halt_capture))
  else $error("tev_regs: frozen snapshot changed");

  for (genvar link = 0; link < NumLinks; link++) begin : g_cap_check
    assert property (ctl.cap[link] != 0 && 32'(ctl.cap[link]) <= Cfg.MaxCapWords)
    else $error("tev_regs: cap of link %0d out of range", link);
  end
`endif

endmodule
