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
  localparam int unsigned LinkErrShift = 5;  // 32 bytes per link in LINK_ERR
  localparam int unsigned NumLinks = Cfg.NumLinks;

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
  localparam data_t IdValue = 32'h5445_5642;
  localparam data_t VersionValue = 32'h0001_0000;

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
  logic [SaturatingWidth-1:0] viol_count       [ NumViolCodes];
  logic [SaturatingWidth-1:0] link_err         [     NumLinks] [LinkEvents];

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
      .viol_count      (viol_count),
      .link_err        (link_err)
  );

  // DECODE
  addr_t           address;
  data_t           write_data;
  logic      [2:0] cause_index;
  link_id_t        link_err_link;
  logic      [2:0] link_err_kind;
  link_id_t        link_index;  // LINK_CAP and BC_OFFSET
  irq_bits_t       irq_status;
  irq_bits_t       irq_enable;
  data_t           status_word;
  data_t           pages_word;
  data_t           read_data;
  logic            mapped;
  logic            read_only;
  logic            locked_register;
  logic            cap_register;
  logic            bc_offset_register;
  logic            inj_register;
  logic            log_window;
  logic            pattern_window;
  logic      [2:0] snapshot_index;

  // SNAPSHOT
  localparam int unsigned FsmBits = $bits(tev_fsm_t);
  localparam int unsigned SnapshotWords = (FsmBits + DataWidth - 1) / DataWidth;

  typedef data_t [SnapshotWords-1:0] snapshot_t;

  snapshot_t       snapshot;
  logic            snapshot_valid;
  logic            snapshot_frozen;

  // The transfer is held from its setup phase on, so the access phase decodes flops
  // and no path runs from the APB inputs to PRDATA, PREADY or PSLVERR.
  logic            write_q;
  logic      [3:0] strobe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address    <= '0;
      write_data <= '0;
      write_q    <= 1'b0;
      strobe_q   <= '0;
    end else if (apb_req.psel && !apb_req.penable) begin
      address    <= apb_req.paddr;
      write_data <= apb_req.pwdata;
      write_q    <= apb_req.pwrite;
      strobe_q   <= apb_req.pstrb;
    end
  end

  assign cause_index = 3'((address - AddrDtCause) >> 2);
  assign link_err_link = link_id_t'((address - AddrLinkErr) >> LinkErrShift);
  assign link_err_kind = 3'((address - AddrLinkErr) >> 2);
  assign link_index = address[2+:LinkIdWidth];
  assign snapshot_index = 3'((address - AddrSnapshot) >> 2);
  assign log_window = in_window(address, AddrLogWindow, LogWindowWords);
  assign pattern_window = in_window(address, AddrPatternWindow, PatternWindowWords);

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
    mapped = 1'b1;
    read_only = 1'b1;
    locked_register = 1'b0;
    cap_register = 1'b0;
    bc_offset_register = 1'b0;
    inj_register = 1'b0;
    if (address[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (log_window) begin
      // every register of the log window is read-only
    end else if (pattern_window) begin
      read_only = 1'b0;
    end else if (in_window(address, AddrSnapshot, SnapshotWords)) begin
      read_data = snapshot[snapshot_index];
    end else if (in_window(address, AddrInjCtrl, NumLinks)) begin
      read_only = 1'b0;
      inj_register = 1'b1;
      read_data = DataWidth'(ctl.inj[link_index]);
    end else if (in_window(address, AddrDtCause, NumBusyCauses)) begin
      read_data = cause_cycles[cause_index];
    end else if (in_window(address, AddrViolCount, NumViolCodes)) begin
      read_data = DataWidth'(viol_count[address[5:2]]);
    end else if (in_window(address, AddrLinkCap, NumLinks)) begin
      read_only = 1'b0;
      locked_register = 1'b1;
      cap_register = 1'b1;
      read_data = DataWidth'(ctl.cap[link_index]);
    end else if (in_window(address, AddrBcOffset, NumLinks)) begin
      read_only = 1'b0;
      locked_register = 1'b1;
      bc_offset_register = 1'b1;
      read_data = DataWidth'(ctl.bc_offset[link_index]);
    end else if (in_window(address, AddrLinkErr, NumLinks * LinkEvents)) begin
      read_data = DataWidth'(link_err[link_err_link][link_err_kind]);
    end else begin
      case (address)
        AddrId: read_data = IdValue;
        AddrVersion: read_data = VersionValue;
        AddrCtrl: begin
          read_only = 1'b0;
          read_data[CtrlRunEn] = ctl.run_en;
          read_data[CtrlForceBusy] = ctl.force_busy;
        end
        AddrCmd, AddrLinkReset: read_only = 1'b0;
        AddrLinkEn: begin
          read_only = 1'b0;
          read_data = DataWidth'(ctl.link_en);
        end
        AddrOrbitLen: begin
          read_only = 1'b0;
          locked_register = 1'b1;
          read_data = DataWidth'(ctl.orbit_len);
        end
        AddrL1Window: begin
          read_only = 1'b0;
          locked_register = 1'b1;
          read_data = {ctl.l1_win_max, ctl.l1_win_min};
        end
        AddrL1Timeout: begin
          read_only = 1'b0;
          locked_register = 1'b1;
          read_data = DataWidth'(ctl.l1_timeout);
        end
        AddrL2Window: begin
          read_only = 1'b0;
          locked_register = 1'b1;
          read_data = {ctl.l2_win_max, ctl.l2_win_min};
        end
        AddrL2Timeout: begin
          read_only = 1'b0;
          locked_register = 1'b1;
          read_data = DataWidth'(ctl.l2_timeout);
        end
        AddrLinkTimeout: begin
          read_only = 1'b0;
          locked_register = 1'b1;
          read_data = DataWidth'(ctl.link_timeout);
        end
        AddrReactionTime: begin
          read_only = 1'b0;
          read_data = DataWidth'(ctl.reaction_time);
        end
        AddrReserve: begin
          read_only = 1'b0;
          read_data[ReservePageLsb+:PageCountWidth] = ctl.page_reserve;
          read_data[0+:SlotWidth+1] = ctl.slot_reserve;
        end
        AddrHaltMask: begin
          read_only = 1'b0;
          read_data = DataWidth'(ctl.halt_mask);
        end
        AddrStatus: read_data = status_word;
        AddrSlots: read_data = DataWidth'(stat.free_slots);
        AddrPages: read_data = pages_word;
        AddrIrqStatus: begin
          read_only = 1'b0;
          read_data = DataWidth'(irq_status);
        end
        AddrIrqEnable: begin
          read_only = 1'b0;
          read_data = DataWidth'(irq_enable);
        end
        AddrDtTotal: read_data = busy_cycles;
        AddrRunCycles: read_data = run_cycles;
        AddrL0WhileBusy: read_data = l0_while_busy;
        AddrAcqLast: read_data = DataWidth'(acq_last);
        AddrAcqMax: read_data = DataWidth'(acq_max);
        AddrRdoLast: read_data = DataWidth'(rdo_last);
        AddrRdoMax: read_data = DataWidth'(rdo_max);
        AddrEventsRead: read_data = events_read;
        AddrEventsDiscarded: read_data = events_discarded;
        AddrSnapStatus: read_data = DataWidth'({snapshot_frozen, snapshot_valid});
        default: mapped = 1'b0;
      endcase
    end
  end

  // RECOVERY REQUESTS
  logic carries_request;
  logic several_requests;
  logic request_refused;

  assign carries_request = (address == AddrCmd && (write_data[CmdHaltClear]
                                                || write_data[CmdBuilderReset]
                                                || write_data[CmdRunClear]))
                        || (address == AddrLinkReset && |write_data[NumLinks-1:0]);
  assign several_requests = address == AddrCmd
                         && ((write_data[CmdHaltClear] && write_data[CmdBuilderReset])
                          || (write_data[CmdHaltClear] && write_data[CmdRunClear])
                          || (write_data[CmdBuilderReset] && write_data[CmdRunClear]));
  assign request_refused = (carries_request && rcv.busy) || several_requests;

  // ACCESS CHECK
  logic ready;
  logic access;
  logic locked;
  logic cap_in_range;
  logic write_refused;
  logic slave_error;
  logic write_enable;

  assign access = apb_req.psel && apb_req.penable;
  assign locked = ctl.run_en || !stat.run_idle;
  assign cap_in_range = write_data >= data_t'(1) && write_data <= data_t'(Cfg.MaxCapWords);
  assign write_refused = strobe_q != 4'b1111
                      || read_only
                      || (locked_register && locked)
                      || (cap_register && !cap_in_range)
                      || request_refused;
  assign slave_error = !mapped || (write_q && write_refused);
  assign write_enable = access && write_q && !slave_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
  end

  // REGISTER WINDOWS
  // The answer is registered before it goes to PRDATA, because the units answer from
  // their RAM outputs late in the cycle.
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
  win_rsp_t   answer;
  win_rsp_t   answer_held;
  win_req_t   window_req;

  assign window_access = access && (log_window || pattern_window) && !slave_error;

  // A pattern access waits out a run clear, which resets the injector under it.
  assign window_request = window_access && win_state == WIN_IDLE
                       && !(pattern_window && rcv.run_clear_active);

  always_comb begin
    window_req = '0;
    window_req.write = write_q;
    window_req.wdata = write_data;
    if (log_window) begin
      window_req.addr = WinAddrWidth'((address - AddrLogWindow) >> 2);
    end else begin
      window_req.addr = WinAddrWidth'((address - AddrPatternWindow) >> 2);
    end
  end

  assign log_win_valid = window_request && log_window;
  assign inj_win_valid = window_request && pattern_window;
  assign log_win_req = window_req;
  assign inj_win_req = window_req;
  assign window_taken = (log_win_valid && log_win_ready) || (inj_win_valid && inj_win_ready);
  assign window_answer = log_window ? log_win_rsp_valid : inj_win_rsp_valid;
  assign answer = log_window ? log_win_rsp : inj_win_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_state   <= WIN_IDLE;
      answer_held <= '0;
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
      if (window_answer && (window_taken || win_state == WIN_WAIT)) begin
        answer_held <= answer;
      end
    end
  end

  // APB RESPONSE
  // Outside the windows PREADY is low only in reset, so there is no wait state.
  logic answering;

  assign answering = win_state == WIN_ANSWER;
  assign apb_rsp.prdata = answering ? answer_held.rdata : read_data;
  assign apb_rsp.pready = ready && (!window_access || answering);
  assign apb_rsp.pslverr = access && (slave_error || (answering && answer_held.err));

  // CONFIGURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl <= CtlReset;
    end else if (write_enable) begin
      if (cap_register) begin
        ctl.cap[link_index] <= sec_len_t'(write_data);
      end
      if (bc_offset_register) begin
        ctl.bc_offset[link_index] <= bc_cnt_t'(write_data);
      end
      if (inj_register) begin
        ctl.inj[link_index] <= write_data[$bits(inj_ctl_t)-1:0];
      end
      case (address)
        AddrCtrl: begin
          ctl.run_en <= write_data[CtrlRunEn];
          ctl.force_busy <= write_data[CtrlForceBusy];
        end
        AddrLinkEn: ctl.link_en[NumLinks-1:0] <= write_data[NumLinks-1:0];
        AddrOrbitLen: ctl.orbit_len <= bc_cnt_t'(write_data);
        AddrL1Window: begin
          ctl.l1_win_min <= write_data[TimeWidth-1:0];
          ctl.l1_win_max <= write_data[WindowMaxLsb+:TimeWidth];
        end
        AddrL1Timeout: ctl.l1_timeout <= write_data[TimeWidth-1:0];
        AddrL2Window: begin
          ctl.l2_win_min <= write_data[TimeWidth-1:0];
          ctl.l2_win_max <= write_data[WindowMaxLsb+:TimeWidth];
        end
        AddrL2Timeout: ctl.l2_timeout <= write_data[TimeWidth-1:0];
        AddrLinkTimeout: ctl.link_timeout <= write_data[TimeWidth-1:0];
        AddrReactionTime: ctl.reaction_time <= write_data[TimeWidth-1:0];
        AddrReserve: begin
          ctl.slot_reserve <= write_data[0+:SlotWidth+1];
          ctl.page_reserve <= write_data[ReservePageLsb+:PageCountWidth];
        end
        AddrHaltMask: ctl.halt_mask <= write_data[NumViolCodes-1:0];
        default: ;
      endcase
    end
  end

  // COMMANDS
  logic command_write;
  logic link_reset_write;

  assign command_write = write_enable && address == AddrCmd;
  assign link_reset_write = write_enable && address == AddrLinkReset;
  assign counter_clear = (command_write && write_data[CmdCounterClear]) || rcv.counter_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd <= '0;
    end else begin
      cmd.run_clear <= command_write && write_data[CmdRunClear];
      cmd.halt_clear <= command_write && write_data[CmdHaltClear];
      cmd.builder_reset <= command_write && write_data[CmdBuilderReset];
      cmd.link_reset[NumLinks-1:0] <= link_reset_write ? write_data[NumLinks-1:0] : '0;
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

  assign irq_clear = (write_enable && address == AddrIrqStatus) ? write_data[NumIrqBits-1:0] : '0;
  assign irq_status_next = (irq_status & ~irq_clear) | irq_set;
  assign irq_enable_next = (write_enable && address == AddrIrqEnable)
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

  assert property (access |-> $past(setup) || $past(access && !apb_rsp.pready))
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
