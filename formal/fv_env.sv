// Neighbour models shared by the formal harnesses.

// The run starts in reset; later resets are free.
module fv_reset_start (
    input logic clk,
    input logic rst_n
);

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

endmodule

// Registers that both control-path harnesses drive, the others zero. The caps are
// locked while events are in flight and are held for the whole run.
module fv_registers
  import tev_pkg::*;
  import fv_pkg::*;
#(
    parameter int unsigned NumLinks = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         run_en,
    input  logic                         force_busy,
    input  logic     [NumLinks-1:0]      link_en,
    input  logic     [         2:0]      reaction_time,
    input  logic     [         1:0]      slot_reserve,
    input  logic     [         1:0]      page_reserve,
    input  logic     [NumLinks-1:0][1:0] cap_pick,
    output tev_ctl_t                     ctl,
    output claim_t   [NumLinks-1:0]      link_claim
);

  logic [NumLinks-1:0][1:0] cap_held;

  always_ff @(posedge clk) begin
    cap_held <= cap_pick;
  end

  assume property (@(posedge clk) !rst_n || cap_pick == cap_held);

  always_comb begin
    ctl               = '0;
    ctl.run_en        = run_en;
    ctl.force_busy    = force_busy;
    ctl.link_en       = link_mask_t'(link_en);
    ctl.reaction_time = bunch_time_t'(reaction_time);
    ctl.slot_reserve  = (SlotWidth + 1)'(slot_reserve);
    ctl.page_reserve  = page_count_t'(page_reserve);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      ctl.cap[link]    = fv_cap(cap_pick[link]);
      link_claim[link] = fv_claim(ctl.cap[link]);
    end
  end

endmodule

// Page allocator seen from the control path. It holds Pages pages: free, spares of
// the links, or in chains that the builder returns. A pop refills one used spare,
// lowest link first. The fill is shortened to one step, as nothing is taken before
// it is done.
module fv_page_pool
  import tev_pkg::*;
#(
    parameter int unsigned NumLinks = 2,
    parameter int unsigned SparePages = 2,
    parameter int unsigned Pages = 10,
    localparam int unsigned SpareWidth = $clog2(SparePages + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic fill_pick,
    input logic pop_pick,
    input logic push_pick,
    input logic [NumLinks-1:0] consume,  // a link uses a spare
    output logic fill_done,
    output page_count_t free_count,
    output logic page_pop,
    output logic page_push,
    output logic [NumLinks-1:0][SpareWidth-1:0] owed  // spares used, refill not yet granted
);

  localparam int unsigned FreeAtFill = Pages - NumLinks * SparePages;

  typedef logic [SpareWidth-1:0] spare_count_t;

  page_count_t                chains;
  page_count_t                spares_used;
  logic        [NumLinks-1:0] refill;
  logic                       owed_any;

  always_comb begin
    refill      = '0;
    owed_any    = 1'b0;
    spares_used = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      if (owed[link] != '0 && !owed_any) begin
        refill[link] = page_pop;
        owed_any     = 1'b1;
      end
      spares_used = spares_used + page_count_t'(owed[link]);
    end
  end

  assign page_pop  = pop_pick && fill_done && owed_any && free_count != '0;
  assign page_push = push_pick && fill_done && chains != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= '0;
      fill_done  <= 1'b0;
      chains     <= '0;
      owed       <= '0;
    end else begin
      if (!fill_done) begin
        if (fill_pick) begin
          fill_done  <= 1'b1;
          free_count <= page_count_t'(FreeAtFill);
        end
      end else begin
        free_count <= free_count + page_count_t'(page_push) - page_count_t'(page_pop);
      end
      chains <= chains - page_count_t'(page_push) + page_count_t'($countones(consume));
      for (int unsigned link = 0; link < NumLinks; link++) begin
        owed[link] <= owed[link] + spare_count_t'(consume[link]) - spare_count_t'(refill[link]);
      end
    end
  end

  // INDUCTIVE INVARIANTS
  // No page is made or lost, and a link uses no spare it does not have.
  assert property (@(posedge clk) !rst_n || fill_done ||
      (free_count == '0 && chains == '0 && spares_used == '0));
  assert property (@(posedge clk) !rst_n || !fill_done ||
      32'(free_count) + 32'(chains) == FreeAtFill + 32'(spares_used));

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    assert property (@(posedge clk) !rst_n || owed[link] <= SparePages);
  end

endmodule
