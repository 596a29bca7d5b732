// Recovery controller: link reset, builder reset, run clear and halt clear, one at a time.
module tev_recovery #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type cmd_t = tev_pkg::tev_cmd_t,
    parameter type rcv_t = tev_pkg::tev_rcv_t
) (
    input  logic                clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  cmd_t                req,                   // one-cycle pulses, one request
    output rcv_t                rcv,
    output logic                halt_clear,
    output logic                builder_reset_req,
    input  logic                builder_reset_active,
    output tev_pkg::link_mask_t link_reset_req,
    input  tev_pkg::link_mask_t link_reset_active,
    output logic                core_clear,            // into the core reset synchronizer
    input  logic                core_rst_n,
    input  logic                fill_done,
    output logic                rdo_abort,
    output logic                recovery_active,       // busy cause recovery
    output tev_pkg::fsm_state_t fsm
);

  import tev_pkg::*;

  localparam int unsigned NumLinks = Cfg.NumLinks;

  typedef enum logic [2:0] {
    ST_IDLE          = 3'd0,
    ST_LINK_RESET    = 3'd1,
    ST_BUILDER_RESET = 3'd2,
    ST_RUN_CLEAR     = 3'd3,
    ST_RUN_RELEASE   = 3'd4,
    ST_RUN_FILL      = 3'd5
  } state_e;

  // REQUESTS
  link_mask_t link_mask;
  logic       link_request;
  logic       any_request;

  assign link_mask = req.link_reset & link_mask_t'((1 << NumLinks) - 1);
  assign link_request = |link_mask;
  assign any_request = link_request || req.builder_reset || req.run_clear || req.halt_clear;

  // The register file forwards a request only while none runs, so the reset requests
  // go straight to the units and act in the cycle after the APB write.
  assign halt_clear = req.halt_clear;
  assign builder_reset_req = req.builder_reset;
  assign link_reset_req = link_mask;

  // SEQUENCE
  state_e state;
  state_e state_next;
  logic   link_done;
  logic   builder_done;
  logic   run_done;

  always_comb begin
    state_next   = state;
    link_done    = 1'b0;
    builder_done = 1'b0;
    run_done     = 1'b0;
    case (state)
      ST_IDLE: begin
        if (link_request) begin
          state_next = ST_LINK_RESET;
        end else if (req.builder_reset) begin
          state_next = ST_BUILDER_RESET;
        end else if (req.run_clear) begin
          state_next = ST_RUN_CLEAR;
        end
      end

      // The units raise reset_active in the cycle after reset_req, so the wait
      // starts with it high.
      ST_LINK_RESET: begin
        if (!(|link_reset_active)) begin
          link_done  = 1'b1;
          state_next = ST_IDLE;
        end
      end

      ST_BUILDER_RESET: begin
        if (!builder_reset_active) begin
          builder_done = 1'b1;
          state_next   = ST_IDLE;
        end
      end

      ST_RUN_CLEAR: begin
        if (!core_rst_n) begin
          state_next = ST_RUN_RELEASE;
        end
      end

      ST_RUN_RELEASE: begin
        if (core_rst_n) begin
          state_next = ST_RUN_FILL;
        end
      end

      ST_RUN_FILL: begin
        if (fill_done) begin
          run_done   = 1'b1;
          state_next = ST_IDLE;
        end
      end

      default: state_next = ST_IDLE;
    endcase
  end

  // core_clear and rdo_abort leave from flops, because core_clear feeds the reset
  // synchronizer of the core units.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      core_clear <= 1'b0;
      rdo_abort  <= 1'b0;
    end else begin
      state      <= state_next;
      core_clear <= state_next == ST_RUN_CLEAR;
      rdo_abort  <= state == ST_IDLE && state_next == ST_RUN_CLEAR;
    end
  end

  // OUTPUTS
  logic running;
  logic run_clear_running;

  assign running = state != ST_IDLE;
  assign run_clear_running = state == ST_RUN_CLEAR || state == ST_RUN_RELEASE
                          || state == ST_RUN_FILL;

  assign recovery_active = running || link_request || req.builder_reset || req.run_clear;
  assign fsm = fsm_state_t'(state);

  // busy and run_clear_active leave the state flops without the request terms, so
  // no path runs from the command flops of the register file back into it. They
  // are low in the request cycle, in which the register file has no access phase.
  always_comb begin
    rcv                    = '0;
    rcv.busy               = running;
    rcv.run_clear_active   = run_clear_running;
    rcv.builder_reset_done = builder_done;
    rcv.link_reset_done    = link_done;
    rcv.run_clear_done     = run_done;
    rcv.counter_clear      = run_done;
  end

  // ASSERTIONS
  // Yosys reads only single-expression assertions, so these are left out of synthesis.
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The longest request is a builder reset, at most 7,880 cycles by the
  // specification's bound.
  localparam int unsigned DoneBound = 8192;

  int unsigned running_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_cycles <= 0;
    end else if (state_next == ST_IDLE) begin
      running_cycles <= 0;
    end else begin
      running_cycles <= running_cycles + 1;
    end
  end

  assert property ($onehot0({link_request, req.builder_reset, req.run_clear, req.halt_clear}))
  else $error("tev_recovery: more than one request in a cycle");

  assert property (running |-> !any_request)
  else $error("tev_recovery: request while another one runs");

  assert property (running_cycles < DoneBound)
  else $error("tev_recovery: request not done within %0d cycles", DoneBound);

  assert property (core_clear |-> state == ST_RUN_CLEAR)
  else $error("tev_recovery: core clear outside a run clear");

  assert property (rdo_abort |-> state == ST_RUN_CLEAR && $past(state) == ST_IDLE)
  else $error("tev_recovery: readout abort outside the start of a run clear");

  assert property (state == ST_RUN_FILL && $past(state) == ST_RUN_RELEASE |-> !fill_done)
  else $error("tev_recovery: fill done right after the core reset");

  assert property ($onehot0({link_done, builder_done, run_done}))
  else $error("tev_recovery: two requests done in one cycle");

  assert property (state == ST_IDLE && link_request |=> (link_reset_active & $past(
      link_mask
  )) == $past(
      link_mask
  ))
  else $error("tev_recovery: link reset not active in the cycle after the request");

  assert property (state == ST_IDLE && req.builder_reset |=> builder_reset_active)
  else $error("tev_recovery: builder reset not active in the cycle after the request");

  // busy and run clear state from the state flops alone
  assert property ($stable(state) |-> $stable(rcv.busy) && $stable(rcv.run_clear_active))
  else $error("tev_recovery: busy or run clear state changed without a state change");

  assert property (any_request |-> !rcv.busy && !rcv.run_clear_active)
  else $error("tev_recovery: busy raised in the request cycle");

  assert property (any_request && !req.halt_clear |=> rcv.busy)
  else $error("tev_recovery: busy not raised in the cycle after the request");

  assert property (req.run_clear |=> rcv.run_clear_active)
  else $error("tev_recovery: run clear not active in the cycle after the request");

  assert property (link_done || builder_done || run_done |=> !rcv.busy && !rcv.run_clear_active)
  else $error("tev_recovery: busy after the done cycle");
`endif

endmodule
