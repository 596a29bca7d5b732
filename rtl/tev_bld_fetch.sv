// Event fetch stage of the builder: commands, close records, close lines and discard walks.
module tev_bld_fetch #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type bld_cmd_t = tev_pkg::bld_cmd_t,
    parameter type desc_rd_req_t = tev_pkg::desc_rd_req_t,
    parameter type desc_rd_rsp_t = tev_pkg::desc_rd_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic hold,  // builder reset: take nothing new
    input logic clear,  // builder reset done
    // commands
    input logic cmd_valid,
    input bld_cmd_t cmd,
    output logic cmd_ready,
    // descriptor store
    output logic desc_rd_valid,
    output desc_rd_req_t desc_rd,
    input logic desc_rd_ready,
    input logic desc_rsp_valid,
    input desc_rd_rsp_t desc_rsp,
    // close lines, line 0 of the first page of a section
    output logic close_rd_valid,
    output tev_pkg::page_t close_rd_page,
    input logic close_rd_ready,
    input logic close_rsp_valid,
    input tev_pkg::line_data_t close_rsp_line,
    // prepared readout, its trigger record left on the descriptor rows
    output logic prepared,
    output logic record_valid,  // the rows hold the trigger record
    output tev_pkg::trig_status_t record_status,
    output tev_pkg::link_mask_t record_mask,
    output tev_pkg::slot_t record_slot,
    input logic start,  // packer takes the prepared readout
    input logic record_release,  // trigger words sent
    input logic stream_held,  // packer word not taken
    // sections of the prepared readout
    input logic [Cfg.NumLinks-1:0] secs_free,  // no longer read for the running readout
    output tev_pkg::bld_sec_t secs[Cfg.NumLinks],
    // discard walk
    output logic next_valid,
    output tev_pkg::page_t next_page,
    input logic next_ready,
    input logic next_rsp_valid,
    input tev_pkg::page_t next_rsp_page,
    output logic free_valid,
    output tev_pkg::page_t free_page,
    input logic free_ready,
    output logic ack_valid,
    output tev_pkg::slot_t ack_slot,
    input logic ack_ready,
    output logic idle,
    output tev_pkg::fsm_state_t fsm
);

  import tev_pkg::*;

  localparam int unsigned LinksPerGroup = 3;
  localparam int unsigned NumGroups = (Cfg.NumLinks + LinksPerGroup - 1) / LinksPerGroup;
  localparam int unsigned GroupWidth = 3;

  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [Cfg.NumLinks-1:0] links_t;
  typedef logic [$bits(page_t)+1-1:0] sec_rec_head_t;

  typedef enum logic [2:0] {
    FetchIdle,
    FetchPrefetch,
    FetchPrefetchWait,
    FetchLoad,
    FetchWalkRead,
    FetchWalkWait,
    FetchWalk,
    FetchWalkAck
  } fetch_state_e;

  typedef enum logic [1:0] {
    WalkNextNone,
    WalkNextWait,
    WalkNextKnown
  } walk_next_e;

  function automatic link_id_t first_link(links_t links);
    link_id_t index;
    index = '0;
    for (int link = Cfg.NumLinks - 1; link >= 0; link--) begin
      if (links[link]) begin
        index = link_id_t'(link);
      end
    end
    return index;
  endfunction

  function automatic links_t group_links(group_t group);
    links_t links;
    for (int unsigned link = 0; link < Cfg.NumLinks; link++) begin
      links[link] = group_t'(link / LinksPerGroup) == group;
    end
    return links;
  endfunction

  fetch_state_e state_q;
  logic prepared_q;
  logic record_busy_q;
  logic rows_record_q;
  logic prep_q;  // sections of the next readout being read
  group_t load_group_q;
  logic load_asked_q;
  links_t close_wanted_q;  // record read, close line not asked for
  links_t close_asked_q;  // close line asked for, not returned
  logic close_lock_q;
  group_t walk_group_q;
  link_mask_t walk_mask_q;
  slot_t walk_slot_q;
  logic [1:0] walk_lane_q;
  page_t lane_page_q[LinksPerGroup];
  claim_t lane_pages_q[LinksPerGroup];
  logic [2:0] lane_close_q;  // length not known yet
  logic walk_asked_q;  // close line of the lane asked for
  walk_next_e walk_next_q;
  page_t walk_next_page_q;
  logic free_valid_q;
  page_t free_page_q;

  // ROWS OF A RESPONSE
  sec_rec_t rsp_rec[LinksPerGroup];
  // the CRC of a close line goes to the packer with the walk
  /* verilator lint_off UNUSEDSIGNAL */
  close_line_t rsp_close;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned lane = 0; lane < LinksPerGroup; lane++) begin
      rsp_rec[lane] = sec_rec_t'(desc_rsp.rows[lane][$bits(sec_rec_t)-1:0]);
    end
  end

  assign rsp_close = close_line_t'(close_rsp_line);

  // ACTIVE
  // No command is taken in reset or in the first cycle after it.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // DAQ HOLD
  // A discard goes ahead of the header words of a started readout only while the DAQ
  // holds the stream. Single cycles of backpressure from a full readout FIFO do not
  // count, because the header would then wait for the whole walk.
  localparam int unsigned HeldLimit = 3;
  localparam int unsigned HeldWidth = $clog2(HeldLimit + 1);

  logic [HeldWidth-1:0] held_q;
  logic                 daq_hold;

  assign daq_hold = held_q == HeldWidth'(HeldLimit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (!stream_held) begin
      held_q <= '0;
    end else if (!daq_hold) begin
      held_q <= held_q + 1'b1;
    end
  end

  // COMMAND INTAKE
  // The sections of the next readout are read group by group, each once the running
  // readout no longer needs those links, then their close lines, and the trigger
  // record last, so that it stays on the descriptor rows until the packer has sent
  // its words. A discard that takes the rows away from a started readout is followed
  // by a read of the record again for the words still to be sent.
  logic   idle_state;
  logic   take_prep;
  logic   take_load;
  logic   take_record;
  logic   take_reread;
  logic   take_discard;
  links_t load_links;

  assign idle_state = state_q == FetchIdle;
  assign load_links = group_links(load_group_q);
  assign take_prep = idle_state && active_q && cmd_valid && !hold &&
      (cmd.op == BLD_READOUT) && !prep_q && !prepared_q && !record_busy_q;
  assign take_load = idle_state && prep_q && !hold && (load_group_q < group_t'(NumGroups)) &&
      ((secs_free & load_links) == load_links);
  assign take_record = idle_state && prep_q && !hold && (load_group_q == group_t'(NumGroups)) &&
      (close_wanted_q == '0) && (close_asked_q == '0);
  assign take_reread = idle_state && record_busy_q && !rows_record_q && !hold;
  assign take_discard = idle_state && active_q && cmd_valid && !hold &&
      (cmd.op == BLD_DISCARD) && !prep_q && (!record_busy_q || (rows_record_q && daq_hold));
  assign cmd_ready = take_discard || start;

  // DESCRIPTOR READS
  logic desc_fire;

  always_comb begin
    desc_rd_valid = 1'b0;
    desc_rd       = '0;
    unique case (state_q)
      FetchPrefetch: begin
        desc_rd_valid = 1'b1;
        desc_rd.slot  = record_slot;
        desc_rd.group = '0;
      end
      FetchLoad: begin
        desc_rd_valid = !load_asked_q;
        desc_rd.slot  = record_slot;
        desc_rd.group = load_group_q + 1'b1;
      end
      FetchWalkRead: begin
        desc_rd_valid = walk_mask_q[LinksPerGroup-1:0] != '0;
        desc_rd.slot  = walk_slot_q;
        desc_rd.group = walk_group_q + 1'b1;
      end
      FetchIdle, FetchPrefetchWait, FetchWalkWait, FetchWalk, FetchWalkAck: ;
    endcase
  end

  assign desc_fire = desc_rd_valid && desc_rd_ready;

  // CLOSE LINE READS
  // An offer that was not taken stays until it is, also when a builder reset holds
  // the stage.
  logic load_rsp;
  logic prep_close_valid;
  logic walk_close_valid;
  logic close_fire;
  logic prep_close_rsp;
  logic walk_close_rsp;
  link_id_t close_issue_link;
  link_id_t close_rsp_link;
  logic walk_close_fire;

  assign load_rsp = (state_q == FetchLoad) && desc_rsp_valid;
  assign close_issue_link = first_link(close_wanted_q);
  assign close_rsp_link = first_link(close_asked_q);
  assign prep_close_valid = prep_q && (close_wanted_q != '0) && (!hold || close_lock_q);
  assign walk_close_valid = (state_q == FetchWalk) && lane_close_q[walk_lane_q] && !walk_asked_q;
  assign close_rd_valid = prep_close_valid || walk_close_valid;
  assign close_rd_page = prep_close_valid ? secs[close_issue_link].first_page :
      lane_page_q[walk_lane_q];
  assign close_fire = close_rd_valid && close_rd_ready;
  assign walk_close_fire = close_fire && !prep_close_valid;
  assign prep_close_rsp = close_rsp_valid && (close_asked_q != '0);
  assign walk_close_rsp = close_rsp_valid && (close_asked_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_lock_q <= 1'b0;
    end else begin
      close_lock_q <= prep_close_valid && !close_rd_ready;
    end
  end

  // WALK STEP
  // A page goes back only once its next pointer has been read, because the page
  // can be granted again and its next entry rewritten as soon as it is free.
  logic   lane_last;
  logic   lane_empty;
  logic   lane_ready;
  page_t  lane_page;
  claim_t lane_pages;
  logic   walk_push;
  logic   walk_lane_done;
  logic   walk_group_done;

  assign lane_page = lane_page_q[walk_lane_q];
  assign lane_pages = lane_pages_q[walk_lane_q];
  assign lane_ready = !lane_close_q[walk_lane_q];
  assign lane_empty = lane_ready && (lane_pages == '0);
  assign lane_last = lane_pages == claim_t'(1);
  assign walk_push      = (state_q == FetchWalk) && lane_ready && !lane_empty && !free_valid_q &&
      (lane_last || (walk_next_q == WalkNextKnown));
  assign walk_lane_done = (state_q == FetchWalk) && lane_empty;
  assign walk_group_done = ((state_q == FetchWalkRead) && !desc_rd_valid) ||
      (walk_lane_done && (walk_lane_q == 2'(LinksPerGroup - 1)));

  assign next_valid     = (state_q == FetchWalk) && lane_ready && !lane_empty && !lane_last &&
      (walk_next_q == WalkNextNone);
  assign next_page = lane_page;

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= FetchIdle;
      load_asked_q <= 1'b0;
      walk_group_q <= '0;
      walk_lane_q  <= '0;
      walk_next_q  <= WalkNextNone;
      walk_asked_q <= 1'b0;
    end else begin
      unique case (state_q)
        FetchIdle: begin
          if (take_load) begin
            state_q      <= FetchLoad;
            load_asked_q <= 1'b0;
          end else if (take_record || take_reread) begin
            state_q <= FetchPrefetch;
          end else if (take_discard) begin
            state_q      <= FetchWalkRead;
            walk_group_q <= '0;
          end
        end
        FetchPrefetch: begin
          if (desc_fire) begin
            state_q <= FetchPrefetchWait;
          end
        end
        FetchPrefetchWait: begin
          if (desc_rsp_valid) begin
            state_q <= FetchIdle;
          end
        end
        FetchLoad: begin
          if (desc_fire) begin
            load_asked_q <= 1'b1;
          end
          if (desc_rsp_valid) begin
            state_q <= FetchIdle;
          end
        end
        FetchWalkRead: begin
          if (desc_fire) begin
            state_q <= FetchWalkWait;
          end else if (walk_group_done) begin
            // no link of this group in the mask
            walk_group_q <= walk_group_q + 1'b1;
            if (walk_group_q == group_t'(NumGroups - 1)) begin
              state_q <= FetchWalkAck;
            end
          end
        end
        FetchWalkWait: begin
          if (desc_rsp_valid) begin
            state_q     <= FetchWalk;
            walk_lane_q <= '0;
          end
        end
        FetchWalk: begin
          if (walk_close_fire) begin
            walk_asked_q <= 1'b1;
          end
          if (walk_close_rsp) begin
            walk_asked_q <= 1'b0;
          end
          if (next_valid && next_ready) begin
            walk_next_q <= WalkNextWait;
          end
          if (next_rsp_valid) begin
            walk_next_q <= WalkNextKnown;
          end
          if (walk_push) begin
            walk_next_q <= WalkNextNone;
          end
          if (walk_lane_done) begin
            walk_lane_q <= walk_lane_q + 1'b1;
          end
          if (walk_group_done) begin
            walk_group_q <= walk_group_q + 1'b1;
            state_q <= (walk_group_q == group_t'(NumGroups - 1)) ? FetchWalkAck : FetchWalkRead;
          end
        end
        FetchWalkAck: begin
          if (ack_valid && ack_ready) begin
            state_q <= FetchIdle;
          end
        end
      endcase
    end
  end

  // PREPARED READOUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepared_q     <= 1'b0;
      record_busy_q  <= 1'b0;
      prep_q         <= 1'b0;
      load_group_q   <= '0;
      close_wanted_q <= '0;
      close_asked_q  <= '0;
    end else begin
      if (clear) begin
        prepared_q     <= 1'b0;
        record_busy_q  <= 1'b0;
        prep_q         <= 1'b0;
        close_wanted_q <= '0;
      end else begin
        if (take_prep) begin
          prep_q       <= 1'b1;
          load_group_q <= '0;
        end else if ((state_q == FetchPrefetchWait) && desc_rsp_valid && !record_busy_q) begin
          prep_q     <= 1'b0;
          prepared_q <= 1'b1;
        end else if (start) begin
          prepared_q <= 1'b0;
        end
        if (start) begin
          record_busy_q <= 1'b1;
        end else if (record_release) begin
          record_busy_q <= 1'b0;
        end
        if (load_rsp) begin
          load_group_q <= load_group_q + 1'b1;
        end
      end

      // sections with data of the loaded group want their close lines
      for (int unsigned link = 0; link < Cfg.NumLinks; link++) begin
        if (load_rsp && (group_t'(link / LinksPerGroup) == load_group_q) && record_mask[link] &&
            rsp_rec[link%LinksPerGroup].has_data) begin
          close_wanted_q[link] <= 1'b1;
        end
      end
      if (close_fire && prep_close_valid) begin
        close_wanted_q[close_issue_link] <= 1'b0;
        close_asked_q[close_issue_link]  <= 1'b1;
      end
      if (prep_close_rsp) begin
        close_asked_q[close_rsp_link] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_prep) begin
      record_status <= cmd.status;
      record_mask   <= cmd.link_mask;
      record_slot   <= cmd.slot;
    end
  end

  assign prepared = prepared_q;

  // RECORD ROWS
  // A read reaches the macro outputs two cycles after it is taken, so the rows stay
  // valid in the cycle after it.
  logic other_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_record_q <= 1'b0;
      other_read_q  <= 1'b0;
    end else begin
      other_read_q <= desc_fire && (state_q != FetchPrefetch);
      if (clear) begin
        rows_record_q <= 1'b0;
      end else if ((state_q == FetchPrefetchWait) && desc_rsp_valid) begin
        rows_record_q <= 1'b1;
      end else if (other_read_q) begin
        rows_record_q <= 1'b0;
      end
    end
  end

  assign record_valid = rows_record_q;

  // SECTIONS
  // The first page of each group of three is clocked when its records arrive, the
  // length and flags of each link also when its close line does. Flags of a section
  // with data come from the close line.
  typedef sec_rec_head_t [LinksPerGroup-1:0] head_group_t;
  typedef struct packed {
    sec_len_t   len;
    sec_flags_t flags;
  } sec_tail_t;

  for (genvar group = 0; group < NumGroups; group++) begin : g_sec_group
    head_group_t rows;
    head_group_t heads;

    for (genvar lane = 0; lane < LinksPerGroup; lane++) begin : g_row
      if (group * LinksPerGroup + lane < Cfg.NumLinks) begin : g_link
        assign rows[lane] = {
          record_mask[group*LinksPerGroup+lane] && rsp_rec[lane].has_data, rsp_rec[lane].first_page
        };
      end else begin : g_pad
        assign rows[lane] = '0;
      end
    end

    tev_gated_reg #(
        .data_t(head_group_t)
    ) u_heads (
        .clk   (clk),
        .enable(load_rsp && (load_group_q == group_t'(group))),
        .d     (rows),
        .q     (heads)
    );

    for (genvar lane = 0; lane < LinksPerGroup; lane++) begin : g_lane
      if (group * LinksPerGroup + lane < Cfg.NumLinks) begin : g_link
        localparam int unsigned Link = group * LinksPerGroup + lane;
        logic      tail_load;
        logic      tail_close;
        sec_tail_t tail_d;
        sec_tail_t tail;

        assign tail_load = load_rsp && (load_group_q == group_t'(group));
        assign tail_close = prep_close_rsp && (close_rsp_link == link_id_t'(Link));
        assign tail_d.len = tail_close ? rsp_close.len : '0;
        assign tail_d.flags = tail_close ? rsp_close.flags :
            (record_mask[Link] ? rsp_rec[lane].flags : '0);

        tev_gated_reg #(
            .data_t(sec_tail_t)
        ) u_tail (
            .clk   (clk),
            .enable(tail_load || tail_close),
            .d     (tail_d),
            .q     (tail)
        );

        assign secs[Link].has_data   = heads[lane][$bits(page_t)];
        assign secs[Link].first_page = heads[lane][$bits(page_t)-1:0];
        assign secs[Link].len        = tail.len;
        assign secs[Link].flags      = tail.flags;
      end
    end
  end

  // DISCARD CHAINS
  // The length of a section with data is in its close line, read before the walk.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_mask_q  <= '0;
      walk_slot_q  <= '0;
      lane_close_q <= '0;
      for (int unsigned lane = 0; lane < LinksPerGroup; lane++) begin
        lane_pages_q[lane] <= '0;
      end
    end else begin
      if (take_discard) begin
        walk_mask_q <= cmd.link_mask;
        walk_slot_q <= cmd.slot;
      end else if (walk_group_done) begin
        walk_mask_q <= walk_mask_q >> LinksPerGroup;
      end
      if ((state_q == FetchWalkWait) && desc_rsp_valid) begin
        for (int unsigned lane = 0; lane < LinksPerGroup; lane++) begin
          lane_close_q[lane] <= walk_mask_q[lane] && rsp_rec[lane].has_data;
          lane_pages_q[lane] <= '0;
        end
      end else if (walk_close_rsp) begin
        lane_close_q[walk_lane_q] <= 1'b0;
        lane_pages_q[walk_lane_q] <= claim_of_cap(rsp_close.len);
      end else if (walk_push) begin
        lane_pages_q[walk_lane_q] <= lane_pages - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == FetchWalkWait) && desc_rsp_valid) begin
      for (int unsigned lane = 0; lane < LinksPerGroup; lane++) begin
        lane_page_q[lane] <= rsp_rec[lane].first_page;
      end
    end else if (walk_push && !lane_last) begin
      lane_page_q[walk_lane_q] <= walk_next_page_q;
    end
    if (next_rsp_valid) begin
      walk_next_page_q <= next_rsp_page;
    end
  end

  // PAGE RETURN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else if (walk_push) begin
      free_valid_q <= 1'b1;
    end else if (free_ready) begin
      free_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_push) begin
      free_page_q <= lane_page;
    end
  end

  assign free_valid = free_valid_q;
  assign free_page  = free_page_q;

  // ACKNOWLEDGE
  assign ack_valid  = (state_q == FetchWalkAck) && !free_valid_q;
  assign ack_slot   = walk_slot_q;

  assign idle       = idle_state && (close_asked_q == '0) && !close_lock_q;
  assign fsm        = tev_pkg::fsm_state_t'(state_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (desc_rd_valid && !desc_rd_ready |=> desc_rd_valid && $stable(desc_rd))
  else $error("tev_bld_fetch: descriptor read dropped or changed");

  assert property (close_rd_valid && !close_rd_ready |=> close_rd_valid && $stable(close_rd_page))
  else $error("tev_bld_fetch: close line read dropped or changed");

  assert property (next_valid && !next_ready |=> next_valid && $stable(next_page))
  else $error("tev_bld_fetch: next read dropped or changed");

  assert property (free_valid && !free_ready |=> free_valid && $stable(free_page))
  else $error("tev_bld_fetch: page return dropped or changed");

  assert property (ack_valid && !ack_ready |=> ack_valid && $stable(ack_slot))
  else $error("tev_bld_fetch: acknowledge dropped or changed");

  assert property (start |-> prepared_q && (state_q == FetchIdle) && cmd_valid &&
                   (cmd.op == BLD_READOUT) && (cmd.slot == record_slot))
  else $error("tev_bld_fetch: readout taken without its prepared record");

  assert property (desc_rsp_valid |-> (state_q == FetchPrefetchWait) ||
                   (state_q == FetchLoad) || (state_q == FetchWalkWait))
  else $error("tev_bld_fetch: descriptor response not expected");

  assert property (close_rsp_valid |-> (close_asked_q != '0) ||
                   ((state_q == FetchWalk) && walk_asked_q))
  else $error("tev_bld_fetch: close line not expected");

  assert property (prep_close_valid |-> !walk_close_valid)
  else $error("tev_bld_fetch: close lines of a readout and of a discard at once");

  assert property (next_rsp_valid |-> (state_q == FetchWalk) && (walk_next_q == WalkNextWait))
  else $error("tev_bld_fetch: next response not expected");

  assert property (take_discard || take_prep |-> active_q)
  else $error("tev_bld_fetch: command taken in the first cycle after reset");

  assert property (cmd_ready |-> !hold)
  else $error("tev_bld_fetch: command taken during a builder reset");

  assert property (prepared_q |-> !desc_rd_valid && rows_record_q && !prep_q)
  else $error("tev_bld_fetch: rows of the prepared record overwritten");

  assert property (load_rsp |-> (secs_free & load_links) == load_links)
  else $error("tev_bld_fetch: sections loaded over those of the running readout");

  assert property (clear |-> state_q == FetchIdle)
  else $error("tev_bld_fetch: reset cleared a running fetch");

  // Pages of one discard are returned once each.
  logic [Cfg.NumPages-1:0] walk_freed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_freed_q <= '0;
    end else if (take_discard) begin
      walk_freed_q <= '0;
    end else if (walk_push) begin
      walk_freed_q[lane_page] <= 1'b1;
    end
  end

  assert property (walk_push |-> !walk_freed_q[lane_page])
  else $error("tev_bld_fetch: page %0d of a discard returned twice", lane_page);
`endif

endmodule
