// APB4 access of the register file: decode, write check, read multiplexer, windows and response.
module tev_regs_access #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type apb_req_t = tev_pkg::apb_req_t,
    parameter type apb_rsp_t = tev_pkg::apb_rsp_t,
    parameter type win_req_t = tev_pkg::win_req_t,
    parameter type win_rsp_t = tev_pkg::win_rsp_t,
    localparam int unsigned LinkEvents = $bits(tev_pkg::link_ev_t),
    localparam int unsigned NumLinkCounters = Cfg.NumLinks * LinkEvents,
    localparam int unsigned NumRamCounters = NumLinkCounters + 32'(tev_pkg::VIOL_BAD_TYPE),
    localparam int unsigned NumWrapping = tev_pkg::NumBusyCauses + 5,
    localparam int unsigned CounterIndexWidth = $clog2(NumRamCounters + NumWrapping),
    localparam int unsigned CountWidth = 32,
    localparam int unsigned HalfWidth = 16
) (
    input logic clk,
    input logic rst_n,
    input apb_req_t apb_req,
    output apb_rsp_t apb_rsp,
    // register access
    output tev_regs_pkg::reg_code_t target,
    output tev_pkg::link_mask_t link_select,  // one-hot link of LINK_CAP, BC_OFFSET and INJ_CTRL
    output tev_regs_pkg::data_t write_data,
    output logic write_enable,  // the first access cycle of an accepted register write
    // counter RAM read in the setup phase
    output logic count_read,
    output logic [CounterIndexWidth-1:0] count_read_index,
    // register contents
    input tev_pkg::tev_ctl_t ctl,
    input tev_pkg::tev_stat_t stat,
    /* verilator lint_off UNUSEDSIGNAL */
    input tev_pkg::tev_rcv_t rcv,  // all but the counter clear
    input tev_pkg::tev_cmd_t cmd,  // forwarded requests, one-cycle pulses
    /* verilator lint_on UNUSEDSIGNAL */
    input tev_regs_pkg::irq_bits_t irq_status,
    input tev_regs_pkg::irq_bits_t irq_enable,
    input tev_pkg::tev_fsm_t snapshot_fsm,
    input logic snapshot_valid,
    input logic snapshot_frozen,
    input logic [HalfWidth-1:0] acq_last,
    input logic [HalfWidth-1:0] acq_max,
    input logic [HalfWidth-1:0] rdo_last,
    input logic [HalfWidth-1:0] rdo_max,
    input logic [CountWidth-1:0] count_read_value,
    // register windows
    output logic log_win_valid,
    output win_req_t log_win_req,
    input logic log_win_ready,
    input logic log_win_rsp_valid,
    input win_rsp_t log_win_rsp,
    output logic inj_win_valid,
    output win_req_t inj_win_req,
    input logic inj_win_ready,
    input logic inj_win_rsp_valid,
    input win_rsp_t inj_win_rsp
);

  import tev_pkg::*;
  import tev_regs_pkg::*;

  localparam int unsigned WordBytes = 4;
  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned FsmBits = $bits(tev_fsm_t);
  localparam int unsigned SnapshotWords = (FsmBits + DataWidth - 1) / DataWidth;
  localparam int unsigned SnapshotIndexWidth = $clog2(SnapshotWords);

  typedef logic [ApbAddrWidth-1:0] addr_t;
  typedef data_t [SnapshotWords-1:0] snapshot_t;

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

  function automatic logic in_window(addr_t addr, addr_t base, int unsigned words);
    return addr >= base && addr < base + addr_t'(WordBytes * words);
  endfunction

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
  decode_t setup_decode;
  offset_t offset;
  logic    write_q;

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

  // ACCESS PHASE DECODE
  // The per-link writes of the configuration part take their link from this decode,
  // so that synthesis builds the LINK_CAP, BC_OFFSET and INJ_CTRL reads on the same
  // selects. With the decode in the configuration part, the read multiplexer was
  // about 2,400 um2 larger in make synth TOP=tev_regs.
  link_id_t link_index;

  assign link_index = link_id_t'(offset);

  always_comb begin
    link_select = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      link_select[link] = link_index == link_id_t'(link);
    end
  end

  // SNAPSHOT
  snapshot_t snapshot;

  assign snapshot = snapshot_t'($bits(snapshot_t)'(snapshot_fsm));

  // READ MULTIPLEXER
  data_t status_word;
  data_t pages_word;
  data_t read_data;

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
  // is known here: it falls only after a request is done, and it rises only after a
  // forwarded request other than a halt clear. The decode cycle can be the cycle of
  // that request, in which rcv.busy is still low, so the request is added from
  // cmd. The lock uses RUN_EN of this and the previous cycle, because an L0
  // presented while RUN_EN was still set is taken in this cycle and clears RUN_IDLE
  // only in the next.
  logic run_en_previous;
  logic request_starts;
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

  assign request_starts = cmd.run_clear || cmd.builder_reset || |cmd.link_reset;
  assign recovery_busy_next = request_starts || (rcv.busy && !rcv.builder_reset_done
                           && !rcv.link_reset_done && !rcv.run_clear_done);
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
  logic       log_window;
  win_rsp_t   answer;
  win_req_t   window_req;

  assign access = apb_req.psel && apb_req.penable && ready;
  assign log_window = target == RegLog;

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


  // ASSERTIONS
  // Yosys reads only single-expression assertions, so these are left out of synthesis.
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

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
  else $error("tev_regs_access: access phase without a setup phase");

  assert property (setup |=> access)
  else $error("tev_regs_access: setup phase not followed by an access phase");

  assert property (access |-> $stable(request_fields))
  else $error("tev_regs_access: request changed between setup and access phase");

  assert property (apb_rsp.pslverr |-> access && apb_rsp.pready)
  else $error("tev_regs_access: PSLVERR outside the last cycle of an access phase");

  assert property (write_enable |-> access && apb_rsp.pready)
  else $error("tev_regs_access: register write outside the last cycle of its access phase");

  assert property (decode_load |=> rcv.busy == $past(recovery_busy_next))
  else $error("tev_regs_access: RECOVERY_BUSY of the access phase mispredicted");

  // RECOVERY_BUSY and RUN_CLEAR_ACTIVE are low in the request cycle, which no access
  // phase can meet
  assert property (|cmd |-> !access)
  else $error("tev_regs_access: access phase in the cycle of a recovery request");

  logic window_valid;

  assign window_valid = log_win_valid || inj_win_valid;

  assert property (window_valid |-> access && win_state == WIN_IDLE)
  else $error("tev_regs_access: window request outside an access phase or while one is open");

  assert property (window_valid && !window_taken |=> window_valid && $stable(window_req))
  else $error("tev_regs_access: window request withdrawn before it was taken");

  assert property (read_capture |=> access && apb_rsp.pready && !read_capture)
  else $error("tev_regs_access: register read not answered after one wait state");

  assert property (win_state == WIN_ANSWER |-> access && apb_rsp.pready)
  else $error("tev_regs_access: window answer without its access phase");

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

  assert property (!$stable(ctl & LockedFields) |-> $past(!ctl.run_en && stat.run_idle))
  else $error("tev_regs_access: locked register changed while running or not idle");
`endif

endmodule
