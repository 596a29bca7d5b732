// Configuration registers of the register file, each group of flops behind its own clock gate.
module tev_regs_config #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault
) (
    input logic clk,
    input logic rst_n,
    input logic write_enable,
    input tev_regs_pkg::reg_code_t target,
    input tev_pkg::link_mask_t link_select,  // one-hot link of LINK_CAP, BC_OFFSET and INJ_CTRL
    input tev_regs_pkg::data_t write_data,
    output tev_pkg::tev_ctl_t ctl
);

  import tev_pkg::*;
  import tev_regs_pkg::*;

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned WindowMaxLsb = 16;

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
    value.page_reserve = 10'd108;  // one claim of twelve links at the default cap
    for (int unsigned reset_link = 0; reset_link < NumLinks; reset_link++) begin
      value.cap[reset_link] = 12'd1024;
    end
    return value;
  endfunction

  localparam tev_ctl_t CtlReset = ctl_reset_value();

  // CONFIGURATION
  // Every register, and every link's LINK_CAP, BC_OFFSET and INJ_CTRL, is a group of
  // flops loaded through its own clock gate, which replaces an enable multiplexer
  // per bit. The enables come from flops. A group is a contiguous field range of
  // tev_ctl_t, found from a mask of its fields.
  localparam int unsigned NumScalarGroups = 11;
  localparam int unsigned NumGroups = NumScalarGroups + 3 * NumLinks;
  localparam int unsigned CtlBits = $bits(tev_ctl_t);

  function automatic tev_ctl_t group_mask(int unsigned group);
    tev_ctl_t mask;
    mask = '0;
    case (group)
      0: begin
        mask.run_en = '1;
        mask.force_busy = '1;
      end
      1:  mask.link_en = '1;
      2:  mask.orbit_len = '1;
      3: begin
        mask.l1_win_min = '1;
        mask.l1_win_max = '1;
      end
      4:  mask.l1_timeout = '1;
      5: begin
        mask.l2_win_min = '1;
        mask.l2_win_max = '1;
      end
      6:  mask.l2_timeout = '1;
      7:  mask.link_timeout = '1;
      8:  mask.reaction_time = '1;
      9: begin
        mask.slot_reserve = '1;
        mask.page_reserve = '1;
      end
      10: mask.halt_mask = '1;
      default: begin
        if (group < NumScalarGroups + NumLinks) begin
          mask.cap[group-NumScalarGroups] = '1;
        end else if (group < NumScalarGroups + 2 * NumLinks) begin
          mask.bc_offset[group-NumScalarGroups-NumLinks] = '1;
        end else begin
          mask.inj[group-NumScalarGroups-2*NumLinks] = '1;
        end
      end
    endcase
    return mask;
  endfunction

  function automatic int unsigned mask_lsb(tev_ctl_t mask);
    for (int unsigned bit_index = 0; bit_index < CtlBits; bit_index++) begin
      if (mask[bit_index]) begin
        return bit_index;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned mask_width(tev_ctl_t mask);
    int unsigned width;
    width = 0;
    for (int unsigned bit_index = 0; bit_index < CtlBits; bit_index++) begin
      width += 32'(mask[bit_index]);
    end
    return width;
  endfunction

  function automatic reg_code_t group_code(int unsigned group);
    reg_code_t codes[NumScalarGroups];
    codes = '{
        RegCtrl,
        RegLinkEn,
        RegOrbitLen,
        RegL1Window,
        RegL1Timeout,
        RegL2Window,
        RegL2Timeout,
        RegLinkTimeout,
        RegReactionTime,
        RegReserve,
        RegHaltMask
    };
    if (group < NumScalarGroups) begin
      return codes[group];
    end else if (group < NumScalarGroups + NumLinks) begin
      return RegLinkCap;
    end else if (group < NumScalarGroups + 2 * NumLinks) begin
      return RegBcOffset;
    end
    return RegInjCtrl;
  endfunction

  // Every field as the write data sets it
  tev_ctl_t ctl_written;

  always_comb begin
    ctl_written = '0;
    ctl_written.run_en = write_data[CtrlRunEn];
    ctl_written.force_busy = write_data[CtrlForceBusy];
    ctl_written.link_en[NumLinks-1:0] = write_data[NumLinks-1:0];
    ctl_written.orbit_len = bc_cnt_t'(write_data);
    ctl_written.l1_win_min = write_data[TimeWidth-1:0];
    ctl_written.l1_win_max = write_data[WindowMaxLsb+:TimeWidth];
    ctl_written.l1_timeout = write_data[TimeWidth-1:0];
    ctl_written.l2_win_min = write_data[TimeWidth-1:0];
    ctl_written.l2_win_max = write_data[WindowMaxLsb+:TimeWidth];
    ctl_written.l2_timeout = write_data[TimeWidth-1:0];
    ctl_written.link_timeout = write_data[TimeWidth-1:0];
    ctl_written.reaction_time = write_data[TimeWidth-1:0];
    ctl_written.slot_reserve = write_data[0+:SlotWidth+1];
    ctl_written.page_reserve = write_data[ReservePageLsb+:PageCountWidth];
    ctl_written.halt_mask = write_data[NumViolCodes-1:0];
    for (int unsigned link = 0; link < NumLinks; link++) begin
      ctl_written.cap[link] = sec_len_t'(write_data);
      ctl_written.bc_offset[link] = bc_cnt_t'(write_data);
      ctl_written.inj[link] = write_data[$bits(inj_ctl_t)-1:0];
    end
  end

  logic [CtlBits-1:0] ctl_bits;
  logic [CtlBits-1:0] ctl_written_bits;
  logic [CtlBits-1:0] ctl_reset_bits;

  assign ctl_written_bits = ctl_written;
  assign ctl_reset_bits   = CtlReset;

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    localparam tev_ctl_t Mask = group_mask(group);
    localparam int unsigned Lsb = mask_lsb(Mask);
    localparam int unsigned Width = mask_width(Mask);
    localparam int unsigned Link = (group < NumScalarGroups) ? 0 :
        (group - NumScalarGroups) % NumLinks;

    if (Mask != tev_ctl_t'(((CtlBits + 1)'(1) << Width) - 1) << Lsb) begin : g_split
      $error("tev_regs_config: register group %0d is not one field range", group);
    end

    logic load;

    assign load = write_enable && target == group_code(
        group
    ) && (group < NumScalarGroups || link_select[Link]);

