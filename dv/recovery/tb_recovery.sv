module tb_recovery;

  import tev_pkg::*;
  import tev_tb_report_pkg::*;

  localparam int unsigned NumLinks = TevCfgDefault.NumLinks;

  // REGISTER MAP
  localparam logic [15:0] RegCtrl = 'h008;
  localparam logic [15:0] RegCmd = 'h00C;
  localparam logic [15:0] RegLinkReset = 'h010;
  localparam logic [15:0] RegLinkEn = 'h014;
  localparam logic [15:0] RegHaltMask = 'h038;
  localparam logic [15:0] RegStatus = 'h040;
  localparam logic [15:0] RegIrqStatus = 'h04C;
  localparam logic [15:0] RegIrqEnable = 'h050;
  localparam logic [15:0] RegDtTotal = 'h060;
  localparam logic [15:0] RegSnapshot = 'h0A0;
  localparam logic [15:0] RegSnapStatus = 'h0B4;
  localparam logic [15:0] RegInjCtrl = 'h280;
  localparam logic [15:0] RegPattern = 'h4000;

  localparam logic [31:0] CmdHaltClear = 'h01;
  localparam logic [31:0] CmdBuilderReset = 'h02;
  localparam logic [31:0] CmdCounterClear = 'h04;
  localparam logic [31:0] CmdRunClear = 'h08;
  localparam logic [31:0] CmdSnapshot = 'h10;

  localparam int unsigned StatusFillDone = 0;
  localparam int unsigned StatusHalted = 2;
  localparam int unsigned StatusBuilderResetActive = 10;
  localparam int unsigned StatusRunClearActive = 11;
  localparam int unsigned StatusRecoveryBusy = 12;

  localparam logic [31:0] IrqHalt = 'h04;
  localparam logic [31:0] IrqBuilderResetDone = 'h08;
  localparam logic [31:0] IrqLinkResetDone = 'h10;
  localparam logic [31:0] IrqRunClearDone = 'h20;

  // Recovery states of the specification
  localparam fsm_state_t FsmIdle = 4'd0;
  localparam fsm_state_t FsmLinkReset = 4'd1;
  localparam fsm_state_t FsmBuilderReset = 4'd2;
  localparam fsm_state_t FsmRunClear = 4'd3;
  localparam fsm_state_t FsmRunRelease = 4'd4;
  localparam fsm_state_t FsmRunFill = 4'd5;

  // DESIGN
  logic       clk;
  logic       rst_n;
  logic       por_rst_n;
  logic       core_rst_n;
  logic       core_released;
  logic       core_clear;
  tev_ctl_t   ctl;
  tev_cmd_t   cmd;
  tev_rcv_t   rcv;
  tev_stat_t  stat;
  tev_fsm_t   fsm;
  fsm_state_t recovery_fsm;
  link_ev_t   link_ev              [NumLinks];
  tev_evt_t   events;
  logic       irq;
  logic       counter_clear;
  logic       halt_clear;
  logic       builder_reset_req;
  logic       builder_reset_active;
  link_mask_t link_reset_req;
  link_mask_t link_reset_active;
  logic       fill_done;
  logic       rdo_abort;
  logic       recovery_active;
  logic       halted;
  logic       log_win_valid;
  win_req_t   log_win_req;
  logic       log_win_rsp_valid;
  logic       inj_win_valid;
  win_req_t   inj_win_req;
  logic       inj_win_ready;
  logic       inj_win_rsp_valid;
  win_rsp_t   inj_win_rsp;

  tev_reset_sync u_por_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .clear      (1'b0),
      .sync_rst_n (por_rst_n),
      .released   ()
  );

  tev_reset_sync u_core_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .clear      (core_clear),
      .sync_rst_n (core_rst_n),
      .released   (core_released)
  );

  tev_regs u_regs (
      .clk              (clk),
      .rst_n            (por_rst_n),
      .apb_req          (u_apb.req),
      .apb_rsp          (u_apb.rsp),
      .ctl              (ctl),
      .cmd              (cmd),
      .rcv              (rcv),
      .stat             (stat),
      .log_valid        (1'b0),
      .log              ('0),
      .log_overflow     (1'b0),
      .counter_clear    (counter_clear),
      .fsm              (fsm),
      .link_ev          (link_ev),
      .events           (events),
      .log_win_valid    (log_win_valid),
      .log_win_req      (log_win_req),
      .log_win_ready    (1'b1),
      .log_win_rsp_valid(log_win_rsp_valid),
      .log_win_rsp      ('0),
      .inj_win_valid    (inj_win_valid),
      .inj_win_req      (inj_win_req),
      .inj_win_ready    (inj_win_ready),
      .inj_win_rsp_valid(inj_win_rsp_valid),
      .inj_win_rsp      (inj_win_rsp),
      .irq              (irq)
  );

  tev_recovery u_recovery (
      .clk                 (clk),
      .rst_n               (por_rst_n),
      .req                 (cmd),
      .rcv                 (rcv),
      .halt_clear          (halt_clear),
      .builder_reset_req   (builder_reset_req),
      .builder_reset_active(builder_reset_active),
      .link_reset_req      (link_reset_req),
      .link_reset_active   (link_reset_active),
      .core_clear          (core_clear),
      .core_rst_n          (core_released),
      .fill_done           (fill_done),
      .rdo_abort           (rdo_abort),
      .recovery_active     (recovery_active),
      .fsm                 (recovery_fsm)
  );

  tev_tb_clock u_clock (.clk(clk));

  tev_tb_apb u_apb (.clk(clk));

  tev_tb_watchdog #(.Cycles(100_000)) u_watchdog (.clk(clk));

  longint unsigned cycle;

  always @(posedge clk) cycle++;

  // CORE UNIT MODELS
  // Link receivers and builder raise reset_active in the cycle after the request and
  // hold it for a chosen number of cycles. The allocator fills for fill_cycles after
  // the core reset. Everything in the core domain is cleared by core_rst_n.
  int unsigned link_hold                                        [NumLinks];
  int unsigned link_left                                        [NumLinks];
  int unsigned builder_hold;
  int unsigned builder_left;
  int unsigned fill_cycles;
  int unsigned fill_count;
  logic        halt_event;  // a halting violation in this cycle

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      link_reset_active <= '0;
      link_left <= '{default: 0};
      builder_reset_active <= 1'b0;
      builder_left <= 0;
      fill_count <= 0;
      fill_done <= 1'b0;
      halted <= 1'b0;
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        if (link_reset_req[link]) begin
          link_reset_active[link] <= 1'b1;
          link_left[link] <= link_hold[link];
        end else if (link_left[link] > 1) begin
          link_left[link] <= link_left[link] - 1;
        end else begin
          link_reset_active[link] <= 1'b0;
          link_left[link] <= 0;
        end
      end
      if (builder_reset_req) begin
        builder_reset_active <= 1'b1;
        builder_left <= builder_hold;
      end else if (builder_left > 1) begin
        builder_left <= builder_left - 1;
      end else begin
        builder_reset_active <= 1'b0;
        builder_left <= 0;
      end
      if (fill_count < fill_cycles) fill_count <= fill_count + 1;
      fill_done <= fill_count + 1 >= fill_cycles;
      if (halt_event) halted <= 1'b1;
      else if (halt_clear) halted <= 1'b0;
    end
  end

  // DT_TOTAL counts every cycle, so its value shows the cycle of the last clear.
  always_comb begin
    stat = '0;
    stat.fill_done = fill_done;
    stat.run_idle = 1'b1;
    stat.halted = halted;
    stat.busy = 1'b1;
    stat.busy_causes[BUSY_RECOVERY] = recovery_active;
    stat.builder_reset_active = builder_reset_active;
    stat.link_reset_active = link_reset_active;
  end

  fsm_state_t other_fsm_fill;
  always_comb begin
    fsm = '0;
    fsm.link = {NumLinks{other_fsm_fill}};
    fsm.alloc = ~other_fsm_fill;
    fsm.recovery = recovery_fsm;
  end

  // PATTERN WINDOW RESPONDER
  // The injector sits in the core domain: it takes no request in reset, and a request
  // caught by a core reset is never answered.
  logic        [15:0] pattern_memory  [12*256];
  logic               pattern_pending;
  int unsigned        pattern_delay;
  win_req_t           pattern_request;

  assign inj_win_ready = core_rst_n && !pattern_pending;
  assign log_win_rsp_valid = 1'b0;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pattern_pending <= 1'b0;
      inj_win_rsp_valid <= 1'b0;
      inj_win_rsp <= '0;
      pattern_delay <= 0;
    end else begin
      inj_win_rsp_valid <= 1'b0;
      if (inj_win_valid && inj_win_ready) begin
        pattern_pending <= 1'b1;
        pattern_request <= inj_win_req;
        pattern_delay   <= 2;
      end else if (pattern_pending && pattern_delay > 1) begin
        pattern_delay <= pattern_delay - 1;
      end else if (pattern_pending) begin
        pattern_pending   <= 1'b0;
        inj_win_rsp_valid <= 1'b1;
        inj_win_rsp.err   <= 1'b0;
        inj_win_rsp.rdata <= 32'(pattern_memory[pattern_request.addr]);
        if (pattern_request.write) begin
          pattern_memory[pattern_request.addr] <= pattern_request.wdata[15:0];
        end
      end
    end
  end

  // RECOVERY MODEL
  // A request accepted in access phase A starts in R = A + 1 and is done in D. The
  // model is evaluated at the falling edge, for the cycle that the edge sits in.
  typedef enum int {
    KIND_NONE,
    KIND_LINK,
    KIND_BUILDER,
    KIND_RUN,
    KIND_HALT
  } kind_e;

  kind_e                  model_kind;
  longint unsigned        model_start;
  link_mask_t             model_mask;
  kind_e                  pending_kind;
  link_mask_t             pending_mask;
  logic                   model_busy;  // RECOVERY_BUSY in this cycle
  logic                   model_run_active;
  logic                   model_done;
  fsm_state_t             model_fsm;
  logic            [31:0] model_irq;
  logic            [31:0] irq_set;
  logic            [31:0] irq_clear;
  logic            [31:0] model_dt;
  logic                   dt_clear;
  logic                   apb_clear;  // CMD.COUNTER_CLEAR accepted, acts in the next cycle
  logic                   model_counter_clear;
  logic                   model_valid;
  logic                   model_started;
  logic                   previous_halted;
  int unsigned            requests_done                                                    [kind_e];

  task automatic model_reset();
    model_kind = KIND_NONE;
    pending_kind = KIND_NONE;
    model_mask = '0;
    pending_mask = '0;
    model_busy = 1'b0;
    model_run_active = 1'b0;
    model_done = 1'b0;
    model_fsm = FsmIdle;
    model_irq = '0;
    irq_set = '0;
    irq_clear = '0;
    model_dt = '0;
    dt_clear = 1'b0;
    apb_clear = 1'b0;
    model_counter_clear = 1'b0;
    model_started = 1'b0;
    previous_halted = 1'b0;
  endtask

  // The register file leaves reset on the second edge after rst_n rises, and the
  // model starts with it.
  always @(negedge clk) begin
    if (!por_rst_n) begin
      model_reset();
      model_valid = 1'b1;
    end else if (model_valid) begin
      model_cycle();
    end
  end

  task automatic model_cycle();
    longint unsigned offset;

    // effects of the previous cycle
    if (model_started) begin
      model_irq = (model_irq & ~irq_clear) | irq_set;
      model_dt  = dt_clear ? 0 : model_dt + 1;
    end
    model_started = 1'b1;
    irq_set = '0;
    irq_clear = '0;
    dt_clear = apb_clear;
    apb_clear = 1'b0;
    if (pending_kind != KIND_NONE) begin
      model_kind   = pending_kind;
      model_mask   = pending_mask;
      model_start  = cycle;
      pending_kind = KIND_NONE;
    end

    // this cycle
    offset = cycle - model_start;
    model_done = 1'b0;
    model_fsm = FsmIdle;
    case (model_kind)
      KIND_LINK: begin
        model_done = offset >= 1 && link_reset_active == '0;
        if (offset >= 1) model_fsm = FsmLinkReset;
      end
      KIND_BUILDER: begin
        model_done = offset >= 1 && !builder_reset_active;
        if (offset >= 1) model_fsm = FsmBuilderReset;
      end
      KIND_RUN: begin
        model_done = offset >= 2 && fill_done;
        if (offset >= 6) model_fsm = FsmRunFill;
        else if (offset >= 3) model_fsm = FsmRunRelease;
        else if (offset >= 1) model_fsm = FsmRunClear;
      end
      KIND_HALT: model_done = 1'b1;
      default:   ;
    endcase
    model_busy = model_kind != KIND_NONE;
    model_run_active = model_kind == KIND_RUN;
    model_counter_clear = model_kind == KIND_RUN && model_done;
    check_cycle(offset);

    if (model_done) begin
      case (model_kind)
        KIND_LINK: irq_set |= IrqLinkResetDone;
        KIND_BUILDER: irq_set |= IrqBuilderResetDone;
        KIND_RUN: irq_set |= IrqRunClearDone;
        default: ;
      endcase
      requests_done[model_kind]++;
      model_kind = KIND_NONE;
    end
    if (model_counter_clear) dt_clear = 1'b1;
    if (halted && !previous_halted) irq_set |= IrqHalt;
    previous_halted = halted;
  endtask

  // rcv.busy and rcv.run_clear_active are RECOVERY_BUSY and RUN_CLEAR_ACTIVE outside
  // the request cycle R. In R they are low, and no access phase falls in R.
  task automatic check_cycle(longint unsigned offset);
    logic       expected_core_reset;
    logic       request_cycle;
    logic       expected_busy;
    logic       expected_run_active;
    link_mask_t expected_link_req;

    request_cycle = model_kind != KIND_NONE && offset == 0;
    expected_link_req = (model_kind == KIND_LINK && request_cycle) ? model_mask : '0;
    expected_core_reset = model_kind == KIND_RUN && offset >= 2 && offset <= 4;
    expected_busy = model_busy && !request_cycle;
    expected_run_active = model_run_active && !request_cycle;

    if (request_cycle && u_apb.req.psel && u_apb.req.penable)
      fail("access phase in the request cycle");
    if (rcv.busy !== expected_busy)
      fail($sformatf("rcv.busy %b, expected %b", rcv.busy, expected_busy));
    if (rcv.run_clear_active !== expected_run_active)
      fail($sformatf(
           "rcv.run_clear_active %b, expected %b", rcv.run_clear_active, expected_run_active));
    if (recovery_active !== (model_busy && model_kind != KIND_HALT))
      fail($sformatf(
           "recovery_active %b, expected %b", recovery_active, model_busy && model_kind != KIND_HALT
           ));
    if (rcv.link_reset_done !== (model_kind == KIND_LINK && model_done))
      fail("link_reset_done differs");
    if (rcv.builder_reset_done !== (model_kind == KIND_BUILDER && model_done))
      fail("builder_reset_done differs");
    if (rcv.run_clear_done !== (model_kind == KIND_RUN && model_done))
      fail("run_clear_done differs");
    if (rcv.counter_clear !== model_counter_clear) fail("counter_clear differs");
    if (halt_clear !== (model_kind == KIND_HALT && request_cycle)) fail("halt_clear differs");
    if (builder_reset_req !== (model_kind == KIND_BUILDER && request_cycle))
      fail("builder_reset_req differs");
    if (link_reset_req !== expected_link_req)
      fail($sformatf("link_reset_req %h, expected %h", link_reset_req, expected_link_req));
    if (rdo_abort !== (model_kind == KIND_RUN && offset == 1)) fail("rdo_abort differs");
    if (core_rst_n !== !expected_core_reset)
      fail($sformatf("core_rst_n %b at run clear offset %0d", core_rst_n, offset));
    if (recovery_fsm !== model_fsm)
      fail($sformatf("recovery state %0d, expected %0d", recovery_fsm, model_fsm));
  endtask

  // Called in the access phase that completes a write, with the model of that cycle.
  function automatic logic write_refused(logic [15:0] addr, logic [31:0] data);
    logic carries;
    logic several;
    carries = (addr == RegCmd && (data & (CmdHaltClear | CmdBuilderReset | CmdRunClear)) != 0)
           || (addr == RegLinkReset && data[NumLinks-1:0] != 0);
    several = addr == RegCmd &&
        $countones(data & (CmdHaltClear | CmdBuilderReset | CmdRunClear)) > 1;
    return (carries && model_busy) || several;
  endfunction

  function automatic void write_accepted(logic [15:0] addr, logic [31:0] data);
    if (addr == RegLinkReset && data[NumLinks-1:0] != 0) begin
      pending_kind = KIND_LINK;
      pending_mask = link_mask_t'(data[NumLinks-1:0]);
    end else if (addr == RegCmd) begin
      if (data & CmdHaltClear) pending_kind = KIND_HALT;
      if (data & CmdBuilderReset) pending_kind = KIND_BUILDER;
      if (data & CmdRunClear) pending_kind = KIND_RUN;
      if (data & CmdCounterClear) apb_clear = 1'b1;
    end else if (addr == RegIrqStatus) begin
      irq_clear = data;
    end
  endfunction

  // APB MASTER
  // Inputs change at the falling edge, responses are sampled 4 time units after it.
  longint unsigned        last_access;  // cycle in which the last transfer completed

  // A read returns the values of its first access cycle.
  logic                   first_busy;
  logic                   first_run_active;
  logic            [31:0] first_irq;
  logic            [31:0] first_dt;

  task automatic apb(logic write, logic [15:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     output logic error);
    logic expected_error;
    @(negedge clk);
    u_apb.setup(write, addr, data, 4'b1111, '0);
    u_apb.enable();
    first_busy = model_busy;
    first_run_active = model_run_active;
    first_irq = model_irq;
    first_dt = model_dt;
    u_apb.wait_ready(rdata, error);
    last_access = cycle;
    if (write && addr inside {RegCmd, RegLinkReset}) begin
      expected_error = write_refused(addr, data);
      if (error !== expected_error)
        fail($sformatf(
             "write %h data %h: PSLVERR %b, expected %b", addr, data, error, expected_error));
    end
    if (write && !error) write_accepted(addr, data);
    u_apb.release_bus();
    u_apb.req = '0;
  endtask

  task automatic write_reg(logic [15:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    logic        error;
    apb(1'b1, addr, data, rdata, error);
  endtask

  task automatic write_ok(logic [15:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    logic        error;
    apb(1'b1, addr, data, rdata, error);
    if (error) fail($sformatf("write %h data %h refused", addr, data));
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] rdata);
    logic error;
    apb(1'b0, addr, 0, rdata, error);
    if (error) fail($sformatf("read %h refused", addr));
  endtask

  task automatic read_expect(logic [15:0] addr, logic [31:0] mask, logic [31:0] expected);
    logic [31:0] rdata;
    read_reg(addr, rdata);
    if ((rdata & mask) !== (expected & mask))
      fail($sformatf("read %h: %h, expected %h under mask %h", addr, rdata, expected, mask));
  endtask

  // STATUS.RECOVERY_BUSY and RUN_CLEAR_ACTIVE against the model of the read's cycle
  task automatic read_status(output logic busy);
    logic [31:0] rdata;
    logic        error;
    logic        expected_busy;
    logic        expected_run;
    apb(1'b0, RegStatus, 0, rdata, error);
    expected_busy = first_busy;
    expected_run  = first_run_active;
    if (rdata[StatusRecoveryBusy] !== expected_busy)
      fail($sformatf(
           "STATUS.RECOVERY_BUSY %b, expected %b", rdata[StatusRecoveryBusy], expected_busy));
    if (rdata[StatusRunClearActive] !== expected_run) fail("STATUS.RUN_CLEAR_ACTIVE differs");
    busy = rdata[StatusRecoveryBusy];
  endtask

  task automatic wait_done();
    logic busy;
    int unsigned polls;
    polls = 0;
    do begin
      read_status(busy);
      polls++;
      if (polls > 5000) fail("request never done");
    end while (busy);
  endtask

  // The model value is taken in the first access cycle, not when the read is issued.
  task automatic check_irq();
    logic [31:0] rdata;
    read_reg(RegIrqStatus, rdata);
    if (rdata !== first_irq) fail($sformatf("IRQ_STATUS %h, expected %h", rdata, first_irq));
  endtask

  task automatic check_dt_total();
    logic [31:0] rdata;
    read_reg(RegDtTotal, rdata);
    if (rdata !== first_dt) fail($sformatf("DT_TOTAL %0d, expected %0d", rdata, first_dt));
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic choose_holds();
    for (int link = 0; link < NumLinks; link++) link_hold[link] = $urandom_range(40, 1);
    builder_hold = $urandom_range(60, 1);
  endtask

  // A write of a request in every cycle offset while one runs is refused.
  task automatic try_refused();
    logic [31:0] data;
    case ($urandom_range(
        4
    ))
      0: write_reg(RegCmd, CmdHaltClear);
      1: write_reg(RegCmd, CmdBuilderReset | CmdCounterClear);
      2: write_reg(RegCmd, CmdRunClear);
      3: write_reg(RegLinkReset, 32'(1) << $urandom_range(NumLinks - 1));
      default: begin
        data = $urandom & 32'h1F;
        write_reg(RegCmd, data);
      end
    endcase
  endtask

  // TESTS
  task automatic test_link_reset();
    logic [31:0] mask;
    for (int round = 0; round < 30; round++) begin
      choose_holds();
      mask = round < 12 ? 32'(1) << round : 32'($urandom_range(12'hFFF, 1));
      write_ok(RegLinkReset, mask);
      if ($urandom_range(1)) try_refused();
      wait_done();
      check_irq();
      write_ok(RegIrqStatus, IrqLinkResetDone);
      check_irq();
    end
    if (requests_done[KIND_LINK] < 30) fail("link resets not all done");
  endtask

  task automatic test_builder_reset();
    for (int round = 0; round < 20; round++) begin
      choose_holds();
      write_ok(RegCmd, CmdBuilderReset);
      repeat ($urandom_range(3)) try_refused();
      wait_done();
      check_irq();
      write_ok(RegIrqStatus, IrqBuilderResetDone);
    end
    if (requests_done[KIND_BUILDER] < 20) fail("builder resets not all done");
  endtask

  task automatic test_halt_clear();
    // a halt clear ends the halt
    @(negedge clk);
    halt_event = 1'b1;
    @(negedge clk);
    halt_event = 1'b0;
    read_expect(RegStatus, 32'(1) << StatusHalted, 32'(1) << StatusHalted);
    write_ok(RegCmd, CmdHaltClear);
    read_expect(RegStatus, 32'(1) << StatusHalted, 0);
    if (requests_done[KIND_HALT] != 1) fail("halt clear not done");

    // a halting violation in the cycle of the halt clear keeps the run halted
    @(negedge clk);
    halt_event = 1'b1;
    @(negedge clk);
    fork
      write_ok(RegCmd, CmdHaltClear);
      begin
        @(posedge halt_clear);
        repeat (2) @(negedge clk);
        halt_event = 1'b0;
      end
    join
    halt_event = 1'b0;
    read_expect(RegStatus, 32'(1) << StatusHalted, 32'(1) << StatusHalted);
    write_ok(RegCmd, CmdHaltClear);
    read_expect(RegStatus, 32'(1) << StatusHalted, 0);

    // two requests in one write are refused
    write_reg(RegCmd, CmdHaltClear | CmdBuilderReset);
    write_reg(RegCmd, CmdHaltClear | CmdRunClear);
    write_reg(RegCmd, CmdBuilderReset | CmdRunClear | CmdCounterClear);
    write_reg(RegCmd, 32'h1F);
    check_dt_total();
    if (requests_done[KIND_HALT] != 3) fail("halt clears not all done");
  endtask

  task automatic test_run_clear();
    logic [31:0] rdata;
    logic [31:0] snapshot_word;
    logic        error;

    // configuration to keep, and a snapshot taken before the run clear
    write_ok(RegCtrl, 1);
    write_ok(RegLinkEn, 32'h0000_0A5A);
    write_ok(RegHaltMask, 32'h0000_1234);
    write_ok(RegInjCtrl + 4 * 3, 32'h000A_B5C3);
    write_ok(RegIrqEnable, 32'h7F);
    write_ok(RegPattern + 16'h0400 * 5 + 4 * 17, 32'h0000_BEEF);
    other_fsm_fill = 4'h9;
    write_ok(RegCmd, CmdSnapshot);
    read_expect(RegSnapshot, '1, 32'h9999_9999);

    for (int round = 0; round < 6; round++) begin
      fill_cycles = round == 0 ? 540 : $urandom_range(200, 8);
      @(negedge clk);
      halt_event = 1'b1;
      @(negedge clk);
      halt_event = 1'b0;
      write_ok(RegCmd, CmdRunClear);
      case (round % 3)
        0: repeat (4) try_refused();
        1: begin
          // a snapshot during the run clear records the recovery state of its cycle,
          // once the core reset has ended the halt and its freeze
          idle(4);
          other_fsm_fill = 4'($urandom);
          write_ok(RegCmd, CmdSnapshot);
          snapshot_word = {16'h0, ~other_fsm_fill, model_fsm, 8'h0};
          read_expect(RegSnapshot + 16, 32'h0000_FF00, snapshot_word);
        end
        default: begin
          // a pattern access is held until the run clear is done
          apb(1'b0, RegPattern + 16'h0400 * 5 + 4 * 17, 0, rdata, error);
          if (error || rdata !== 32'h0000_BEEF) fail("pattern read during a run clear");
          if (model_busy) fail("pattern read completed during the run clear");
        end
      endcase
      wait_done();
      check_irq();
      check_dt_total();
      read_expect(RegStatus, 32'(1) << StatusHalted | 32'(1) << StatusFillDone,
                  32'(1) << StatusFillDone);
      write_ok(RegIrqStatus, IrqRunClearDone);
    end

    // configuration, pattern RAM and snapshot kept
    read_expect(RegCtrl, '1, 1);
    read_expect(RegLinkEn, '1, 32'h0000_0A5A);
    read_expect(RegHaltMask, '1, 32'h0000_1234);
    read_expect(RegInjCtrl + 4 * 3, '1, 32'h000A_B5C3);
    read_expect(RegSnapStatus, '1, 1);
    apb(1'b0, RegPattern + 16'h0400 * 5 + 4 * 17, 0, rdata, error);
    if (error || rdata !== 32'h0000_BEEF) fail("pattern word lost");
    if (requests_done[KIND_RUN] != 6) fail("run clears not all done");
  endtask

  // A write placed with its access phase exactly in the done cycle is refused, and
  // one in the next cycle is accepted.
  task automatic test_done_cycle();
    logic [31:0] rdata;
    logic        error;
    for (int hold = 1; hold < 6; hold++) begin
      for (int shift = 0; shift < 2; shift++) begin
        builder_hold = hold;
        write_ok(RegCmd, CmdBuilderReset);
        // The access phase of the write below lands hold + shift + 2 cycles after the
        // last one, and the builder reset is done hold + 2 cycles after it.
        repeat (hold + shift) @(negedge clk);
        apb(1'b1, RegCmd, CmdBuilderReset, rdata, error);
        if (error !== (shift == 0)) fail($sformatf("write at done offset %0d", shift));
        wait_done();
        write_ok(RegIrqStatus, IrqBuilderResetDone);
      end
    end
  endtask

  // Random requests, reads and clears, with random hold times.
  task automatic test_random(int unsigned operations);
    logic busy;
    repeat (operations) begin
      if ($urandom_range(9) == 0) choose_holds();
      fill_cycles = $urandom_range(120, 8);
      case ($urandom_range(
          9
      ))
        0, 1:
        write_reg(RegLinkReset, $urandom_range(3) == 0 ? $urandom : 32'($urandom_range(4095)));
        2: write_reg(RegCmd, $urandom & 32'h1F);
        3: write_reg(RegCmd, CmdBuilderReset);
        4: write_reg(RegCmd, $urandom_range(3) == 0 ? CmdRunClear : CmdHaltClear);
        5: read_status(busy);
        6: check_irq();
        7: write_reg(RegIrqStatus, $urandom & 32'h7F);
        8: check_dt_total();
        default: begin
          halt_event = 1'b1;
          idle($urandom_range(3));
          halt_event = 1'b0;
        end
      endcase
      if ($urandom_range(3) == 0) idle($urandom_range(20));
    end
    wait_done();
    check_irq();
    $display("done: %0d link, %0d builder, %0d run clear, %0d halt clear", requests_done[KIND_LINK],
             requests_done[KIND_BUILDER], requests_done[KIND_RUN], requests_done[KIND_HALT]);
    if (requests_done[KIND_LINK] == 0 || requests_done[KIND_BUILDER] == 0
        || requests_done[KIND_RUN] == 0 || requests_done[KIND_HALT] == 0)
      fail("a request kind never ran");
  endtask

  // Power-on reset in the middle of a run clear, and a request first after it.
  task automatic test_reset();
    for (int offset = 0; offset < 8; offset++) begin
      fill_cycles = 30;
      write_ok(RegCmd, CmdRunClear);
      repeat (offset) @(negedge clk);
      #2;
      rst_n = 1'b0;
      model_valid = 1'b0;
      #1;
      if (core_rst_n !== 1'b0 || por_rst_n !== 1'b0) fail("reset not taken at once");
      idle(2);
      rst_n = 1'b1;
      @(posedge por_rst_n);
      @(negedge clk);
      model_valid = 1'b1;
      write_ok(RegLinkReset, 32'h0000_0800);
      wait_done();
      check_irq();
      write_ok(RegCmd, CmdBuilderReset);
      wait_done();
      check_dt_total();
    end
  endtask

  // SEQUENCE
  initial begin
    start("random", "rcv_");
    cycle = 0;
    model_valid = 1'b0;
    u_apb.req = '0;
    link_ev = '{default: '0};
    events = '0;
    halt_event = 1'b0;
    other_fsm_fill = '0;
    fill_cycles = 16;
    choose_holds();
    model_reset();
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    @(posedge por_rst_n);
    wait (fill_done === 1'b1);
    case (test)
      "link_reset": test_link_reset();
      "builder_reset": test_builder_reset();
      "halt_clear": test_halt_clear();
      "run_clear": test_run_clear();
      "done_cycle": test_done_cycle();
      "reset": test_reset();
      "random": test_random(3000);
      default: fail({"unknown test ", test});
    endcase
    idle(4);
    finish_test();
  end

endmodule
