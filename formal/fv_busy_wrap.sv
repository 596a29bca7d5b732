// Busy unit at the formal configuration, elaborated without its concurrent assertions.
module fv_busy_wrap
  import tev_pkg::*;
  import fv_pkg::*;
#(
    localparam tev_cfg_t Cfg = FvCfg,
    localparam int unsigned NumLinks = Cfg.NumLinks,
    localparam int unsigned NumSlots = Cfg.NumSlots,
    localparam int unsigned EventClaimWidth = $clog2(MaxLinks * PagesPerSecMax + 1)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   bc_strobe,
    input  tev_ctl_t                                               ctl,
    input  logic                                                   fill_done,
    input  logic                                                   recovery_active,
    input  logic                                                   halt_next,
    input  logic                                                   l0_take,
    input  slot_t                                                  l0_slot,
    input  logic        [       NumSlots-1:0]                      l1_drop,
    input  logic        [       NumSlots-1:0]                      slot_usable,
    input  logic                                                   all_free,
    input  logic        [       NumLinks-1:0]                      sec_done_valid,
    input  sec_done_t   [       NumLinks-1:0]                      sec_done,
    input  page_count_t                                            free_count,
    input  logic                                                   page_pop,
    output logic                                                   pages_ok,
    output logic        [   PageCountWidth:0]                      avail_pages,
    output logic                                                   run_idle,
    // internal state for the inductive invariants of the proof
    output logic        [   PageCountWidth:0]                      open_claims,
    output logic        [EventClaimWidth-1:0]                      claim,
    output logic        [       NumSlots-1:0]                      drop_q,
    output logic        [       NumSlots-1:0][EventClaimWidth-1:0] slot_claim
);

  // The unit's own concurrent assertions use implications that the Yosys frontend
  // does not take, so the unit is read here with assertions ignored and the harness
  // is read in a second pass with its own.

  sec_done_t sec_done_array[NumLinks];

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    assign sec_done_array[link] = sec_done[link];
  end

  // The outputs that no property reads are left open.
  tev_busy #(
      .Cfg(Cfg)
  ) u_dut (
      .sec_done   (sec_done_array),
      .busy_late  (),
      .busy       (),
      .busy_causes(),
      .free_slots (),
      .*
  );

  // INTERNAL STATE
  assign open_claims = (PageCountWidth + 1)'(u_dut.open_claims);
  assign claim       = u_dut.claim;
  assign drop_q      = u_dut.drop_q;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    assign slot_claim[slot] = u_dut.slot_claim[slot];
  end

endmodule
