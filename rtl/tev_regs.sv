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
  localparam int unsigned CounterIndexWidth = $clog2(NumLinkCounters + 32'(VIOL_BAD_TYPE));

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
    value.page_reserve = 10'd96;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      value.cap[link] = 12'd1024;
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

  // SETUP PHASE
  // The address is decoded from the APB inputs in the setup phase and only the
  // register code and word offset are kept, so the access phase starts from a few
  // flops with a small load.
  decode_t setup_decode;
  reg_code_t    target;
  offset_t offset;
  data_t   write_data;
  logic    write_q;
  logic    full_strobe;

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

  // The link and violation counters live in a RAM, which is read in the setup phase,
  // so their reads have the timing of every other register.
  typedef logic [CounterIndexWidth-1:0] counter_index_t;

  logic           count_read;
  counter_index_t count_read_index;

  assign count_read = decode_load && !apb_req.pwrite
                   && (setup_decode.target == RegLinkErr || (setup_decode.target == RegViolCount
                   && setup_decode.offset != offset_t'(VIOL_NONE)
                   && setup_decode.offset <= offset_t'(VIOL_BAD_TYPE)));
  assign count_read_index = setup_decode.target == RegLinkErr
                          ? counter_index_t'(setup_decode.offset)
                          : counter_index_t'(NumLinkCounters + 32'(setup_decode.offset) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target      <= RegNone;
      offset      <= '0;
      write_data  <= '0;
      write_q     <= 1'b0;
      full_strobe <= 1'b0;
    end else if (decode_load) begin
      target      <= setup_decode.target;
      offset      <= setup_decode.offset;
      write_data  <= apb_req.pwdata;
      write_q     <= apb_req.pwrite;
      full_strobe <= apb_req.pstrb == 4'b1111;
    end
  end

  // COUNTERS
  logic                       violation;
  logic [     CountWidth-1:0] busy_cycles;
  logic [     CountWidth-1:0] cause_cycles     [NumBusyCauses];
  logic [     CountWidth-1:0] run_cycles;
  logic [     CountWidth-1:0] l0_while_busy;
  logic [     CountWidth-1:0] events_read;
  logic [     CountWidth-1:0] events_discarded;
  logic [      HalfWidth-1:0] acq_last;
  logic [      HalfWidth-1:0] acq_max;
  logic [      HalfWidth-1:0] rdo_last;
  logic [      HalfWidth-1:0] rdo_max;
  logic [SaturatingWidth-1:0] count_read_value;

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
      .busy_cycles     (busy_cycles),
      .cause_cycles    (cause_cycles),
      .run_cycles      (run_cycles),
      .l0_while_busy   (l0_while_busy),
      .events_read     (events_read),
      .events_discarded(events_discarded),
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
  logic      mapped;
  logic      read_only;
  logic      locked_register;
  logic      window_target;
  logic      log_window;

  assign link_index = link_id_t'(offset);
  assign mapped = target != RegNone;
  assign log_window = target == RegLog;
  assign window_target = target == RegLog || target == RegPattern;

  always_comb begin
    read_only = 1'b0;
    locked_register = 1'b0;
    case (target)
      RegOrbitLen, RegL1Window, RegL1Timeout, RegL2Window, RegL2Timeout,
      RegLinkTimeout, RegLinkCap, RegBcOffset:
      locked_register = 1'b1;
      RegCtrl, RegCmd, RegLinkReset, RegLinkEn, RegReactionTime, RegReserve,
      RegHaltMask, RegIrqStatus, RegIrqEnable, RegInjCtrl, RegPattern, RegNone:
      ;
      default: read_only = 1'b1;
    endcase
  end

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
      RegDtTotal: read_data = busy_cycles;
      RegDtCause: read_data = cause_cycles[offset[2:0]];
      RegRunCycles: read_data = run_cycles;
      RegL0WhileBusy: read_data = l0_while_busy;
      RegAcqLast: read_data = DataWidth'(acq_last);
      RegAcqMax: read_data = DataWidth'(acq_max);
      RegRdoLast: read_data = DataWidth'(rdo_last);
      RegRdoMax: read_data = DataWidth'(rdo_max);
      RegEventsRead: read_data = events_read;
      RegEventsDiscarded: read_data = events_discarded;
      RegSnapshot: read_data = snapshot[offset[SnapshotIndexWidth-1:0]];
      RegSnapStatus: read_data = DataWidth'({snapshot_frozen, snapshot_valid});
      RegViolCount: begin
        if (offset != offset_t'(VIOL_NONE) && offset <= offset_t'(VIOL_BAD_TYPE)) begin
          read_data = DataWidth'(count_read_value);
        end
      end
      RegLinkCap: read_data = DataWidth'(ctl.cap[link_index]);
      RegBcOffset: read_data = DataWidth'(ctl.bc_offset[link_index]);
      RegInjCtrl: read_data = DataWidth'(ctl.inj[link_index]);
      RegLinkErr: read_data = DataWidth'(count_read_value);
      default: read_data = '0;
    endcase
  end

  // RECOVERY REQUESTS
  logic carries_request;
  logic several_requests;
  logic request_refused;

  assign carries_request = (target == RegCmd && (write_data[CmdHaltClear]
                                               || write_data[CmdBuilderReset]
                                               || write_data[CmdRunClear]))
                        || (target == RegLinkReset && |write_data[NumLinks-1:0]);
  assign several_requests = target == RegCmd
                         && ((write_data[CmdHaltClear] && write_data[CmdBuilderReset])
                          || (write_data[CmdHaltClear] && write_data[CmdRunClear])
                          || (write_data[CmdBuilderReset] && write_data[CmdRunClear]));
  assign request_refused = (carries_request && rcv.busy) || several_requests;

  // ACCESS CHECK
  logic access;
  logic locked;
  logic cap_in_range;
  logic write_refused;
  logic slave_error;
  logic write_enable;

  assign access = apb_req.psel && apb_req.penable && ready;
  assign locked = ctl.run_en || !stat.run_idle;
  assign cap_in_range = write_data >= data_t'(1) && write_data <= data_t'(Cfg.MaxCapWords);
  assign write_refused = !full_strobe
                      || read_only
                      || (locked_register && locked)
                      || (target == RegLinkCap && !cap_in_range)
                      || request_refused;
  assign slave_error = !mapped || (write_q && write_refused);
  assign write_enable = access && write_q && !slave_error;

  // REGISTER WINDOWS
  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_WAIT,
    WIN_ANSWER
  } win_state_e;

  win_state_e win_state;
  logic       window_access;
  logic       window_request;
  logic       window_taken;
  logic       window_answer;
  logic       window_capture;
  win_rsp_t   answer;
  win_req_t   window_req;

  assign window_access = access && window_target && !slave_error;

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
  // Register reads take one wait state, in which the read multiplexer is registered.
  // The window answer goes through the same data flops, so PRDATA leaves a flop.
  logic  read_capture;
  logic  read_done;
  logic  answering;
  logic  answer_error;
  logic  transfer_ready;
  data_t response_data;

  assign read_capture = access && !write_q && !window_access && !read_done;
  assign answering = win_state == WIN_ANSWER;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done     <= 1'b0;
      response_data <= '0;
      answer_error  <= 1'b0;
    end else begin
      read_done <= read_capture;
      if (read_capture) begin
        response_data <= read_data;
      end else if (window_capture) begin
        response_data <= answer.rdata;
      end
      if (window_capture) begin
        answer_error <= answer.err;
      end
    end
  end

  assign transfer_ready = !read_capture && !(window_access && !answering);
  assign apb_rsp.prdata = response_data;
  assign apb_rsp.pready = ready && transfer_ready;
  assign apb_rsp.pslverr = access && apb_rsp.pready && (slave_error || (answering && answer_error));

  // CONFIGURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl <= CtlReset;
    end else if (write_enable) begin
      case (target)
        RegCtrl: begin
          ctl.run_en <= write_data[CtrlRunEn];
          ctl.force_busy <= write_data[CtrlForceBusy];
        end
        RegLinkEn: ctl.link_en[NumLinks-1:0] <= write_data[NumLinks-1:0];
        RegOrbitLen: ctl.orbit_len <= bc_cnt_t'(write_data);
        RegL1Window: begin
          ctl.l1_win_min <= write_data[TimeWidth-1:0];
          ctl.l1_win_max <= write_data[WindowMaxLsb+:TimeWidth];
        end
        RegL1Timeout: ctl.l1_timeout <= write_data[TimeWidth-1:0];
        RegL2Window: begin
          ctl.l2_win_min <= write_data[TimeWidth-1:0];
          ctl.l2_win_max <= write_data[WindowMaxLsb+:TimeWidth];
        end
        RegL2Timeout: ctl.l2_timeout <= write_data[TimeWidth-1:0];
        RegLinkTimeout: ctl.link_timeout <= write_data[TimeWidth-1:0];
        RegReactionTime: ctl.reaction_time <= write_data[TimeWidth-1:0];
        RegReserve: begin
          ctl.slot_reserve <= write_data[0+:SlotWidth+1];
          ctl.page_reserve <= write_data[ReservePageLsb+:PageCountWidth];
        end
        RegHaltMask: ctl.halt_mask <= write_data[NumViolCodes-1:0];
        RegLinkCap: ctl.cap[link_index] <= sec_len_t'(write_data);
        RegBcOffset: ctl.bc_offset[link_index] <= bc_cnt_t'(write_data);
        RegInjCtrl: ctl.inj[link_index] <= write_data[$bits(inj_ctl_t)-1:0];
        default: ;
      endcase
    end
  end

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_previous <= 1'b0;
      snapshot_valid  <= 1'b0;
      snapshot_fsm    <= '0;
    end else begin
      halted_previous <= stat.halted;
      if (halt_capture || snapshot_request) begin
        snapshot_valid <= 1'b1;
        snapshot_fsm   <= fsm;
      end
    end
  end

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

  assert property (apb_rsp.pslverr |-> access)
  else $error("tev_regs: PSLVERR outside an access phase");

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