`ifdef SYNTHESIS
    logic gated_clk;

    tev_clock_gate u_gate (
        .clk      (clk),
        .enable   (load),
        .gated_clk(gated_clk)
    );

    always_ff @(posedge gated_clk or negedge rst_n) begin
      if (!rst_n) begin
        ctl_bits[Lsb+:Width] <= ctl_reset_bits[Lsb+:Width];
      end else begin
        ctl_bits[Lsb+:Width] <= ctl_written_bits[Lsb+:Width];
      end
    end
`else
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctl_bits[Lsb+:Width] <= ctl_reset_bits[Lsb+:Width];
      end else if (load) begin
        ctl_bits[Lsb+:Width] <= ctl_written_bits[Lsb+:Width];
      end
    end
`endif
  end

  // Fields outside the groups (links past NumLinks) keep their reset values.
  function automatic tev_ctl_t all_groups();
    tev_ctl_t mask;
    mask = '0;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      mask = mask | group_mask(group);
    end
    return mask;
  endfunction

  localparam logic [CtlBits-1:0] Grouped = all_groups();

  assign ctl = (ctl_bits & Grouped) | (ctl_reset_bits & ~Grouped);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar link = 0; link < NumLinks; link++) begin : g_cap_check
    assert property (ctl.cap[link] != 0 && 32'(ctl.cap[link]) <= Cfg.MaxCapWords)
    else $error("tev_regs_config: cap of link %0d out of range", link);
  end
`endif

endmodule
