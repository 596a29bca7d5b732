module tb_regs;

  import tev_pkg::*;
  import tev_tb_report_pkg::*;

  localparam int unsigned NumLinks = TevCfgDefault.NumLinks;
  localparam int unsigned LinkEvents = 8;
  localparam int unsigned MapWords = 'h500 / 4;  // every listed register lies below
  localparam int unsigned SaturatingMax = 'hFFFF;

  // REGISTER MAP
  // Offsets, reset values and field masks are typed from the register table of the
  // specification. sw/tev_regs.h carries the same offsets.
  localparam logic [15:0] RegId = 'h000;
  localparam logic [15:0] RegVersion = 'h004;
  localparam logic [15:0] RegCtrl = 'h008;
  localparam logic [15:0] RegCmd = 'h00C;
  localparam logic [15:0] RegLinkReset = 'h010;
  localparam logic [15:0] RegLinkEn = 'h014;
  localparam logic [15:0] RegOrbitLen = 'h018;
  localparam logic [15:0] RegL1Window = 'h01C;
  localparam logic [15:0] RegL1Timeout = 'h020;
  localparam logic [15:0] RegL2Window = 'h024;
  localparam logic [15:0] RegL2Timeout = 'h028;
  localparam logic [15:0] RegLinkTimeout = 'h02C;
  localparam logic [15:0] RegReactionTime = 'h030;
  localparam logic [15:0] RegReserve = 'h034;
  localparam logic [15:0] RegHaltMask = 'h038;
  localparam logic [15:0] RegStatus = 'h040;
  localparam logic [15:0] RegSlots = 'h044;
  localparam logic [15:0] RegPages = 'h048;
  localparam logic [15:0] RegIrqStatus = 'h04C;
  localparam logic [15:0] RegIrqEnable = 'h050;
  localparam logic [15:0] RegDtTotal = 'h060;
  localparam logic [15:0] RegDtSlot = 'h064;
  localparam logic [15:0] RegDtRecovery = 'h074;
  localparam logic [15:0] RegRunCycles = 'h078;
  localparam logic [15:0] RegL0WhileBusy = 'h07C;
  localparam logic [15:0] RegAcqLast = 'h080;
  localparam logic [15:0] RegAcqMax = 'h084;
  localparam logic [15:0] RegRdoLast = 'h088;
  localparam logic [15:0] RegRdoMax = 'h08C;
  localparam logic [15:0] RegEventsRead = 'h090;
  localparam logic [15:0] RegEventsDiscarded = 'h094;
  localparam logic [15:0] RegSnapshot = 'h0A0;
  localparam logic [15:0] RegSnapStatus = 'h0B4;
  localparam logic [15:0] RegViolCount = 'h100;
  localparam logic [15:0] RegLinkCap = 'h200;
  localparam logic [15:0] RegBcOffset = 'h240;
  localparam logic [15:0] RegInjCtrl = 'h280;
  localparam logic [15:0] RegLinkErr = 'h300;
  localparam logic [15:0] LogWindow = 'h2000;
  localparam logic [15:0] LogWindowEnd = 'h3000;
  localparam logic [15:0] PatternWindow = 'h4000;
  localparam logic [15:0] PatternWindowEnd = 'h7000;

  localparam logic [31:0] CmdHaltClear = 'h1;
  localparam logic [31:0] CmdBuilderReset = 'h2;
  localparam logic [31:0] CmdCounterClear = 'h4;
  localparam logic [31:0] CmdRunClear = 'h8;
  localparam logic [31:0] CmdSnapshot = 'h10;
  localparam logic [31:0] CmdRequests = CmdHaltClear | CmdBuilderReset | CmdRunClear;
  localparam logic [31:0] StatusRecoveryBusy = 'h1000;

  localparam logic [31:0] IrqViolation = 'h01;
  localparam logic [31:0] IrqLinkError = 'h02;
  localparam logic [31:0] IrqHalt = 'h04;
  localparam logic [31:0] IrqBuilderResetDone = 'h08;
  localparam logic [31:0] IrqLinkResetDone = 'h10;
  localparam logic [31:0] IrqRunClearDone = 'h20;
  localparam logic [31:0] IrqLogOverflow = 'h40;
  localparam logic [31:0] IrqAll = 'h7F;

  typedef enum logic [2:0] {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C,
    ACCESS_LOCKED,
    ACCESS_WINDOW   // served by the trigger log or the pattern injector
  } access_e;

  typedef struct packed {
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;   // implemented bits
  } reg_spec_t;

  function automatic logic is_window(logic [15:0] addr);
    return (addr >= LogWindow && addr < LogWindowEnd)
        || (addr >= PatternWindow && addr < PatternWindowEnd);
  endfunction

  function automatic reg_spec_t spec(logic [15:0] addr);
    if (addr[1:0] != 2'b00) return '{ACCESS_NONE, 0, 0};
    if (is_window(addr)) return '{ACCESS_WINDOW, 0, '1};
    case (addr)
      RegId: return '{ACCESS_RO, 32'h5445_5642, 32'hFFFF_FFFF};
      RegVersion: return '{ACCESS_RO, 32'h0001_0000, 32'hFFFF_FFFF};
      RegCtrl: return '{ACCESS_RW, 0, 32'h0000_0003};
      RegCmd: return '{ACCESS_WO, 0, 32'h0000_001F};
      RegLinkReset: return '{ACCESS_WO, 0, 32'h0000_0FFF};
      RegLinkEn: return '{ACCESS_RW, 32'h0000_0FFF, 32'h0000_0FFF};
      RegOrbitLen: return '{ACCESS_LOCKED, 3564, 32'h0000_0FFF};
      RegL1Window: return '{ACCESS_LOCKED, 32'h0190_0000, 32'hFFFF_FFFF};
      RegL1Timeout: return '{ACCESS_LOCKED, 520, 32'h0000_FFFF};
      RegL2Window: return '{ACCESS_LOCKED, 32'h0640_0000, 32'hFFFF_FFFF};
      RegL2Timeout: return '{ACCESS_LOCKED, 4000, 32'h0000_FFFF};
      RegLinkTimeout: return '{ACCESS_LOCKED, 2000, 32'h0000_FFFF};
      RegReactionTime: return '{ACCESS_RW, 40, 32'h0000_FFFF};
      RegReserve: return '{ACCESS_RW, 32'h006C_0001, 32'h03FF_000F};
      RegHaltMask: return '{ACCESS_RW, 0, 32'h0000_FFFF};
      RegStatus: return '{ACCESS_RO, 0, 32'h0FFF_1FFF};
      RegSlots: return '{ACCESS_RO, 0, 32'h0000_000F};
      RegPages: return '{ACCESS_RO, 0, 32'hFFFF_03FF};
      RegIrqStatus: return '{ACCESS_W1C, 0, 32'h0000_007F};
      RegIrqEnable: return '{ACCESS_RW, 0, 32'h0000_007F};
      RegSnapshot + 16: return '{ACCESS_RO, 0, 32'h0000_FFFF};
      RegSnapStatus: return '{ACCESS_RO, 0, 32'h0000_0003};
      RegAcqLast, RegAcqMax, RegRdoLast, RegRdoMax: return '{ACCESS_RO, 0, 32'h0000_FFFF};
      default: begin
        if (addr >= RegDtTotal && addr <= RegEventsDiscarded) return '{ACCESS_RO, 0, 32'hFFFF_FFFF};
        if (addr >= RegSnapshot && addr < RegSnapshot + 16) return '{ACCESS_RO, 0, 32'hFFFF_FFFF};
        if (addr >= RegInjCtrl && addr < RegInjCtrl + 16'(NumLinks * 4))
          return '{ACCESS_RW, 0, 32'h000F_FFFF};
        if (addr >= RegViolCount && addr < RegViolCount + 16'(16 * 4))
          return '{ACCESS_RO, 0, 32'h0000_FFFF};
        if (addr >= RegLinkCap && addr < RegLinkCap + 16'(NumLinks * 4))
          return '{ACCESS_LOCKED, 1024, 32'h0000_0FFF};
        if (addr >= RegBcOffset && addr < RegBcOffset + 16'(NumLinks * 4))
          return '{ACCESS_LOCKED, 0, 32'h0000_0FFF};
        if (addr >= RegLinkErr && addr < RegLinkErr + 16'(NumLinks * 32))
          return '{ACCESS_RO, 0, 32'h0000_FFFF};
        return '{ACCESS_NONE, 0, 0};
      end
    endcase
  endfunction

  function automatic logic [31:0] mask_of(logic [15:0] addr);
    reg_spec_t entry = spec(addr);
    return entry.mask;
  endfunction

  function automatic logic is_link_cap(logic [15:0] addr);
    return addr >= RegLinkCap && addr < RegLinkCap + 16'(NumLinks * 4);
  endfunction

  // DESIGN
  logic            clk;
  logic            rst_n;
  tev_ctl_t        ctl;
  tev_cmd_t        cmd;
  tev_stat_t       stat;
  tev_rcv_t        rcv;
  logic            log_valid;
  trig_log_t       log_entry;
  logic            log_overflow;
  logic            counter_clear;
  tev_fsm_t        fsm;
  link_ev_t        link_ev                                                      [NumLinks];
  tev_evt_t        events;
  logic            irq;
  logic            log_win_valid;
  win_req_t        log_win_req;
  logic            log_win_ready;
  logic            log_win_rsp_valid;
  win_rsp_t        log_win_rsp;
  logic            inj_win_valid;
  win_req_t        inj_win_req;
  logic            inj_win_ready;
  logic            inj_win_rsp_valid;
  win_rsp_t        inj_win_rsp;

  logic            stimulus_random;  // background stimulus on the status inputs
  int unsigned     event_permille;
  longint unsigned cycle;

  tev_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_req          (u_apb.req),
      .apb_rsp          (u_apb.rsp),
      .ctl              (ctl),
      .cmd              (cmd),
      .rcv              (rcv),
      .stat             (stat),
      .log_valid        (log_valid),
      .log              (log_entry),
      .log_overflow     (log_overflow),
      .counter_clear    (counter_clear),
      .fsm              (fsm),
      .link_ev          (link_ev),
      .events           (events),
      .log_win_valid    (log_win_valid),
      .log_win_req      (log_win_req),
      .log_win_ready    (log_win_ready),
      .log_win_rsp_valid(log_win_rsp_valid),
      .log_win_rsp      (log_win_rsp),
      .inj_win_valid    (inj_win_valid),
      .inj_win_req      (inj_win_req),
      .inj_win_ready    (inj_win_ready),
      .inj_win_rsp_valid(inj_win_rsp_valid),
      .inj_win_rsp      (inj_win_rsp),
      .irq              (irq)
  );

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_apb u_apb (.clk(clk));

  tev_tb_watchdog #(.Cycles(3_000_000)) u_watchdog (.clk(clk));

  // MODEL
  logic [31:0] model_reg[MapWords];  // RW, locked and W1C values
  logic [31:0] model_dt_total;
  logic [31:0] model_dt_cause[5];
  logic [31:0] model_run_cycles;
  logic [31:0] model_l0_busy;
  logic [31:0] model_events_read;
  logic [31:0] model_events_discarded;
  logic [15:0] model_acq_last;
  logic [15:0] model_acq_max;
  logic [15:0] model_rdo_last;
  logic [15:0] model_rdo_max;
  logic [15:0] model_viol[16];
  logic [15:0] model_link[NumLinks][LinkEvents];
  tev_cmd_t model_cmd;
  logic model_ready;
  logic reset_applied;
  logic previous_halted;
  tev_fsm_t model_snapshot;
  logic model_snapshot_valid;
  logic model_read_waited;  // the wait state of a register read has passed
  logic [31:0] model_read_value;  // register value in the first access cycle
  logic model_clear_pending;  // CMD.COUNTER_CLEAR acts in the next cycle
  logic model_log_clear;  // the clear of the last cycle, to the trigger log
  logic model_run_en_before;  // CTRL.RUN_EN in the previous cycle
  logic decode_locked;  // lock of the open transfer, judged in its decode cycle

  function automatic logic [31:0] model_value(logic [15:0] addr);
    return model_reg[addr/4];
  endfunction

  // A write is judged in the cycle that decodes it (its setup phase): locked if
  // RUN_EN is set in that cycle or the one before, or RUN_IDLE is clear.
  function automatic logic model_locked();
    return decode_locked;
  endfunction

  function automatic logic is_log_window(logic [15:0] addr);
    return addr >= LogWindow && addr < LogWindowEnd;
  endfunction

  // A window access that the register file passes on to the unit
  function automatic logic window_forwarded(logic write, logic [15:0] addr, logic [3:0] strobe);
    reg_spec_t entry = spec(addr);
    return entry.access == ACCESS_WINDOW && !(write && (strobe != 4'b1111 || is_log_window(addr)));
  endfunction

  // Refusal of recovery requests, decided with RECOVERY_BUSY of the access cycle
  function automatic logic request_refused(logic [15:0] addr, logic [31:0] data);
    logic carries;
    logic several;
    carries = (addr == RegCmd && (data & CmdRequests) != 0)
           || (addr == RegLinkReset && data[NumLinks-1:0] != 0);
    several = addr == RegCmd && $countones(data & CmdRequests) > 1;
    return (carries && rcv.busy) || several;
  endfunction

  // A register read in its first access cycle, in which PREADY is low
  function automatic logic register_read_waiting();
    return u_apb.req.psel && u_apb.req.penable && model_ready && !u_apb.req.pwrite &&
        !window_forwarded(1'b0, u_apb.req.paddr, u_apb.req.pstrb) && !model_read_waited;
  endfunction

  function automatic logic model_error(logic write, logic [15:0] addr, logic [31:0] data,
                                       logic [3:0] strobe);
    reg_spec_t entry = spec(addr);
    if (entry.access == ACCESS_NONE) return 1'b1;
    if (entry.access == ACCESS_WINDOW) begin
      if (!window_forwarded(write, addr, strobe)) return 1'b1;
      return unit_error(addr);
    end
    if (!write) return 1'b0;
    if (strobe != 4'b1111) return 1'b1;
    if (entry.access == ACCESS_RO) return 1'b1;
    if (entry.access == ACCESS_LOCKED && model_locked()) return 1'b1;
    if (is_link_cap(addr) && (data < 1 || data > 2048)) return 1'b1;
    if (request_refused(addr, data)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] status_word();
    return {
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
  endfunction

  // Snapshot bits as the specification lays them out, fields placed one by one
  function automatic logic [159:0] snapshot_bits(tev_fsm_t value);
    logic [159:0] bits;
    bits = '0;
    for (int link = 0; link < NumLinks; link++) begin
      bits[4*link+:4] = value.link[link];
      bits[48+4*link+:4] = value.inject[link];
    end
    for (int slot = 0; slot < 8; slot++) bits[96+3*slot+:3] = value.slot[slot];
    bits[120+:4] = value.fetch;
    bits[124+:4] = value.lines;
    bits[128+:4] = value.pack;
    bits[132+:4] = value.rdo;
    bits[136+:4] = value.recovery;
    bits[140+:4] = value.alloc;
    return bits;
  endfunction

  function automatic logic [31:0] model_read(logic [15:0] addr);
    reg_spec_t entry = spec(addr);
    int unsigned offset;
    logic [159:0] bits;
    case (entry.access)
      ACCESS_RW, ACCESS_LOCKED, ACCESS_W1C: return model_value(addr);
      ACCESS_WO, ACCESS_NONE: return 0;
      ACCESS_WINDOW: return unit_read(addr);
      default: ;
    endcase
    if (addr == RegId || addr == RegVersion) return entry.reset;
    if (addr == RegStatus) return status_word();
    if (addr == RegSlots) return 32'(stat.free_slots);
    if (addr == RegPages)
      return {{5{stat.avail_pages[10]}}, stat.avail_pages, 6'h0, stat.free_pages};
    if (addr == RegDtTotal) return model_dt_total;
    if (addr >= RegDtSlot && addr <= RegDtRecovery) return model_dt_cause[(addr-RegDtSlot)/4];
    if (addr == RegRunCycles) return model_run_cycles;
    if (addr == RegL0WhileBusy) return model_l0_busy;
    if (addr == RegAcqLast) return 32'(model_acq_last);
    if (addr == RegAcqMax) return 32'(model_acq_max);
    if (addr == RegRdoLast) return 32'(model_rdo_last);
    if (addr == RegRdoMax) return 32'(model_rdo_max);
    if (addr == RegEventsRead) return model_events_read;
    if (addr == RegEventsDiscarded) return model_events_discarded;
    if (addr >= RegSnapshot && addr < RegSnapStatus) begin
      bits = model_snapshot_valid ? snapshot_bits(model_snapshot) : '0;
      return bits[32*((addr-RegSnapshot)/4)+:32];
    end
    if (addr == RegSnapStatus) return {30'h0, previous_halted, model_snapshot_valid};
    if (addr >= RegViolCount && addr < RegLinkCap) return 32'(model_viol[(addr-RegViolCount)/4]);
    offset = 32'(addr - RegLinkErr);
    return 32'(model_link[offset/32][(offset%32)/4]);
  endfunction

  function automatic tev_ctl_t model_ctl();
    tev_ctl_t value;
    logic [31:0] inj;
    value = '0;
    value.run_en = model_reg[RegCtrl/4][0];
    value.force_busy = model_reg[RegCtrl/4][1];
    value.link_en = model_reg[RegLinkEn/4][11:0];
    value.orbit_len = model_reg[RegOrbitLen/4][11:0];
    value.l1_win_min = model_reg[RegL1Window/4][15:0];
    value.l1_win_max = model_reg[RegL1Window/4][31:16];
    value.l1_timeout = model_reg[RegL1Timeout/4][15:0];
    value.l2_win_min = model_reg[RegL2Window/4][15:0];
    value.l2_win_max = model_reg[RegL2Window/4][31:16];
    value.l2_timeout = model_reg[RegL2Timeout/4][15:0];
    value.link_timeout = model_reg[RegLinkTimeout/4][15:0];
    value.reaction_time = model_reg[RegReactionTime/4][15:0];
    value.slot_reserve = model_reg[RegReserve/4][3:0];
    value.page_reserve = model_reg[RegReserve/4][25:16];
    value.halt_mask = model_reg[RegHaltMask/4][15:0];
    for (int link = 0; link < NumLinks; link++) begin
      value.cap[link] = model_reg[(RegLinkCap+16'(4*link))/4][11:0];
      value.bc_offset[link] = model_reg[(RegBcOffset+16'(4*link))/4][11:0];
      inj = model_reg[(RegInjCtrl+16'(4*link))/4];
      value.inj[link].self_test = inj[0];
      value.inj[link].drop_end = inj[1];
      value.inj[link].bad_header = inj[2];
      value.inj[link].code_err = inj[3];
      value.inj[link].idle = inj[7:4];
      value.inj[link].length = inj[19:8];
    end
    return value;
  endfunction

  function automatic logic [15:0] saturating_step(logic [15:0] count, logic increment);
    return (increment && count != 16'(SaturatingMax)) ? count + 1 : count;
  endfunction

  function automatic void model_counters_clear();
    model_dt_total = 0;
    model_dt_cause = '{default: 0};
    model_run_cycles = 0;
    model_l0_busy = 0;
    model_events_read = 0;
    model_events_discarded = 0;
    model_acq_last = 0;
    model_acq_max = 0;
    model_rdo_last = 0;
    model_rdo_max = 0;
    model_viol = '{default: 0};
    model_link = '{default: '{default: 0}};
  endfunction

  task automatic model_reset();
    reg_spec_t entry;
    for (int word = 0; word < MapWords; word++) begin
      entry = spec(16'(4 * word));
      model_reg[word] = entry.reset;
    end
    model_counters_clear();
    model_cmd = '0;
    model_ready = 1'b0;
    previous_halted = 1'b0;
    model_snapshot = '0;
    model_snapshot_valid = 1'b0;
    model_read_waited = 1'b0;
    model_read_value = '0;
    model_log_clear = 1'b0;
    model_clear_pending = 1'b0;
    model_run_en_before = 1'b0;
    decode_locked = 1'b0;
  endtask

  function automatic logic counted_code(logic [3:0] code);
    return code >= 1 && code <= 13;
  endfunction

  // One clock edge of the register file as the specification describes it.
  task automatic model_step();
    logic      [31:0] irq_clear;
    logic      [31:0] irq_set;
    logic             clear;
    logic             run_enabled;
    logic             link_error;
    logic             snapshot_request;
    tev_cmd_t         next_cmd;
    reg_spec_t        entry;
    logic             next_read_waited;
    logic             next_clear_pending;

    irq_clear = 0;
    clear = rcv.counter_clear || model_clear_pending;
    snapshot_request = 1'b0;
    next_cmd = '0;
    next_clear_pending = 1'b0;
    run_enabled = model_reg[RegCtrl/4][0];
    if (u_apb.req.psel && (!u_apb.req.penable || !model_ready)) begin
      decode_locked = run_enabled || model_run_en_before || !stat.run_idle;
    end

    // A register read returns the value of its first access cycle, which is this one
    // when its wait state has not passed yet.
    next_read_waited = 1'b0;
    if (register_read_waiting()) begin
      model_read_value = model_read(u_apb.req.paddr);
      next_read_waited = 1'b1;
    end

    // APB
    if (u_apb.req.psel && u_apb.req.penable && model_ready && u_apb.req.pwrite && !model_error(
            1'b1, u_apb.req.paddr, u_apb.req.pwdata, u_apb.req.pstrb
        )) begin
      entry = spec(u_apb.req.paddr);
      case (entry.access)
        ACCESS_RW, ACCESS_LOCKED: model_reg[u_apb.req.paddr/4] = u_apb.req.pwdata & entry.mask;
        ACCESS_W1C: irq_clear = u_apb.req.pwdata & entry.mask;
        ACCESS_WO: begin
          if (u_apb.req.paddr == RegCmd) begin
            next_cmd.halt_clear = u_apb.req.pwdata[0];
            next_cmd.builder_reset = u_apb.req.pwdata[1];
            next_cmd.run_clear = u_apb.req.pwdata[3];
            next_clear_pending = u_apb.req.pwdata[2];
            snapshot_request = u_apb.req.pwdata[4];
          end else begin
            next_cmd.link_reset = u_apb.req.pwdata[11:0];
          end
        end
        default: ;
      endcase
    end

    // COUNTERS
    if (clear) begin
      model_counters_clear();
    end else begin
      model_dt_total += 32'(stat.busy);
      for (int cause = 0; cause < 5; cause++) begin
        model_dt_cause[cause] += 32'(stat.busy_causes[cause]);
      end
      model_run_cycles += 32'(run_enabled);
      model_l0_busy += 32'(events.l0_busy);
      model_events_read += 32'(events.evt_read);
      model_events_discarded += 32'(events.evt_discarded);
      if (events.acq_done) begin
        model_acq_last = events.acq_cycles;
        if (events.acq_cycles > model_acq_max) model_acq_max = events.acq_cycles;
      end
      if (events.rdo_done) begin
        model_rdo_last = events.rdo_cycles;
        if (events.rdo_cycles > model_rdo_max) model_rdo_max = events.rdo_cycles;
      end
      if (log_valid && counted_code(log_entry.code)) begin
        model_viol[log_entry.code] = saturating_step(model_viol[log_entry.code], 1'b1);
      end
      for (int link = 0; link < NumLinks; link++) begin
        for (int kind = 0; kind < LinkEvents; kind++) begin
          model_link[link][kind] = saturating_step(model_link[link][kind], link_ev[link][kind]);
        end
      end
    end

    // SNAPSHOT
    // A halt captures once and freezes, and a request while frozen is ignored.
    if ((stat.halted && !previous_halted) || (snapshot_request && !previous_halted)) begin
      model_snapshot = fsm;
      model_snapshot_valid = 1'b1;
    end

    // INTERRUPT
    link_error = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      if (link_ev[link][7:1] != 0) link_error = 1'b1;
    end
    irq_set = 0;
    if (log_valid && log_entry.code != 0) irq_set |= IrqViolation;
    if (link_error) irq_set |= IrqLinkError;
    if (stat.halted && !previous_halted) irq_set |= IrqHalt;
    if (rcv.builder_reset_done) irq_set |= IrqBuilderResetDone;
    if (rcv.link_reset_done) irq_set |= IrqLinkResetDone;
    if (rcv.run_clear_done) irq_set |= IrqRunClearDone;
    if (log_overflow) irq_set |= IrqLogOverflow;
    model_reg[RegIrqStatus/4] = (model_value(RegIrqStatus) & ~irq_clear) | irq_set;

    previous_halted = stat.halted;
    model_cmd = next_cmd;
    model_ready = 1'b1;
    model_read_waited = next_read_waited;
    model_clear_pending = next_clear_pending;
    model_run_en_before = run_enabled;
    model_log_clear = clear;
  endtask

  // reset_applied stays clear until the first reset edge, because the initial
  // state of the design is random.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      reset_applied = 1'b1;
    end else begin
      model_step();
    end
  end

  // WINDOW RESPONDERS
  // Each window has its own memory and answers a taken request after a random
  // number of cycles. An address that the unit refuses follows a fixed rule.
  localparam int unsigned LogWords = 'h400;
  localparam int unsigned PatternWords = 'hC00;
  localparam logic [15:0] LogFirstUnmapped = 'h2834;

  logic        [31:0] log_memory                                               [    LogWords];
  logic        [15:0] pattern_memory                                           [PatternWords];
  logic               log_pending;
  logic               pattern_pending;
  int unsigned        log_delay;
  int unsigned        pattern_delay;
  win_req_t           log_taken;
  win_req_t           pattern_taken;
  int unsigned        ready_permille;
  logic               window_answered;  // the unit answered the open access
  logic               window_requested;  // the open access was taken by a unit
  int unsigned        window_requests;

  function automatic logic unit_error(logic [15:0] addr);
    if (is_log_window(addr)) return addr >= LogFirstUnmapped;
    return addr[13:10] == 4'd7 && addr[9:2] == 8'hFF;
  endfunction

  function automatic logic [31:0] unit_read(logic [15:0] addr);
    if (is_log_window(addr)) return log_memory[(addr-LogWindow)/4];
    return 32'(pattern_memory[(addr-PatternWindow)/4]);
  endfunction

  function automatic win_req_t expected_window_request();
    win_req_t request;
    request.write = u_apb.req.pwrite;
    request.wdata = u_apb.req.pwdata;
    request.addr = is_log_window(u_apb.req.paddr) ? 12'((u_apb.req.paddr - LogWindow) / 4) :
        12'((u_apb.req.paddr - PatternWindow) / 4);
    return request;
  endfunction

  // The log unit may also answer in the cycle in which it takes the request.
  logic        log_immediate;
  int unsigned immediate_permille;
  logic        log_late_valid;
  win_rsp_t    log_late_rsp;

  assign log_win_rsp_valid = log_late_valid || (log_win_valid && log_win_ready && log_immediate);
  assign log_win_rsp = log_late_valid ? log_late_rsp : '{
          rdata: log_memory[log_win_req.addr],
          err: unit_error(LogWindow + 16'(4 * log_win_req.addr))
      };

  always @(negedge clk) begin
    log_immediate = $urandom_range(999) < immediate_permille;
    log_win_ready = !log_pending && $urandom_range(999) < ready_permille;
    inj_win_ready = !pattern_pending && $urandom_range(999) < ready_permille;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_pending <= 1'b0;
      pattern_pending <= 1'b0;
      log_late_valid <= 1'b0;
      inj_win_rsp_valid <= 1'b0;
      window_answered <= 1'b0;
      window_requested <= 1'b0;
    end else begin
      log_late_valid <= 1'b0;
      inj_win_rsp_valid <= 1'b0;
      if (log_win_rsp_valid || inj_win_rsp_valid) window_answered <= 1'b1;
      if (u_apb.req.psel && u_apb.req.penable && u_apb.rsp.pready) begin
        window_answered  <= 1'b0;
        window_requested <= 1'b0;
      end

      // requests, checked against the APB transfer
      if (log_win_valid && inj_win_valid) fail("both windows requested");
      if ((log_win_valid && log_win_ready) || (inj_win_valid && inj_win_ready)) begin
        if (!(u_apb.req.psel && u_apb.req.penable) || !window_forwarded(
                u_apb.req.pwrite, u_apb.req.paddr, u_apb.req.pstrb
            ))
          fail("window request without a forwarded access");
        if (window_requested) fail("access forwarded twice");
        if (log_win_valid != is_log_window(u_apb.req.paddr)) fail("request on the wrong window");
        if ((log_win_valid ? log_win_req : inj_win_req) !== expected_window_request())
          fail($sformatf(
               "window request %h, expected %h",
               log_win_valid ? log_win_req : inj_win_req,
               expected_window_request()
               ));
        window_requested <= 1'b1;
        window_requests++;
      end
      if (inj_win_valid && rcv.run_clear_active) fail("pattern access during a run clear");

      // log window
      if (log_win_valid && log_win_ready && log_immediate) begin
        // answered in this cycle, see below
      end else if (log_win_valid && log_win_ready) begin
        log_pending <= 1'b1;
        log_taken   <= log_win_req;
        log_delay   <= $urandom_range(6);
      end else if (log_pending && log_delay > 0) begin
        log_delay <= log_delay - 1;
      end else if (log_pending) begin
        log_pending <= 1'b0;
        log_late_valid <= 1'b1;
        log_late_rsp.rdata <= log_memory[log_taken.addr];
        log_late_rsp.err <= unit_error(LogWindow + 16'(4 * log_taken.addr));
      end

      // pattern window
      if (inj_win_valid && inj_win_ready) begin
        pattern_pending <= 1'b1;
        pattern_taken   <= inj_win_req;
        pattern_delay   <= $urandom_range(6);
      end else if (pattern_pending && pattern_delay > 0) begin
        pattern_delay <= pattern_delay - 1;
      end else if (pattern_pending) begin
        pattern_pending   <= 1'b0;
        inj_win_rsp_valid <= 1'b1;
        inj_win_rsp.rdata <= 32'(pattern_memory[pattern_taken.addr]);
        inj_win_rsp.err   <= unit_error(PatternWindow + 16'(4 * pattern_taken.addr));
        if (pattern_taken.write && !unit_error(PatternWindow + 16'(4 * pattern_taken.addr))) begin
          pattern_memory[pattern_taken.addr] <= pattern_taken.wdata[15:0];
        end
      end
    end
  end

  // OUTPUT CHECKS
  always @(negedge clk) begin
    logic expected_irq;
    logic expected_ready;
    cycle++;
    expected_irq = |(model_value(RegIrqStatus) & model_value(RegIrqEnable));
    expected_ready = model_ready && !register_read_waiting() &&
        !(u_apb.req.psel && u_apb.req.penable &&
          window_forwarded(u_apb.req.pwrite, u_apb.req.paddr, u_apb.req.pstrb) && !window_answered);
    if (rst_n === 1'b1) begin
      if (u_apb.rsp.pready !== expected_ready) fail("PREADY differs from the model");
      if (irq !== expected_irq) fail($sformatf("irq %b, expected %b", irq, expected_irq));
      if (ctl !== model_ctl()) fail($sformatf("ctl %h, expected %h", ctl, model_ctl()));
      if (cmd !== model_cmd) fail($sformatf("cmd %h, expected %h", cmd, model_cmd));
    end else if (reset_applied === 1'b1 && $time > 0) begin
      check_in_reset();
    end
  end

  task automatic check_in_reset();
    if (u_apb.rsp.pready !== 1'b0) fail("PREADY high in reset");
    if (irq !== 1'b0) fail("irq high in reset");
    if (cmd !== '0) fail("command pulse in reset");
    if (ctl !== model_ctl()) fail("ctl not at its reset value in reset");
  endtask

  // APB MASTER
  // Reads carry random write data and every transfer a random PPROT.
  task automatic apb_setup(logic write, logic [15:0] addr, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] bus_data;
    logic [ 2:0] prot;
    bus_data = write ? data : $urandom;
    prot = 3'($urandom);
    u_apb.setup(write, addr, bus_data, strobe, prot);
  endtask

  // Every access phase is checked against the model here, at the sample point.
  always @(negedge clk) begin
    #4;
    if (rst_n && u_apb.req.psel && u_apb.req.penable && u_apb.rsp.pready) check_response();
    if (rst_n && counter_clear !== model_log_clear)
      fail($sformatf("counter_clear %b, expected %b", counter_clear, model_log_clear));
  end

  task automatic check_response();
    logic         expected_error;
    logic  [31:0] expected_data;
    string        access;
    access = $sformatf(
        "%s %h data %h strobe %b",
        u_apb.req.pwrite ? "write" : "read",
        u_apb.req.paddr,
        u_apb.req.pwdata,
        u_apb.req.pstrb
    );
    expected_error =
        model_error(u_apb.req.pwrite, u_apb.req.paddr, u_apb.req.pwdata, u_apb.req.pstrb);
    expected_data = window_forwarded(u_apb.req.pwrite, u_apb.req.paddr, u_apb.req.pstrb) ?
        model_read(u_apb.req.paddr) : model_read_value;
    if (u_apb.rsp.pslverr !== expected_error)
      fail($sformatf("%s: PSLVERR %b, expected %b", access, u_apb.rsp.pslverr, expected_error));
    if (!u_apb.req.pwrite && !expected_error && u_apb.rsp.prdata !== expected_data)
      fail($sformatf("%s: PRDATA %h, expected %h", access, u_apb.rsp.prdata, expected_data));
  endtask

  task automatic apb_transfer(logic write, logic [15:0] addr, logic [31:0] data, logic [3:0] strobe,
                              output logic [31:0] read_data, output logic error);
    @(negedge clk);
    apb_setup(write, addr, data, strobe);
    u_apb.finish(read_data, error);
  endtask

  task automatic write_expect(logic [15:0] addr, logic [31:0] data, logic expected_error,
                              logic [3:0] strobe = 4'b1111);
    logic [31:0] read_data;
    logic        error;
    apb_transfer(1'b1, addr, data, strobe, read_data, error);
    if (error !== expected_error)
      fail($sformatf("write %h data %h: PSLVERR %b, expected %b", addr, data, error, expected_error
           ));
  endtask

  task automatic read_expect(logic [15:0] addr, logic [31:0] expected);
    logic [31:0] read_data;
    logic        error;
    apb_transfer(1'b0, addr, 0, 4'b0000, read_data, error);
    if (error !== 1'b0) fail($sformatf("read %h: PSLVERR", addr));
    if (read_data !== expected)
      fail($sformatf("read %h: %h, expected %h", addr, read_data, expected));
  endtask

  task automatic read_error(logic [15:0] addr);
    logic [31:0] read_data;
    logic        error;
    apb_transfer(1'b0, addr, 0, 4'b0000, read_data, error);
    if (error !== 1'b1) fail($sformatf("read %h: no PSLVERR", addr));
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // STIMULUS
  logic     rcv_running;  // a recovery request runs
  tev_cmd_t rcv_cmd_before;

  task automatic quiet_inputs();
    stat = '0;
    stat.run_idle = 1'b1;
    rcv = '0;
    rcv_running = 1'b0;
    rcv_cmd_before = '0;
    log_valid = 1'b0;
    log_entry = '0;
    log_overflow = 1'b0;
    link_ev = '{default: '0};
    events = '0;
  endtask

  function automatic tev_fsm_t random_fsm();
    return tev_fsm_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  function automatic logic chance_permille(int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  task automatic random_inputs();
    int unsigned chosen;
    logic        run_clear_may_toggle;
    log_valid = chance_permille(event_permille);
    log_entry = trig_log_t'({$urandom, $urandom});
    log_overflow = chance_permille(event_permille / 8);
    fsm = random_fsm();
    // rcv.busy rises in the cycle after a request that the register file forwards,
    // other than a halt clear, and falls in the cycle after a done pulse, as in the
    // recovery controller, which drives it from its state alone.
    rcv_running = (rcv_running && !(rcv.builder_reset_done || rcv.link_reset_done ||
                                    rcv.run_clear_done)) || rcv_cmd_before.run_clear ||
        rcv_cmd_before.builder_reset || rcv_cmd_before.link_reset != '0;
    rcv.busy = rcv_running;
    rcv_cmd_before = cmd;
    // A run clear starts in the cycle after the request, at the earliest the first
    // access cycle of the next transfer, in which the gate acts as if it had risen in
    // the setup phase.
    run_clear_may_toggle = rcv.run_clear_active || !(u_apb.req.psel && u_apb.req.penable);
    if (chance_permille(50) && run_clear_may_toggle) begin
      rcv.run_clear_active = !rcv.run_clear_active;
    end
    rcv.builder_reset_done = rcv_running && chance_permille(event_permille / 4);
    rcv.link_reset_done = rcv_running && !rcv.builder_reset_done &&
        chance_permille(event_permille / 4);
    rcv.run_clear_done = rcv_running && !rcv.builder_reset_done && !rcv.link_reset_done &&
        chance_permille(event_permille / 4);
    rcv.counter_clear = chance_permille(5);
    for (int link = 0; link < NumLinks; link++) begin
      for (int kind = 0; kind < LinkEvents; kind++) begin
        link_ev[link][kind] = chance_permille(event_permille / 4);
      end
    end
    events.l0_busy = chance_permille(event_permille);
    events.acq_done = chance_permille(event_permille);
    events.acq_cycles = 16'($urandom);
    events.rdo_done = chance_permille(event_permille);
    events.rdo_cycles = 16'($urandom);
    events.evt_read = chance_permille(event_permille);
    events.evt_discarded = chance_permille(event_permille);
    if (chance_permille(50)) stat.fill_done = !stat.fill_done;
    // RUN_IDLE falls only with an L0 taken, one presented while RUN_EN was set in the
    // cycle before.
    if (chance_permille(100) && (!stat.run_idle || ctl.run_en || model_run_en_before)) begin
      stat.run_idle = !stat.run_idle;
    end
    if (chance_permille(20)) stat.halted = !stat.halted;
    if (chance_permille(100)) stat.busy = !stat.busy;
    if (chance_permille(100)) stat.busy_causes = 5'($urandom);
    if (chance_permille(50)) stat.free_slots = 4'($urandom);
    if (chance_permille(50)) stat.free_pages = 10'($urandom);
    if (chance_permille(50)) stat.avail_pages = 11'($urandom);
    if (chance_permille(30)) stat.builder_idle = !stat.builder_idle;
    if (chance_permille(20)) stat.builder_reset_active = !stat.builder_reset_active;
    if (chance_permille(20)) begin
      chosen = $urandom_range(NumLinks - 1);
      stat.link_reset_active[chosen] = !stat.link_reset_active[chosen];
    end
  endtask

  always @(negedge clk) begin
    if (stimulus_random) random_inputs();
  end

  task automatic reset_block();
    rst_n = 1'b0;
    u_apb.req = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // DIRECTED TESTS
  function automatic logic [15:0] link_err_addr(int unsigned link, int unsigned kind);
    return RegLinkErr + 16'(32 * link + 4 * kind);
  endfunction

  // Every listed register reads its reset value, every other address is refused.
  task automatic test_reset_values();
    reg_spec_t entry;
    @(negedge clk);
    stat = '0;  // STATUS reads its reset value
    for (int word = 0; word < MapWords; word++) begin
      entry = spec(16'(4 * word));
      if (entry.access == ACCESS_NONE) read_error(16'(4 * word));
      else read_expect(16'(4 * word), entry.reset);
    end
    for (int addr = 'h500; addr < 'h10000; addr += 'h3F4) begin
      if (!is_window(16'(addr))) read_error(16'(addr));
    end
    read_error('hFFFC);
    read_error('h0001);
    read_error('h0006);
    read_error('h0303);
  endtask

  // The recovery controller's side of a builder or link reset forwarded in this
  // cycle: busy from the next cycle, which is also the done cycle.
  task automatic recovery_runs(logic link);
    fork
      begin
        repeat (2) @(negedge clk);
        rcv.busy = 1'b1;
        rcv.builder_reset_done = !link;
        rcv.link_reset_done = link;
        @(negedge clk);
        rcv.busy = 1'b0;
        rcv.builder_reset_done = 1'b0;
        rcv.link_reset_done = 1'b0;
      end
    join_none
  endtask

  task automatic test_access();
    reg_spec_t entry;
    logic [15:0] addr;
    logic [31:0] value;
    logic [31:0] old_value;

    // RW and locked: write, read back the implemented bits
    for (int word = 0; word < MapWords; word++) begin
      addr  = 16'(4 * word);
      entry = spec(addr);
      if (entry.access inside {ACCESS_RW, ACCESS_LOCKED} && addr != RegCtrl) begin
        value = is_link_cap(addr) ? 32'($urandom_range(2048, 1)) : $urandom;
        write_expect(addr, value, 1'b0);
        read_expect(addr, value & entry.mask);
        value = is_link_cap(addr) ? 2049 - value : ~value;
        write_expect(addr, value, 1'b0);
        read_expect(addr, value & entry.mask);
      end
    end
    write_expect(RegCtrl, 32'hFFFF_FFFE, 1'b0);
    read_expect(RegCtrl, 32'h2);

    // RO: refused and unchanged
    for (int word = 0; word < MapWords; word++) begin
      addr  = 16'(4 * word);
      entry = spec(addr);
      if (entry.access == ACCESS_RO) begin
        old_value = model_read(addr);
        write_expect(addr, $urandom, 1'b1);
        read_expect(addr, old_value);
      end
    end

    // WO: read as zero, a write is a one-cycle pulse
    read_expect(RegCmd, 0);
    read_expect(RegLinkReset, 0);
    write_expect(RegCmd, CmdHaltClear | CmdBuilderReset, 1'b1);
    write_expect(RegCmd, CmdBuilderReset | CmdCounterClear, 1'b0);
    recovery_runs(1'b0);
    if (cmd !== tev_cmd_t
'{run_clear: 1'b0, halt_clear: 1'b0, builder_reset: 1'b1, link_reset: '0}
        )
      fail("CMD pulse missing");
    @(posedge clk);
    #1;
    if (cmd !== '0) fail("CMD pulse longer than one cycle");
    write_expect(RegLinkReset, 32'hFFFF_F5A5, 1'b0);
    if (cmd.link_reset !== 12'h5A5) fail("LINK_RESET pulse missing");
    recovery_runs(1'b1);

    // PSTRB other than 4'b1111 refused on every writable register
    for (int word = 0; word < MapWords; word++) begin
      addr  = 16'(4 * word);
      entry = spec(addr);
      if (entry.access inside {ACCESS_RW, ACCESS_LOCKED, ACCESS_WO, ACCESS_W1C}) begin
        old_value = model_read(addr);
        write_expect(addr, is_link_cap(addr) ? 32'd7 : $urandom, 1'b1, 4'($urandom_range(14)));
        read_expect(addr, old_value);
      end
    end

    // unlisted writes change nothing
    for (int word = 0; word < MapWords; word++) begin
      addr  = 16'(4 * word);
      entry = spec(addr);
      if (entry.access == ACCESS_NONE) write_expect(addr, $urandom, 1'b1);
    end
    write_expect(RegLinkEn + 16'd2, 0, 1'b1);
    read_expect(RegLinkEn, model_value(RegLinkEn));
  endtask

  // Locked registers: accepted only with RUN_EN clear and RUN_IDLE set.
  task automatic test_locked();
    logic [15:0] locked[$];
    logic [31:0] value;
    logic [31:0] old_value;

    locked = '{RegOrbitLen, RegL1Window, RegL1Timeout, RegL2Window, RegL2Timeout, RegLinkTimeout};
    for (int link = 0; link < NumLinks; link++) begin
      locked.push_back(RegLinkCap + 16'(4 * link));
      locked.push_back(RegBcOffset + 16'(4 * link));
    end

    foreach (locked[index]) begin
      for (int state = 0; state < 4; state++) begin
        @(negedge clk);
        stat.run_idle = state[0];
        write_expect(RegCtrl, 32'(state[1]), 1'b0);
        old_value = model_read(locked[index]);
        value = is_link_cap(locked[index]) ? 32'($urandom_range(2048, 1)) : $urandom;
        if (state == 1) begin
          write_expect(locked[index], value, 1'b0);
          read_expect(locked[index], value & mask_of(locked[index]));
        end else begin
          write_expect(locked[index], value, 1'b1);
          read_expect(locked[index], old_value);
        end
      end
    end

    // The lock is judged in the setup phase with RUN_EN of that cycle and the one
    // before, so a locked write right behind the write that stops the run is refused
    // and the next one is taken.
    @(negedge clk);
    stat.run_idle = 1'b1;
    write_expect(RegCtrl, 1, 1'b0);
    write_expect(RegCtrl, 0, 1'b0);
    write_expect(RegOrbitLen, 100, 1'b1);
    write_expect(RegOrbitLen, 200, 1'b0);
    read_expect(RegOrbitLen, 200);

    // run configuration stays writable while running
    @(negedge clk);
    stat.run_idle = 1'b0;
    write_expect(RegCtrl, 1, 1'b0);
    write_expect(RegReactionTime, 123, 1'b0);
    write_expect(RegReserve, 32'h0050_0002, 1'b0);
    write_expect(RegHaltMask, 32'h0000_0800, 1'b0);
    write_expect(RegLinkEn, 32'h0000_0F0F, 1'b0);
    write_expect(RegIrqEnable, IrqAll, 1'b0);
    read_expect(RegReactionTime, 123);
    read_expect(RegReserve, 32'h0050_0002);

    // LINK_CAP range, with the run stopped and idle
    write_expect(RegCtrl, 0, 1'b0);
    @(negedge clk);
    stat.run_idle = 1'b1;
    for (int link = 0; link < NumLinks; link++) begin
      write_expect(RegLinkCap + 16'(4 * link), 1, 1'b0);
      read_expect(RegLinkCap + 16'(4 * link), 1);
      write_expect(RegLinkCap + 16'(4 * link), 0, 1'b1);
      write_expect(RegLinkCap + 16'(4 * link), 2049, 1'b1);
      write_expect(RegLinkCap + 16'(4 * link), 4095, 1'b1);
      write_expect(RegLinkCap + 16'(4 * link), 32'h0001_0400, 1'b1);
      write_expect(RegLinkCap + 16'(4 * link), 32'h8000_0001, 1'b1);
      read_expect(RegLinkCap + 16'(4 * link), 1);
      write_expect(RegLinkCap + 16'(4 * link), 2048, 1'b0);
      read_expect(RegLinkCap + 16'(4 * link), 2048);
    end
  endtask

  task automatic test_counters();
    logic [15:0] times[$];
    int unsigned cycles;

    // dead time, run cycles and event counts
    write_expect(RegCtrl, 1, 1'b0);
    cycles = 200 + $urandom_range(100);
    @(negedge clk);
    stat.busy = 1'b1;
    stat.busy_causes = 5'b10101;
    events.l0_busy = 1'b1;
    link_ev[3][6] = 1'b1;
    log_valid = 1'b1;
    log_entry.code = 4'd11;
    repeat (cycles) @(negedge clk);
    quiet_inputs();
    write_expect(RegCtrl, 0, 1'b0);
    read_expect(RegDtTotal, cycles);
    read_expect(RegDtSlot, cycles);
    read_expect(RegDtSlot + 4, 0);
    read_expect(RegDtSlot + 8, cycles);
    read_expect(RegDtSlot + 12, 0);
    read_expect(RegDtRecovery, cycles);
    read_expect(RegL0WhileBusy, cycles);
    read_expect(link_err_addr(3, 6), cycles);
    read_expect(link_err_addr(3, 7), 0);
    read_expect(RegViolCount + 4 * 11, cycles);
    read_expect(RegRunCycles, model_run_cycles);
    if (model_run_cycles < cycles) fail("RUN_CYCLES model did not count");

    repeat (7) begin
      @(negedge clk);
      events.evt_read = 1'b1;
      @(negedge clk);
      events.evt_read = 1'b0;
      events.evt_discarded = 1'b1;
      @(negedge clk);
      events.evt_discarded = 1'b0;
    end
    read_expect(RegEventsRead, 7);
    read_expect(RegEventsDiscarded, 7);

    // last and largest event times
    times = '{16'd100, 16'd7, 16'hF000, 16'd300, 16'd20};
    foreach (times[index]) begin
      @(negedge clk);
      events.acq_done   = 1'b1;
      events.acq_cycles = times[index];
      events.rdo_done   = 1'b1;
      events.rdo_cycles = 16'hFFFF - times[index];
      @(negedge clk);
      events = '0;
    end
    read_expect(RegAcqLast, 20);
    read_expect(RegAcqMax, 32'hF000);
    read_expect(RegRdoLast, 32'hFFFF - 20);
    read_expect(RegRdoMax, 32'hFFFF - 7);

    // an increment in the cycle of the clear reads zero after it
    @(negedge clk);
    stat.busy = 1'b1;
    stat.busy_causes = '1;
    events = '{
        l0_busy: 1'b1,
        acq_done: 1'b1,
        acq_cycles: 16'd99,
        rdo_done: 1'b1,
        rdo_cycles: 16'd77,
        evt_read: 1'b1,
        evt_discarded: 1'b1
    };
    log_valid = 1'b1;
    log_entry.code = 4'd3;
    link_ev = '{default: '1};
    write_expect(RegCtrl, 1, 1'b0);
    fork
      write_expect(RegCmd, CmdCounterClear, 1'b0);
      begin
        repeat (3) @(negedge clk);
        quiet_inputs();
        write_expect(RegCtrl, 0, 1'b0);
      end
    join
    read_expect(RegDtTotal, 0);
    read_expect(RegDtSlot, 0);
    read_expect(RegRunCycles, 2);  // RUN_EN stays set for two cycles after the clear
    read_expect(RegL0WhileBusy, 0);
    read_expect(RegEventsRead, 0);
    read_expect(RegEventsDiscarded, 0);
    read_expect(RegAcqLast, 0);
    read_expect(RegAcqMax, 0);
    read_expect(RegRdoLast, 0);
    read_expect(RegRdoMax, 0);
    for (int code = 0; code < 16; code++) read_expect(RegViolCount + 16'(4 * code), 0);
    for (int link = 0; link < NumLinks; link++) begin
      for (int kind = 0; kind < LinkEvents; kind++) read_expect(link_err_addr(link, kind), 0);
    end

    // counting resumes after a clear, which acts in the cycle after the write
    write_expect(RegCmd, CmdCounterClear, 1'b0);
    idle(2);
    link_ev[11][0] = 1'b1;
    repeat (5) @(negedge clk);
    link_ev[11][0] = 1'b0;
    read_expect(link_err_addr(11, 0), 5);
  endtask

  // 16-bit counters stop at 0xFFFF.
  // Per-word link events can come in every cycle, per-close events (kinds 0 to 5)
  // once per event: one close every other cycle is a rate that the links can keep up.
  function automatic logic per_close(int unsigned kind);
    return kind < 6;
  endfunction

  task automatic drive_link_events(logic closes, int unsigned count);
    int unsigned cycles;
    cycles = closes ? 2 * count : count;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      for (int link = 0; link < NumLinks; link++) begin
        for (int kind = 0; kind < LinkEvents; kind++) begin
          link_ev[link][kind] = per_close(kind) == closes && (!closes || cycle % 2 == 0);
        end
      end
    end
    @(negedge clk);
    link_ev = '{default: '0};
  endtask

  task automatic test_saturation();
    drive_link_events(1'b0, SaturatingMax - 2);
    drive_link_events(1'b1, SaturatingMax - 2);
    for (int link = 0; link < NumLinks; link++) begin
      for (int kind = 0; kind < LinkEvents; kind++) begin
        read_expect(link_err_addr(link, kind), SaturatingMax - 2);
      end
    end
    drive_link_events(1'b0, 10);
    drive_link_events(1'b1, 10);
    for (int link = 0; link < NumLinks; link++) begin
      for (int kind = 0; kind < LinkEvents; kind++) begin
        read_expect(link_err_addr(link, kind), SaturatingMax);
      end
    end

    for (int round = 0; round < SaturatingMax + 2; round++) begin
      for (int code = 0; code < 16; code++) begin
        @(negedge clk);
        log_valid = 1'b1;
        log_entry.code = 4'(code);
      end
    end
    @(negedge clk);
    log_valid = 1'b0;
    for (int code = 0; code < 16; code++) begin
      read_expect(RegViolCount + 16'(4 * code), counted_code(4'(code)) ? SaturatingMax : 0);
    end

    write_expect(RegCmd, CmdCounterClear, 1'b0);
    read_expect(link_err_addr(5, 5), 0);
    read_expect(RegViolCount + 4 * 15, 0);
  endtask

  task automatic pulse_viol();
    @(negedge clk);
    log_valid = 1'b1;
    log_entry.code = 4'd6;
    @(negedge clk);
    log_valid = 1'b0;
  endtask

  // Drive the source of IRQ_STATUS bit bit_index for one cycle, from the falling edge.
  task automatic source_on(int unsigned bit_index);
    case (bit_index)
      0: begin
        log_valid = 1'b1;
        log_entry.code = 4'd9;
      end
      1: link_ev[0][7] = 1'b1;
      2: stat.halted = 1'b1;
      3: rcv.builder_reset_done = 1'b1;
      4: rcv.link_reset_done = 1'b1;
      5: rcv.run_clear_done = 1'b1;
      default: log_overflow = 1'b1;
    endcase
  endtask

  task automatic sources_off();
    log_valid = 1'b0;
    link_ev[0][7] = 1'b0;
    rcv.builder_reset_done = 1'b0;
    rcv.link_reset_done = 1'b0;
    rcv.run_clear_done = 1'b0;
    log_overflow = 1'b0;
  endtask

  task automatic test_irq();
    // sources, with the interrupt masked
    pulse_viol();
    read_expect(RegIrqStatus, IrqViolation);
    if (irq !== 1'b0) fail("irq high while masked");
    write_expect(RegIrqEnable, IrqAll, 1'b0);
    if (irq !== 1'b1) fail("irq low after IRQ_ENABLE write");
    write_expect(RegIrqStatus, 0, 1'b0);
    read_expect(RegIrqStatus, IrqViolation);
    write_expect(RegIrqStatus, IrqViolation, 1'b0);
    if (irq !== 1'b0) fail("irq high after W1C");
    read_expect(RegIrqStatus, 0);

    // a log entry without a violation code is no violation
    @(negedge clk);
    log_valid = 1'b1;
    log_entry.code = 4'd0;
    @(negedge clk);
    log_valid = 1'b0;
    read_expect(RegIrqStatus, 0);

    // a section pulse alone is not a link error
    @(negedge clk);
    link_ev[4] = 8'h01;
    @(negedge clk);
    link_ev[4] = 8'h00;
    read_expect(RegIrqStatus, 0);
    for (int kind = 1; kind < LinkEvents; kind++) begin
      @(negedge clk);
      link_ev[kind+3][kind] = 1'b1;
      @(negedge clk);
      link_ev[kind+3][kind] = 1'b0;
      read_expect(RegIrqStatus, IrqLinkError);
      write_expect(RegIrqStatus, IrqLinkError, 1'b0);
    end

    // halt on its rising edge only
    @(negedge clk);
    stat.halted = 1'b1;
    idle(3);
    read_expect(RegIrqStatus, IrqHalt);
    write_expect(RegIrqStatus, IrqAll, 1'b0);
    idle(3);
    read_expect(RegIrqStatus, 0);
    stat.halted = 1'b0;
    idle(2);
    read_expect(RegIrqStatus, 0);
    stat.halted = 1'b1;
    @(negedge clk);
    read_expect(RegIrqStatus, IrqHalt);
    write_expect(RegIrqStatus, IrqHalt, 1'b0);
    stat.halted = 1'b0;

    // recovery done pulses and log overflow, one at a time
    for (int bit_index = 3; bit_index < 7; bit_index++) begin
      @(negedge clk);
      source_on(bit_index);
      @(negedge clk);
      sources_off();
      read_expect(RegIrqStatus, 32'(1) << bit_index);
      write_expect(RegIrqStatus, IrqAll, 1'b0);
    end

    // a new event in the cycle of its W1C keeps the bit set
    fork
      write_expect(RegIrqStatus, IrqViolation | IrqLinkError, 1'b0);
      begin
        repeat (2) @(negedge clk);
        log_valid = 1'b1;
        log_entry.code = 4'd13;
        @(negedge clk);
        log_valid = 1'b0;
      end
    join
    read_expect(RegIrqStatus, IrqViolation);
    if (irq !== 1'b1) fail("irq low with VIOLATION set");
    write_expect(RegIrqStatus, IrqViolation, 1'b0);
    read_expect(RegIrqStatus, 0);

    // the same for every bit, one source at a time
    for (int bit_index = 0; bit_index < 7; bit_index++) begin
      @(negedge clk);
      stat.halted = 1'b0;
      @(negedge clk);
      read_expect(RegIrqStatus, 0);
      write_expect(RegIrqEnable, 32'(1) << bit_index, 1'b0);
      pulse_source(bit_index);
      fork
        write_expect(RegIrqStatus, IrqAll, 1'b0);
        begin
          repeat (2) @(negedge clk);
          source_on(bit_index);
          @(negedge clk);
          sources_off();
        end
      join
      read_expect(RegIrqStatus, 32'(1) << bit_index);
      if (irq !== 1'b1) fail($sformatf("irq low with bit %0d set in the W1C cycle", bit_index));
      write_expect(RegIrqStatus, IrqAll, 1'b0);
      if (irq !== 1'b0) fail("irq high after W1C");
    end
  endtask

  // Raise one source and clear its bit again, so the next event is the only one.
  task automatic pulse_source(int unsigned bit_index);
    @(negedge clk);
    source_on(bit_index);
    @(negedge clk);
    sources_off();
    stat.halted = 1'b0;
    @(negedge clk);
    if (irq !== 1'b1) fail($sformatf("irq low after source %0d", bit_index));
    write_expect(RegIrqStatus, IrqAll, 1'b0);
    idle(1);
  endtask

  // Reset in the middle of transfers, and accesses in the first cycle after reset.
  task automatic test_reset();
    logic [31:0] read_data;
    logic        error;

    // configuration and counters away from their reset values
    write_expect(RegLinkEn, 32'h0000_0123, 1'b0);
    write_expect(RegLinkCap + 8, 32'd77, 1'b0);
    write_expect(RegIrqEnable, IrqAll, 1'b0);
    @(negedge clk);
    stat.busy = 1'b1;
    link_ev[2][1] = 1'b1;
    idle(20);
    if (irq !== 1'b1) fail("irq low before the reset");

    // reset during the access phase of a write
    apb_setup(1'b1, RegHaltMask, 32'h0000_FFFF, 4'b1111);
    @(negedge clk);
    u_apb.req.penable = 1'b1;
    #2;
    rst_n = 1'b0;
    #1;
    if (u_apb.rsp.pready !== 1'b0) fail("PREADY high after reset asserted");
    if (irq !== 1'b0) fail("irq high after reset asserted");
    repeat (2) @(negedge clk);
    u_apb.req = '0;
    repeat (2) @(negedge clk);

    // first cycle after reset: setup phase of a read
    rst_n = 1'b1;
    quiet_inputs();
    apb_setup(1'b0, RegId, 0, 4'b0000);
    u_apb.finish(read_data, error);
    if (error || read_data !== 32'h5445_5642) fail("ID read in the first cycle after reset");
    read_expect(RegHaltMask, 0);
    read_expect(RegLinkEn, 32'h0000_0FFF);
    read_expect(RegLinkCap + 8, 1024);
    read_expect(RegIrqStatus, 0);
    read_expect(RegIrqEnable, 0);
    read_expect(RegDtTotal, 0);
    read_expect(link_err_addr(2, 1), 0);

    // reset during the setup phase of a read, then a locked write first after it
    @(negedge clk);
    apb_setup(1'b0, RegDtTotal, 0, 4'b0000);
    #3;
    rst_n = 1'b0;
    @(negedge clk);
    u_apb.req = '0;
    @(negedge clk);
    rst_n = 1'b1;
    apb_setup(1'b1, RegOrbitLen, 32'd100, 4'b1111);
    u_apb.finish(read_data, error);
    if (error) fail("locked write refused in the first cycle after reset");
    read_expect(RegOrbitLen, 100);

    // reset during the access phase of a read, with a short reset pulse
    write_expect(RegCtrl, 1, 1'b0);
    @(negedge clk);
    apb_setup(1'b0, RegRunCycles, 0, 4'b0000);
    @(negedge clk);
    u_apb.req.penable = 1'b1;
    #1;
    rst_n = 1'b0;
    #1;
    if (u_apb.rsp.pready !== 1'b0) fail("PREADY high in reset");
    #1;
    u_apb.req = '0;
    @(negedge clk);
    rst_n = 1'b1;
    apb_setup(1'b1, RegCmd, CmdHaltClear, 4'b1111);
    u_apb.finish(read_data, error);
    if (error || cmd !== tev_cmd_t
'{run_clear: 1'b0, halt_clear: 1'b1, builder_reset: 1'b0, link_reset: '0}
        )
      fail("CMD write in the first cycle after reset");
    read_expect(RegCtrl, 0);
    read_expect(RegRunCycles, 0);
    read_expect(RegOrbitLen, 3564);

    // setup phase in the last cycle of reset, access phase after it, for a write and
    // for a read
    write_expect(RegLinkEn, 32'h0000_0ABC, 1'b0);
    for (int write = 1; write >= 0; write--) begin
      @(negedge clk);
      #2;
      rst_n = 1'b0;
      idle(2);
      apb_setup(write[0], RegLinkEn, 32'h0000_0123, 4'b1111);
      fork
        u_apb.finish(read_data, error);
        begin
          @(negedge clk);
          rst_n = 1'b1;
        end
      join
      if (error) fail("transfer with its setup phase in reset refused");
      if (!write[0] && read_data !== 32'h0000_0FFF)
        fail($sformatf("LINK_EN read with its setup phase in reset: %h", read_data));
      read_expect(RegLinkEn, write[0] ? 32'h0000_0123 : 32'h0000_0FFF);
    end
  endtask

  // CMD.SNAPSHOT captures the FSM states of its access phase, a halt captures once
  // and freezes until HALTED falls, and SNAPSHOT requests are ignored while frozen.
  task automatic snapshot_expect(tev_fsm_t value);
    logic [159:0] bits;
    bits = snapshot_bits(value);
    for (int word = 0; word < 5; word++)
      read_expect(RegSnapshot + 16'(4 * word), bits[32*word+:32]);
  endtask

  task automatic test_snapshot();
    tev_fsm_t captured;
    read_expect(RegSnapStatus, 0);
    for (int round = 0; round < 20; round++) begin
      // a new value in every cycle, so the model pins the capture cycle
      fork
        write_expect(RegCmd, CmdSnapshot | (round[0] ? CmdCounterClear : 0), 1'b0);
        repeat (4) begin
          @(negedge clk);
          #1;
          fsm = random_fsm();
        end
      join
      read_expect(RegSnapStatus, 1);
      snapshot_expect(model_snapshot);
      if (model_snapshot === captured) fail("snapshot model did not capture");
      captured = model_snapshot;
    end

    // halt capture, then requests ignored while frozen
    @(negedge clk);
    stat.halted = 1'b1;
    fsm = random_fsm();
    captured = fsm;
    @(negedge clk);
    fsm = random_fsm();
    read_expect(RegSnapStatus, 3);
    snapshot_expect(captured);
    write_expect(RegCmd, CmdSnapshot, 1'b0);
    snapshot_expect(captured);

    // the freeze ends in the cycle after HALTED falls, so a request in the cycle in
    // which it falls is still ignored
    fork
      write_expect(RegCmd, CmdSnapshot, 1'b0);
      begin
        repeat (2) @(negedge clk);
        #1;
        stat.halted = 1'b0;
      end
    join
    snapshot_expect(captured);
    read_expect(RegSnapStatus, 1);
    write_expect(RegCmd, CmdSnapshot, 1'b0);
    snapshot_expect(fsm);

    // SNAPSHOT in the cycle HALTED rises: one capture of that cycle
    fork
      write_expect(RegCmd, CmdSnapshot, 1'b0);
      begin
        @(negedge clk);
        @(negedge clk);
        #1;
        stat.halted = 1'b1;
        fsm = random_fsm();
        captured = fsm;
        @(negedge clk);
        #1;
        fsm = random_fsm();
      end
    join
    snapshot_expect(captured);
    read_expect(RegSnapStatus, 3);
    stat.halted = 1'b0;
  endtask

  // Recovery requests are refused while RECOVERY_BUSY is set and when a write
  // carries two of them, and nothing of a refused write acts.
  task automatic test_refusal();
    logic [31:0] data;
    logic        request_runs;
    for (int round = 0; round < 400; round++) begin
      @(negedge clk);
      rcv.busy = chance_permille(500);
      fsm = random_fsm();
      data = $urandom & 32'h1F;
      if (chance_permille(300)) begin
        data = $urandom;
        write_expect(RegLinkReset, data, request_refused(RegLinkReset, data));
      end else begin
        write_expect(RegCmd, data, model_error(1'b1, RegCmd, data, 4'b1111));
      end
      // A forwarded request other than a halt clear runs from the cycle after its
      // pulse, which is the first access cycle of the read below.
      request_runs = cmd.run_clear || cmd.builder_reset || cmd.link_reset != '0;
      if (request_runs) begin
        fork
          begin
            repeat (2) @(negedge clk);
            rcv.busy = 1'b1;
          end
        join_none
      end
      read_expect(RegStatus, status_word() | (request_runs ? StatusRecoveryBusy : '0));
      read_expect(RegSnapStatus, model_read(RegSnapStatus));
      read_expect(RegDtTotal, model_dt_total);
    end
    rcv.busy = 1'b0;
  endtask

  // Every counter is cleared by the recovery controller's counter_clear.
  task automatic test_rcv_clear();
    @(negedge clk);
    stat.busy = 1'b1;
    stat.busy_causes = '1;
    link_ev = '{default: '1};
    log_valid = 1'b1;
    log_entry.code = 4'd12;
    events.evt_read = 1'b1;
    events.acq_done = 1'b1;
    events.acq_cycles = 16'd500;
    idle(30);
    rcv.counter_clear = 1'b1;
    @(negedge clk);
    rcv.counter_clear = 1'b0;
    quiet_inputs();
    read_expect(RegDtTotal, 0);
    read_expect(RegDtSlot, 0);
    read_expect(RegEventsRead, 0);
    read_expect(RegAcqMax, 0);
    read_expect(RegViolCount + 4 * 12, 0);
    for (int link = 0; link < NumLinks; link++) begin
      for (int kind = 0; kind < LinkEvents; kind++) read_expect(link_err_addr(link, kind), 0);
    end
  endtask

  // Window accesses with slow and refusing units, local refusals, and the pattern
  // window held during a run clear.
  task automatic test_windows();
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] read_data;
    logic        error;
    for (int round = 0; round < 600; round++) begin
      ready_permille = chance_permille(200) ? 50 : 700;
      addr = chance_permille(500) ? LogWindow + 16'(4 * $urandom_range('h3FF)) :
          PatternWindow + 16'(4 * $urandom_range('hBFF));
      if (chance_permille(100)) addr = LogFirstUnmapped + 16'(4 * $urandom_range(8));
      if (chance_permille(50)) addr = PatternWindow + 16'h1C00 + 16'h3FC;
      data = $urandom;
      if (chance_permille(500)) begin
        write_expect(addr, data, model_error(1'b1, addr, data, 4'b1111));
        if (chance_permille(100)) write_expect(addr, data, 1'b1, 4'($urandom_range(14)));
      end else begin
        apb_transfer(1'b0, addr, 0, 4'b0000, read_data, error);
      end
      if (chance_permille(50)) read_error(addr + 16'($urandom_range(3, 1)));
    end

    // a pattern access waits while RUN_CLEAR_ACTIVE is set, a log access does not
    ready_permille = 1000;
    @(negedge clk);
    rcv.run_clear_active = 1'b1;
    fork
      write_expect(PatternWindow + 16'h0804, 32'h0000_1234, 1'b0);
      begin
        idle(40);
        if (u_apb.rsp.pready !== 1'b0) fail("pattern access served during a run clear");
        rcv.run_clear_active = 1'b0;
      end
    join
    rcv.run_clear_active = 1'b1;
    read_expect(LogWindow + 16'h0010, log_memory[4]);
    rcv.run_clear_active = 1'b0;
    read_expect(PatternWindow + 16'h0804, 32'h0000_1234);
    $display("%0d window requests", window_requests);
  endtask

  // LINK_ERR reads back to back while every link counter counts in most cycles, with
  // counter clears in between, so the counter sweep runs as slowly as it can.
  task automatic test_link_stress();
    logic [31:0] read_data;
    logic        error;
    for (int round = 0; round < 6000; round++) begin
      if (round % 1500 == 700) write_expect(RegCmd, CmdCounterClear, 1'b0);
      apb_transfer(1'b0, link_err_addr($urandom_range(NumLinks - 1), $urandom_range(7)), 0, 4'b0000,
                   read_data, error);
      // Reads four cycles apart in the middle rounds meet every sweep write, the
      // longest sweep.
      if (round >= 2000 && round < 4000) idle(1);
    end
  endtask

  int close_credit[NumLinks] = '{default: 16};  // half closes

  always @(negedge clk) begin
    if (test == "link_stress" && rst_n === 1'b1) begin
      // Per-close events at their worst rate: eight closes back to back, then one
      // every other cycle, which is what eight events in flight and one L0 and one
      // L1A message per event allow.
      for (int link = 0; link < NumLinks; link++) begin
        logic close;
        if (close_credit[link] < 16) close_credit[link]++;
        close = close_credit[link] >= 2 && chance_permille(900);
        if (close) close_credit[link] -= 2;
        for (int kind = 0; kind < LinkEvents; kind++) begin
          link_ev[link][kind] = per_close(kind) ? close && chance_permille(900) :
              chance_permille(900);
        end
      end
    end
  end

  // Random accesses against the model, with random status inputs.
  task automatic test_random(int unsigned operations);
    reg_spec_t        entry;
    logic      [15:0] listed    [$];
    logic      [15:0] addr;
    logic      [31:0] data;
    logic      [31:0] read_data;
    logic      [ 3:0] strobe;
    logic             write;
    logic             error;

    for (int word = 0; word < MapWords; word++) begin
      entry = spec(16'(4 * word));
      if (entry.access != ACCESS_NONE) listed.push_back(16'(4 * word));
    end
    event_permille  = 300;
    stimulus_random = 1'b1;
    repeat (operations) begin
      case ($urandom_range(
          19
      ))
        0: addr = 16'($urandom_range(MapWords - 1) * 4);
        1: addr = 16'($urandom);
        2: addr = RegCtrl;
        3: addr = RegIrqStatus;
        4: addr = chance_permille(500) ? RegCmd : RegLinkReset;
        5: addr = LogWindow + 16'($urandom_range('hFFF) & 'hFFC | (chance_permille(50) ? 1 : 0));
        6: addr = PatternWindow + 16'($urandom_range('h2FFF) & 'h3FFC);
        7: addr = RegSnapshot + 16'(4 * $urandom_range(5));
        default: addr = listed[$urandom_range(listed.size()-1)];
      endcase
      write = chance_permille(500);
      data  = $urandom;
      if (is_link_cap(addr) && chance_permille(700)) data = 32'($urandom_range(2050));
      if (addr == RegCmd && chance_permille(900)) data &= ~CmdCounterClear;
      if (addr == RegCmd && chance_permille(700))
        data &= ~(CmdRequests & ~(CmdRequests << $urandom_range(2)));
      if (addr == RegCtrl) data &= 32'h3;
      strobe = chance_permille(900) ? 4'b1111 : 4'($urandom);
      apb_transfer(write, addr, data, strobe, read_data, error);
      if ($urandom_range(3) == 0) idle($urandom_range(5));
    end
    stimulus_random = 1'b0;
    @(negedge clk);
    quiet_inputs();
    foreach (listed[index]) begin
      apb_transfer(1'b0, listed[index], 0, 4'b0000, read_data, error);
    end
  endtask

  // SEQUENCE
  initial begin
    start("random", "regs_");
    cycle = 0;
    stimulus_random = 1'b0;
    event_permille = 0;
    ready_permille = 500;
    immediate_permille = 200;
    window_requests = 0;
    fsm = '0;
    foreach (log_memory[index]) log_memory[index] = $urandom;
    foreach (pattern_memory[index]) pattern_memory[index] = 16'($urandom);
    quiet_inputs();
    reset_block();
    case (test)
      "reset_values": test_reset_values();
      "access": test_access();
      "locked": test_locked();
      "counters": test_counters();
      "saturation": test_saturation();
      "irq": test_irq();
      "reset": test_reset();
      "snapshot": test_snapshot();
      "refusal": test_refusal();
      "rcv_clear": test_rcv_clear();
      "windows": test_windows();
      "random": test_random(20_000);
      "link_stress": test_link_stress();
      default: fail({"unknown test ", test});
    endcase
    idle(2);
    finish_test();
  end

endmodule
