// Descriptor store: trigger records and close records in three 64x64 macros.
module tev_desc_store #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type trig_wr_t = tev_pkg::trig_wr_t,
    parameter type sec_close_t = tev_pkg::sec_close_t,
    parameter type sec_done_t = tev_pkg::sec_done_t,
    parameter type desc_rd_req_t = tev_pkg::desc_rd_req_t,
    parameter type desc_rd_rsp_t = tev_pkg::desc_rd_rsp_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            trig_wr_valid,
    input  trig_wr_t                        trig_wr,
    output logic                            trig_wr_ready,
    input  logic         [Cfg.NumLinks-1:0] close_valid,
    input  sec_close_t                      close        [Cfg.NumLinks],
    output logic         [Cfg.NumLinks-1:0] close_ready,
    output logic         [Cfg.NumLinks-1:0] done_valid,
    output sec_done_t                       done         [Cfg.NumLinks],
    input  logic                            rd_valid,
    input  desc_rd_req_t                    rd_req,
    output logic                            rd_ready,
    output logic                            rd_rsp_valid,
    output desc_rd_rsp_t                    rd_rsp
);

  import tev_pkg::*;

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned NumMacros = 3;
  localparam int unsigned MacroRows = 64;
  localparam int unsigned AddrWidth = $clog2(MacroRows);
  localparam int unsigned LinksPerMacro = (Cfg.NumLinks + NumMacros - 1) / NumMacros;
  // The rows of one slot are padded to a power of two, so that the slot and the link
  // of a done are plain fields of the row address for any count of links.
  localparam int unsigned SlotRowsWidth = $clog2(LinksPerMacro);
  localparam int unsigned SlotRows = 1 << SlotRowsWidth;
  localparam int unsigned TrigRowBase = Cfg.NumSlots * SlotRows;
  localparam int unsigned ReadWaitLimit = 4;
  localparam int unsigned ReadWaitWidth = $clog2(ReadWaitLimit + 1);

  typedef logic [AddrWidth-1:0] addr_t;

  if (TrigRowBase + Cfg.NumSlots > MacroRows) begin : g_rows_check
    $error("tev_desc_store: descriptors do not fit the macros");
  end
  if (Cfg.DescReadLatency != 3) begin : g_latency_check
    $error("tev_desc_store: the macro pipeline gives a read latency of 3");
  end
  if (Cfg.NumLinks > NumMacros * (DescGroups - 1)) begin : g_groups_check
    $error("tev_desc_store: more links than read groups");
  end

  // ACTIVE
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // TRIGGER WRITE REGISTER
  // The trigger write is taken into a register at the input in every cycle once the
  // store is active, and goes to the macros from there in the next cycle. So no
  // path runs from trig_wr_valid or trig_wr to close_ready or rd_ready (R27): the
  // L0 admission of the control unit ends here. Only the valid bit is reset. The
  // record is loaded through a clock gate and is read only while trig_q_valid is
  // set, so it needs neither a hold multiplexer nor a reset; the gate enable is the
  // valid input alone, and a record loaded while the store is not active is never
  // used.
  logic     trig_take;
  logic     trig_q_valid;
  trig_wr_t trig_q;

  assign trig_take = active && trig_wr_valid;
  assign trig_wr_ready = active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_q_valid <= 1'b0;
    end else begin
      trig_q_valid <= trig_take;
    end
  end

  tev_gated_reg #(
      .data_t(trig_wr_t)
  ) u_trig_q (
      .clk   (clk),
      .enable(trig_wr_valid),
      .d     (trig_wr),
      .q     (trig_q)
  );

  // PORT PRIORITY
  // The registered trigger record write goes first and takes all three macros. A
  // read also needs all three and goes next when no close is waiting, or once it
  // has waited ReadWaitLimit cycles. Closes take what is left, one per macro. The
  // cycle after a read is kept free of reads, so rdata holds for the cycle of the
  // response. Every grant depends only on flops of the store and on the close and
  // read handshakes.
  logic                     read_take;
  logic                     read_gap;
  logic [ReadWaitWidth-1:0] read_wait;
  logic                     read_aged;

  assign read_aged = read_wait == ReadWaitWidth'(ReadWaitLimit);
  assign read_take     = active && rd_valid && !trig_q_valid && !read_gap &&
      (close_valid == '0 || read_aged);
  assign rd_ready = read_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_gap  <= 1'b0;
      read_wait <= '0;
    end else begin
      read_gap <= read_take;
      if (read_take || !rd_valid) begin
        read_wait <= '0;
      end else if (!read_aged) begin
        read_wait <= read_wait + 1'b1;
      end
    end
  end

  // CLOSE ARBITERS
  // Link l writes macro l mod 3 at row slot * SlotRows + l / 3.
  logic   [    NumMacros-1:0] macro_close;
  addr_t                      close_addr  [NumMacros];
  logic   [ DescRowWidth-1:0] close_data  [NumMacros];
  claim_t                     close_claim [NumMacros];
  logic   [LinksPerMacro-1:0] close_pick  [NumMacros];

  for (genvar macro = 0; macro < NumMacros; macro++) begin : g_close_arb
    logic [LinksPerMacro-1:0] macro_req;

    always_comb begin
      for (int unsigned index = 0; index < LinksPerMacro; index++) begin
        macro_req[index] = index * NumMacros + macro < NumLinks &&
            close_valid[index*NumMacros+macro];
      end
    end

    tev_rr_arb #(
        .N(LinksPerMacro)
    ) u_rr_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (macro_req),
        .advance(macro_close[macro]),
        .grant  (close_pick[macro])
    );

    assign macro_close[macro] = active && !trig_q_valid && !read_take && macro_req != '0;

    always_comb begin
      close_addr[macro]  = '0;
      close_data[macro]  = '0;
      close_claim[macro] = '0;
      for (int unsigned index = 0; index < LinksPerMacro; index++) begin
        if (index * NumMacros + macro < NumLinks && close_pick[macro][index]) begin
          close_addr[macro] = close_addr[macro] |
              addr_t'((32'(close[index*NumMacros+macro].slot) << SlotRowsWidth) + index);
          close_data[macro] = close_data[macro] | DescRowWidth'(close[index*NumMacros+macro].rec);
          close_claim[macro] = close_claim[macro] | close[index*NumMacros+macro].claim_return;
        end
      end
    end
  end

  always_comb begin
    close_ready = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      close_ready[link] = macro_close[link%NumMacros] && close_pick[link%NumMacros][link/NumMacros];
    end
  end

  // MACRO PINS
  desc_rows_t                    trig_rows;
  addr_t                         trig_addr;
  addr_t                         read_addr;
  logic       [   NumMacros-1:0] pin_en;
  logic       [   NumMacros-1:0] pin_we;
  addr_t                         pin_addr  [NumMacros];
  logic       [DescRowWidth-1:0] pin_wdata [NumMacros];
  logic       [DescRowWidth-1:0] macro_dout[NumMacros];

  assign trig_rows = pack_trig_rec(trig_q.rec);
  assign trig_addr = addr_t'(TrigRowBase + 32'(trig_q.slot));
  assign read_addr = (rd_req.group == '0) ? addr_t'(TrigRowBase + 32'(rd_req.slot)) :
      addr_t'((32'(rd_req.slot) << SlotRowsWidth) + 32'(rd_req.group) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_en <= '0;
    end else begin
      pin_en <= (trig_q_valid || read_take) ? '1 : macro_close;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned macro = 0; macro < NumMacros; macro++) begin
      pin_we[macro] <= !read_take;
      if (trig_q_valid) begin
        pin_addr[macro]  <= trig_addr;
        pin_wdata[macro] <= trig_rows[macro];
      end else if (read_take) begin
        pin_addr[macro] <= read_addr;
      end else begin
        pin_addr[macro]  <= close_addr[macro];
        pin_wdata[macro] <= close_data[macro];
      end
    end
  end

  for (genvar macro = 0; macro < NumMacros; macro++) begin : g_macro
    tev_ram_sp #(
        .Words(MacroRows),
        .Width(DescRowWidth)
    ) u_ram (
        .clk  (clk),
        .en   (pin_en[macro]),
        .we   (pin_we[macro]),
        .addr (pin_addr[macro]),
        .wdata(pin_wdata[macro]),
        .wmask('1),
        .rdata(macro_dout[macro])
    );
  end

  // READ RESPONSE
  // rdata changes only on a read, and no read reaches the macros in the cycle after
  // one, so the response is taken from the macros without a capture register.
  logic pin_read_valid;
  logic macro_read_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_read_valid   <= 1'b0;
      macro_read_valid <= 1'b0;
      rd_rsp_valid     <= 1'b0;
    end else begin
      pin_read_valid   <= read_take;
      macro_read_valid <= pin_read_valid;
      rd_rsp_valid     <= macro_read_valid;
    end
  end

  always_comb begin
    for (int unsigned macro = 0; macro < NumMacros; macro++) begin
      rd_rsp.rows[macro] = macro_dout[macro];
    end
  end

  // DONE
  // Reported the cycle after the close is taken. The write reaches the macro in
  // that cycle, ahead of any read transferred from then on. The slot and the link
  // of a done are read back from the close address in the pin flops, so only the
  // claim return is held per macro.
  logic   [NumMacros-1:0] pin_close;
  claim_t                 done_claim[NumMacros];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_close <= '0;
    end else begin
      pin_close <= macro_close;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned macro = 0; macro < NumMacros; macro++) begin
      if (macro_close[macro]) begin
        done_claim[macro] <= close_claim[macro];
      end
    end
  end

  always_comb begin
    for (int unsigned link = 0; link < NumLinks; link++) begin
      done_valid[link] = pin_close[link%NumMacros] &&
          (32'(pin_addr[link%NumMacros]) & (SlotRows - 1)) == link / NumMacros;
      done[link].slot = slot_t'(pin_addr[link%NumMacros] >> SlotRowsWidth);
      done[link].claim_return = done_claim[link%NumMacros];
    end
  end

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // In Verilator the $stable history of a generate loop is shared by its iterations,
  // so the close checks keep their own copies. They are left out of
  // synthesis.
`ifndef SYNTHESIS
  for (genvar link = 0; link < NumLinks; link++) begin : g_link_assert
    sec_close_t link_close;
    sec_close_t held_close;
    logic       held_wait;

    assign link_close = close[link];

    always_ff @(posedge clk) begin
      held_close <= link_close;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_wait <= 1'b0;
      end else begin
        held_wait <= close_valid[link] && !close_ready[link];
      end
    end

    assert property (held_wait |-> close_valid[link] && link_close == held_close)
    else $error("tev_desc_store: close of link %0d dropped or changed", link);

    assert property (close_ready[link] |-> !trig_q_valid && !read_take)
    else $error("tev_desc_store: close of link %0d beat a registered trigger write or read", link);
  end
`endif

  for (genvar macro = 0; macro < NumMacros; macro++) begin : g_macro_assert
    logic [NumLinks-1:0] macro_links;

    always_comb begin
      for (int unsigned link = 0; link < NumLinks; link++) begin
        macro_links[link] = link % NumMacros == macro;
      end
    end

    assert property ($onehot0(close_ready & macro_links))
    else $error("tev_desc_store: two closes at macro %0d", macro);

    // A close waiting at a macro is taken unless a registered trigger write or a
    // read has the macros, whatever the trigger write of the cycle.
    assert property (active && !trig_q_valid && !read_take && (close_valid & macro_links) != '0
                     |-> (close_ready & macro_links) != '0)
    else $error("tev_desc_store: close at macro %0d held back", macro);
  end

  assert property (trig_wr_valid && !trig_wr_ready |=> trig_wr_valid && $stable(trig_wr))
  else $error("tev_desc_store: trigger write dropped or changed before it was taken");

  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_req))
  else $error("tev_desc_store: read dropped or changed before it was taken");

  assert property (rd_valid |-> 32'(rd_req.group) < DescGroups)
  else $error("tev_desc_store: read group %0d out of range", rd_req.group);

  assert property (trig_wr_valid && active |-> trig_wr_ready)
  else $error("tev_desc_store: trigger write not taken at once");

  // The write taken in one cycle is the registered write of the next, and every
  // registered write reaches all three macros at the end of its cycle.
  assert property (trig_wr_valid && trig_wr_ready |=> trig_q_valid && trig_q == $past(trig_wr))
  else $error("tev_desc_store: trigger write not registered");

  assert property (trig_q_valid |-> $past(trig_wr_valid && trig_wr_ready))
  else $error("tev_desc_store: registered trigger write without a write");

  assert property (trig_q_valid |=> pin_en == '1 && pin_we == '1)
  else $error("tev_desc_store: registered trigger write did not reach the macros");

  // A registered write blocks every close and read of its cycle, and the grants
  // depend on nothing else of the trigger port: neither trig_wr_valid nor trig_wr
  // appears in close_ready or rd_ready (see also the close check per macro).
  assert property (trig_q_valid |-> !rd_ready && close_ready == '0)
  else $error("tev_desc_store: close or read beside a registered trigger write");

  // a read that has waited ReadWaitLimit cycles goes ahead of the closes
  assert property (active && rd_valid && !trig_q_valid && !read_gap &&
                   (close_valid == '0 || read_aged) |-> rd_ready)
  else $error("tev_desc_store: read held back");

  assert property (rd_ready |-> !trig_q_valid && (close_valid == '0 || read_aged))
  else $error("tev_desc_store: read beat a write it must wait for");

  // A read of a trigger record in the cycle the record of its slot is written
  // reaches the macros a cycle before the registered write and returns the record
  // before it. The control unit writes a record only at the L0 of a free slot, and
  // the builder reads it only while the slot is stored or read out, so this never
  // happens. A read of the cycle after the write is refused (above), and every
  // later read sees the new record.
  assert property (rd_valid && rd_ready && rd_req.group == '0 |->
                   !(trig_wr_valid && trig_wr.slot == rd_req.slot))
  else $error("tev_desc_store: record of slot %0d read as it is written", rd_req.slot);

  assert property (rd_ready |=> !rd_ready)
  else $error("tev_desc_store: reads in consecutive cycles");

  assert property (rd_valid && rd_ready |-> ##3 rd_rsp_valid)
  else $error("tev_desc_store: read data late");

  assert property (rd_rsp_valid |-> $past(rd_valid && rd_ready, 3))
  else $error("tev_desc_store: read data without a read");

endmodule
