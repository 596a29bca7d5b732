// Event fetch stage of the builder: commands, descriptors and discard walks.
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
    // prepared readout, its trigger record left on the descriptor rows
    output logic prepared,
    output logic record_valid,  // the rows hold the trigger record
    output tev_pkg::trig_status_t record_status,
    output tev_pkg::link_mask_t record_mask,
    output tev_pkg::slot_t record_slot,
    input logic start,  // packer takes the prepared readout
    input logic record_release,  // trigger words sent
    input logic record_ending,  // the last trigger words follow
    input logic stream_held,  // packer word not taken
    output logic descs_pending,  // descriptors of the running readout not all read
    // descriptors of the running readout
    output tev_pkg::sec_desc_t descs[Cfg.NumLinks],
    output logic [Cfg.NumLinks-1:0] desc_loaded,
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
  localparam int unsigned PageWords = WordsPerPage;
  localparam int unsigned PagesWidth = $clog2(Cfg.MaxCapWords / PageWords + 1);
  localparam int unsigned PageShift = $clog2(PageWords);

  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [PagesWidth-1:0] pages_t;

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

  fetch_state_e       state_q;
  logic               prepared_q;
  logic               record_busy_q;
  group_t             issue_group_q;
  group_t             rsp_group_q;
  group_t             walk_group_q;
  link_mask_t         walk_mask_q;
  slot_t              walk_slot_q;
  logic         [1:0] walk_lane_q;
  page_t              lane_page_q      [LinksPerGroup];
  pages_t             lane_pages_q     [LinksPerGroup];
  walk_next_e         walk_next_q;
  page_t              walk_next_page_q;
  logic               free_valid_q;
  page_t              free_page_q;

  // COMMAND INTAKE
  logic               take_discard;
  logic               take_prefetch;

  // The trigger record is not copied. It stays on the descriptor rows from the
  // prefetch until the packer has sent its words. The section descriptors are read
  // after that, or earlier when the stream holds the packer or a builder reset
  // comes, and then the record is read again for the words still to be sent.
  logic               loaded;
  logic               load_go;
  logic               take_reread;
  logic               rows_record_q;

  assign loaded = &desc_loaded;
  assign load_go = (state_q == FetchIdle) && record_busy_q && !loaded &&
      (record_ending || record_release || stream_held || hold);
  assign take_reread = (state_q == FetchIdle) && record_busy_q && loaded && !rows_record_q && !hold;
  assign take_discard = (state_q == FetchIdle) && cmd_valid && !hold &&
      !(record_busy_q && (!loaded || !rows_record_q)) && (cmd.op == BLD_DISCARD);
  assign take_prefetch = (state_q == FetchIdle) && cmd_valid && !hold &&
      (cmd.op == BLD_READOUT) && !prepared_q && !record_busy_q;
  assign cmd_ready = take_discard || start;
  assign descs_pending = (state_q == FetchLoad) || (record_busy_q && !loaded);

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
        desc_rd_valid = issue_group_q < group_t'(NumGroups);
        desc_rd.slot  = record_slot;
        desc_rd.group = issue_group_q + 1'b1;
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

  // WALK STEP
  // A page goes back only once its next pointer has been read, because the page
  // can be granted again and its next entry rewritten as soon as it is free.
  logic   lane_last;
  logic   lane_empty;
  page_t  lane_page;
  pages_t lane_pages;
  logic   walk_push;
  logic   walk_lane_done;
  logic   walk_group_done;

  assign lane_page = lane_page_q[walk_lane_q];
  assign lane_pages = lane_pages_q[walk_lane_q];
  assign lane_empty = lane_pages == '0;
  assign lane_last = lane_pages == pages_t'(1);
  assign walk_push      = (state_q == FetchWalk) && !lane_empty && !free_valid_q &&
      (lane_last || (walk_next_q == WalkNextKnown));
  assign walk_lane_done = (state_q == FetchWalk) && lane_empty;
  assign walk_group_done = ((state_q == FetchWalkRead) && !desc_rd_valid) ||
      (walk_lane_done && (walk_lane_q == 2'(LinksPerGroup - 1)));

  assign next_valid     = (state_q == FetchWalk) && !lane_empty && !lane_last &&
      (walk_next_q == WalkNextNone);
  assign next_page = lane_page;

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= FetchIdle;
      issue_group_q <= '0;
      rsp_group_q   <= '0;
      walk_group_q  <= '0;
      walk_lane_q   <= '0;
      walk_next_q   <= WalkNextNone;
    end else begin
      unique case (state_q)
        FetchIdle: begin
          if (load_go) begin
            state_q       <= FetchLoad;
            issue_group_q <= '0;
            rsp_group_q   <= '0;
          end else if (take_prefetch || take_reread) begin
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
            issue_group_q <= issue_group_q + 1'b1;
          end
          if (desc_rsp_valid) begin
            rsp_group_q <= rsp_group_q + 1'b1;
            if (rsp_group_q == group_t'(NumGroups - 1)) begin
              state_q <= FetchIdle;
            end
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

  // PREPARED RECORD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepared_q    <= 1'b0;
      record_busy_q <= 1'b0;
    end else begin
      if (clear) begin
        prepared_q    <= 1'b0;
        record_busy_q <= 1'b0;
      end else begin
        if ((state_q == FetchPrefetchWait) && desc_rsp_valid && !record_busy_q) begin
          prepared_q <= 1'b1;
        end else if (start) begin
          prepared_q <= 1'b0;
        end
        if (start) begin
          record_busy_q <= 1'b1;
        end else if (record_release) begin
          record_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_prefetch) begin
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

  // SECTION DESCRIPTORS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_loaded <= '0;
    end else if (start) begin
      desc_loaded <= '0;
    end else if ((state_q == FetchLoad) && desc_rsp_valid) begin
      for (int unsigned link = 0; link < Cfg.NumLinks; link++) begin
        if (rsp_group_q == group_t'(link / LinksPerGroup)) begin
          desc_loaded[link] <= 1'b1;
        end
      end
    end
  end

  // Each group of three descriptors is clocked only when its rows arrive.
  typedef sec_desc_t [LinksPerGroup-1:0] desc_group_t;

  for (genvar group = 0; group < NumGroups; group++) begin : g_desc_group
    desc_group_t rows;
    desc_group_t group_descs;

    for (genvar lane = 0; lane < LinksPerGroup; lane++) begin : g_row
      assign rows[lane] = unpack_sec_desc(desc_rsp.rows[lane]);
    end

    tev_gated_reg #(
        .data_t(desc_group_t)
    ) u_descs (
        .clk   (clk),
        .enable((state_q == FetchLoad) && desc_rsp_valid && (rsp_group_q == group_t'(group))),
        .d     (rows),
        .q     (group_descs)
    );

    for (genvar lane = 0; lane < LinksPerGroup; lane++) begin : g_lane
      if (group * LinksPerGroup + lane < Cfg.NumLinks) begin : g_link
        assign descs[group*LinksPerGroup+lane] = group_descs[lane];
      end
    end
  end

  // DISCARD CHAINS
  sec_desc_t rsp_desc[LinksPerGroup];

  always_comb begin
    for (int unsigned lane = 0; lane < LinksPerGroup; lane++) begin
      rsp_desc[lane] = unpack_sec_desc(desc_rsp.rows[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_mask_q <= '0;
      walk_slot_q <= '0;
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
          lane_pages_q[lane] <= walk_mask_q[lane] ?
              pages_t'((32'(rsp_desc[lane].len) + PageWords - 1) >> PageShift) : '0;
        end
      end else if (walk_push) begin
        lane_pages_q[walk_lane_q] <= lane_pages - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == FetchWalkWait) && desc_rsp_valid) begin
      for (int unsigned lane = 0; lane < LinksPerGroup; lane++) begin
        lane_page_q[lane] <= rsp_desc[lane].first_page;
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

  assign idle       = state_q == FetchIdle;
  assign fsm        = tev_pkg::fsm_state_t'(state_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (desc_rd_valid && !desc_rd_ready |=> desc_rd_valid && $stable(desc_rd))
  else $error("tev_bld_fetch: descriptor read dropped or changed");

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

  assert property (next_rsp_valid |-> (state_q == FetchWalk) && (walk_next_q == WalkNextWait))
  else $error("tev_bld_fetch: next response not expected");

  assert property (cmd_ready |-> !hold)
  else $error("tev_bld_fetch: command taken during a builder reset");

  assert property (prepared_q |-> !desc_rd_valid && rows_record_q)
  else $error("tev_bld_fetch: rows of the prepared record overwritten");

  assert property (desc_fire && (state_q == FetchPrefetch) |-> !prepared_q)
  else $error("tev_bld_fetch: record read for a prepared readout");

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
