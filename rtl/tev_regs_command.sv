// Commands, snapshot capture and interrupt of the register file.
module tev_regs_command #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault
) (
    input logic clk,
    input logic rst_n,
    input logic write_enable,
    input tev_regs_pkg::reg_code_t target,
    input tev_regs_pkg::data_t write_data,
    // commands
    output tev_pkg::tev_cmd_t cmd,  // one-cycle pulses
    output logic counter_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    input tev_pkg::tev_rcv_t rcv,  // all but the run clear state
    /* verilator lint_on UNUSEDSIGNAL */
    // snapshot
    input logic halted,
    input tev_pkg::tev_fsm_t fsm,
    output tev_pkg::tev_fsm_t snapshot_fsm,
    output logic snapshot_valid,
    output logic snapshot_frozen,
    // interrupt
    input logic violation,
    input tev_pkg::link_ev_t link_ev[Cfg.NumLinks],
    input logic log_overflow,  // the trigger log dropped an entry
    output tev_regs_pkg::irq_bits_t irq_status,
    output tev_regs_pkg::irq_bits_t irq_enable,
    output logic irq
);

  import tev_pkg::*;
  import tev_regs_pkg::*;

  localparam int unsigned NumLinks = Cfg.NumLinks;

  // COMMANDS
  // The counter clear is registered once more, because it fans out to every counter.
  // It acts in the cycle after the access phase.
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
  logic halted_previous;
  logic halt_capture;
  logic snapshot_request;

  assign halt_capture = halted && !halted_previous;
  assign snapshot_request = command_write && write_data[CmdSnapshot] && !snapshot_frozen;
  assign snapshot_frozen = halted_previous;

  logic snapshot_load;

  assign snapshot_load = halt_capture || snapshot_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_previous <= 1'b0;
      snapshot_valid  <= 1'b0;
    end else begin
      halted_previous <= halted;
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

  assert property (irq == |(irq_status & irq_enable))
  else $error("tev_regs_command: irq differs from IRQ_STATUS & IRQ_ENABLE");

  assert property (|cmd |=> !(|cmd))
  else $error("tev_regs_command: command longer than one cycle");

  assert property ($onehot0({cmd.run_clear, cmd.halt_clear, cmd.builder_reset, |cmd.link_reset}))
  else $error("tev_regs_command: more than one recovery request forwarded");

  assert property ((cmd.run_clear || cmd.halt_clear || cmd.builder_reset || |cmd.link_reset)
                   |-> $past(
      !rcv.busy
  ))
  else $error("tev_regs_command: recovery request forwarded while another one runs");

  assert property (snapshot_frozen |=> $stable(snapshot_fsm) || $past(halt_capture))
  else $error("tev_regs_command: frozen snapshot changed");
`endif

endmodule
