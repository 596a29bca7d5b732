// Event builder: event fetch, line fetch and packer, with the builder reset.
module tev_builder #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type bld_cmd_t = tev_pkg::bld_cmd_t,
    parameter type bld_ack_t = tev_pkg::bld_ack_t,
    parameter type desc_rd_req_t = tev_pkg::desc_rd_req_t,
    parameter type desc_rd_rsp_t = tev_pkg::desc_rd_rsp_t,
    parameter type mem_rd_req_t = tev_pkg::mem_rd_req_t,
    parameter type mem_rd_rsp_t = tev_pkg::mem_rd_rsp_t,
    parameter type next_rd_req_t = tev_pkg::next_rd_req_t,
    parameter type next_rd_rsp_t = tev_pkg::next_rd_rsp_t,
    parameter type bld_word_t = tev_pkg::bld_word_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                reset_req,       // builder reset pulse
    output logic                reset_active,
    output logic                idle,            // no command held, no walk, nothing in flight
    input  logic                cmd_valid,
    input  bld_cmd_t            cmd,
    output logic                cmd_ready,
    output logic                ack_valid,
    output bld_ack_t            ack,
    output logic                desc_rd_valid,
    output desc_rd_req_t        desc_rd,
    input  logic                desc_rd_ready,
    input  logic                desc_rsp_valid,
    input  desc_rd_rsp_t        desc_rsp,
    output logic                mem_rd_valid,
    output mem_rd_req_t         mem_rd,
    input  logic                mem_rd_ready,
    input  logic                mem_rsp_valid,
    input  mem_rd_rsp_t         mem_rsp,
    output logic                next_rd_valid,
    output next_rd_req_t        next_rd,
    input  logic                next_rd_ready,
    input  logic                next_rsp_valid,
    input  next_rd_rsp_t        next_rsp,
    output logic                free_valid,
    output tev_pkg::page_t      free_page,
    input  logic                free_ready,
    output logic                out_valid,
    output bld_word_t           out_word,
    input  logic                out_ready,
    output logic                out_abort,       // cut the open fragment in the readout interface
    output tev_pkg::fsm_state_t fsm_fetch,
    output tev_pkg::fsm_state_t fsm_lines,
    output tev_pkg::fsm_state_t fsm_pack
);

  import tev_pkg::*;

  // BUILDER RESET
  // The reset waits for a running discard, cuts the readout in progress and returns
  // its pages, then drops what was fetched ahead and ends. Nothing here waits for
  // the readout interface, which closes the cut fragment on its own.
  // The request comes combinationally from the command register through the recovery
  // controller, so it is registered before any use and the reset starts a cycle later.
  // reset_active rises with the registered request, still in the cycle after the
  // request as the recovery controller expects.
  logic reset_req_q;
  logic reset_active_q;
  logic out_abort_q;
  logic reset_hold;
  logic reset_done;
  logic fetch_idle;
  logic lines_done;
  logic pack_idle;
  logic next_busy;
  logic mem_busy;

  assign reset_hold = reset_req_q || reset_active_q;
  assign reset_done = reset_active_q && fetch_idle && lines_done && pack_idle && !next_busy &&
      !mem_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_req_q    <= 1'b0;
      reset_active_q <= 1'b0;
      out_abort_q    <= 1'b0;
    end else begin
      reset_req_q <= reset_req;
      out_abort_q <= reset_req_q;
      if (reset_req_q) begin
        reset_active_q <= 1'b1;
      end else if (reset_done) begin
        reset_active_q <= 1'b0;
      end
    end
  end

  assign reset_active = reset_hold;
  assign out_abort    = out_abort_q;

  // EVENT FETCH
  logic                            prepared;
  logic                            record_valid;
  trig_rec_t                       record;
  trig_status_t                    record_status;
  link_mask_t                      record_mask;
  slot_t                           record_slot;
  logic                            start;
  logic                            record_release;
  logic                            header_busy;
  bld_sec_t                        secs                 [Cfg.NumLinks];
  logic         [Cfg.NumLinks-1:0] lines_pending;
  logic         [Cfg.NumLinks-1:0] secs_free;
  logic                            fetch_rd_valid;
  page_t                           fetch_rd_page;
  logic                            fetch_rd_ready;
  logic                            fetch_rsp_valid;
  logic                            fetch_next_valid;
  page_t                           fetch_next_page;
  logic                            fetch_next_ready;
  logic                            fetch_next_rsp_valid;
  logic                            fetch_free_valid;
  page_t                           fetch_free_page;
  logic                            fetch_free_ready;
  logic                            fetch_ack_valid;
  slot_t                           fetch_ack_slot;
  logic                            fetch_ack_ready;

  // The prepared record is read from the descriptor rows, which hold the last read.
  assign record = unpack_trig_rec(desc_rsp.rows);

  // A section of the next readout is loaded once the running one has sent its
  // header and started the walk of that link.
  assign secs_free = ~lines_pending & {Cfg.NumLinks{!header_busy}};

  tev_bld_fetch #(
      .Cfg          (Cfg),
      .bld_cmd_t    (bld_cmd_t),
      .desc_rd_req_t(desc_rd_req_t),
      .desc_rd_rsp_t(desc_rd_rsp_t)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .hold           (reset_hold),
      .clear          (reset_done),
      .cmd_valid      (cmd_valid),
      .cmd            (cmd),
      .cmd_ready      (cmd_ready),
      .desc_rd_valid  (desc_rd_valid),
      .desc_rd        (desc_rd),
      .desc_rd_ready  (desc_rd_ready),
      .desc_rsp_valid (desc_rsp_valid),
      .desc_rsp       (desc_rsp),
      .close_rd_valid (fetch_rd_valid),
      .close_rd_page  (fetch_rd_page),
      .close_rd_ready (fetch_rd_ready),
      .close_rsp_valid(fetch_rsp_valid),
      .close_rsp_line (mem_rsp.data),
      .prepared       (prepared),
      .record_valid   (record_valid),
      .record_status  (record_status),
      .record_mask    (record_mask),
      .record_slot    (record_slot),
      .start          (start),
      .record_release (record_release),
      .stream_held    (out_valid && !out_ready),
      .secs_free      (secs_free),
      .secs           (secs),
      .next_valid     (fetch_next_valid),
      .next_page      (fetch_next_page),
      .next_ready     (fetch_next_ready),
      .next_rsp_valid (fetch_next_rsp_valid),
      .next_rsp_page  (next_rsp.next),
      .free_valid     (fetch_free_valid),
      .free_page      (fetch_free_page),
      .free_ready     (fetch_free_ready),
      .ack_valid      (fetch_ack_valid),
      .ack_slot       (fetch_ack_slot),
      .ack_ready      (fetch_ack_ready),
      .idle           (fetch_idle),
      .fsm            (fsm_fetch)
  );

  // LINE FETCH
  logic      line_pop;
  logic      lines_rd_valid;
  page_t     lines_rd_page;
  line_idx_t lines_rd_line;
  logic      lines_rd_ready;
  logic      lines_rsp_valid;
  logic      lines_next_valid;
  page_t     lines_next_page;
  logic      lines_next_ready;
  logic      lines_next_rsp_valid;
  logic      lines_free_valid;
  page_t     lines_free_page;
  logic      lines_free_ready;

  tev_bld_lines #(
      .Cfg(Cfg)
  ) u_lines (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (reset_active_q),
      .start         (start),
      .start_mask    (record_mask),
      .secs          (secs),
      .pending       (lines_pending),
      .rd_valid      (lines_rd_valid),
      .rd_page       (lines_rd_page),
      .rd_line       (lines_rd_line),
      .rd_ready      (lines_rd_ready),
      .line_pop      (line_pop),
      .next_valid    (lines_next_valid),
      .next_page     (lines_next_page),
      .next_ready    (lines_next_ready),
      .next_rsp_valid(lines_next_rsp_valid),
      .next_rsp_page (next_rsp.next),
      .free_valid    (lines_free_valid),
      .free_page     (lines_free_page),
      .free_ready    (lines_free_ready),
      .done          (lines_done),
      .fsm           (fsm_lines)
  );

  // PACKER
  logic  pack_ack_valid;
  slot_t pack_ack_slot;

  tev_bld_pack #(
      .Cfg       (Cfg),
      .bld_word_t(bld_word_t)
  ) u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .hold          (reset_hold),
      .abort         (reset_active_q),
      .prepared      (prepared),
      .record_valid  (record_valid),
      .record        (record),
      .record_status (record_status),
      .record_mask   (record_mask),
      .record_slot   (record_slot),
      .start         (start),
      .record_release(record_release),
      .header_busy   (header_busy),
      .secs          (secs),
      .lines_done    (lines_done),
      .rsp_valid     (lines_rsp_valid),
      .rsp_line      (mem_rsp.data),
      .line_pop      (line_pop),
      .out_valid     (out_valid),
      .out_word      (out_word),
      .out_ready     (out_ready),
      .ack_valid     (pack_ack_valid),
      .ack_slot      (pack_ack_slot),
      .idle          (pack_idle),
      .fsm           (fsm_pack)
  );

  // EVENT MEMORY PORT
  // Line fetch goes first, so that its bursts go out back to back. An offer that was
  // not taken keeps the port until it is. The owner of each read travels with it to
  // its response, which comes back in order after a fixed latency.
  typedef enum logic {
    OwnerLines,
    OwnerFetch
  } owner_e;

  logic   mem_lock_q;
  owner_e mem_lock_owner_q;
  owner_e mem_owner;
  logic   mem_fire;
  logic   mem_pipe_valid_q [Cfg.MemReadLatency];
  owner_e mem_pipe_owner_q [Cfg.MemReadLatency];

  assign mem_owner = mem_lock_q ? mem_lock_owner_q : (lines_rd_valid ? OwnerLines : OwnerFetch);
  assign mem_rd_valid = (mem_owner == OwnerLines) ? lines_rd_valid : fetch_rd_valid;
  assign mem_rd.page = (mem_owner == OwnerLines) ? lines_rd_page : fetch_rd_page;
  assign mem_rd.line = (mem_owner == OwnerLines) ? lines_rd_line : '0;
  assign lines_rd_ready = (mem_owner == OwnerLines) && mem_rd_ready;
  assign fetch_rd_ready = (mem_owner == OwnerFetch) && mem_rd_ready;
  assign mem_fire = mem_rd_valid && mem_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_lock_q       <= 1'b0;
      mem_lock_owner_q <= OwnerLines;
    end else begin
      mem_lock_q       <= mem_rd_valid && !mem_rd_ready;
      mem_lock_owner_q <= mem_owner;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < Cfg.MemReadLatency; stage++) begin
        mem_pipe_valid_q[stage] <= 1'b0;
        mem_pipe_owner_q[stage] <= OwnerLines;
      end
    end else begin
      mem_pipe_valid_q[0] <= mem_fire;
      mem_pipe_owner_q[0] <= mem_owner;
      for (int unsigned stage = 1; stage < Cfg.MemReadLatency; stage++) begin
        mem_pipe_valid_q[stage] <= mem_pipe_valid_q[stage-1];
        mem_pipe_owner_q[stage] <= mem_pipe_owner_q[stage-1];
      end
    end
  end

  always_comb begin
    mem_busy = mem_lock_q;
    for (int unsigned stage = 0; stage < Cfg.MemReadLatency; stage++) begin
      mem_busy = mem_busy || mem_pipe_valid_q[stage];
    end
  end

  assign lines_rsp_valid = mem_rsp_valid && (mem_pipe_owner_q[Cfg.MemReadLatency-1] == OwnerLines);
  assign fetch_rsp_valid = mem_rsp_valid && (mem_pipe_owner_q[Cfg.MemReadLatency-1] == OwnerFetch);

  // NEXT-TABLE PORT
  // Line fetch goes first. An offer that was not taken keeps the port until it is.

  logic   next_lock_q;
  owner_e next_lock_owner_q;
  owner_e next_owner;
  logic   next_fire;
  logic   next_pipe_valid_q [Cfg.NextReadLatency];
  owner_e next_pipe_owner_q [Cfg.NextReadLatency];

  assign next_owner = next_lock_q ? next_lock_owner_q :
      (lines_next_valid ? OwnerLines : OwnerFetch);
  assign next_rd_valid = (next_owner == OwnerLines) ? lines_next_valid : fetch_next_valid;
  assign next_rd.page = (next_owner == OwnerLines) ? lines_next_page : fetch_next_page;
  assign lines_next_ready = (next_owner == OwnerLines) && next_rd_ready;
  assign fetch_next_ready = (next_owner == OwnerFetch) && next_rd_ready;
  assign next_fire = next_rd_valid && next_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_lock_q       <= 1'b0;
      next_lock_owner_q <= OwnerLines;
    end else begin
      next_lock_q       <= next_rd_valid && !next_rd_ready;
      next_lock_owner_q <= next_owner;
    end
  end

  // Responses come back in order after a fixed latency, so the owner of each one
  // travels along a shift register of the same length.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < Cfg.NextReadLatency; stage++) begin
        next_pipe_valid_q[stage] <= 1'b0;
        next_pipe_owner_q[stage] <= OwnerLines;
      end
    end else begin
      next_pipe_valid_q[0] <= next_fire;
      next_pipe_owner_q[0] <= next_owner;
      for (int unsigned stage = 1; stage < Cfg.NextReadLatency; stage++) begin
        next_pipe_valid_q[stage] <= next_pipe_valid_q[stage-1];
        next_pipe_owner_q[stage] <= next_pipe_owner_q[stage-1];
      end
    end
  end

  always_comb begin
    next_busy = next_lock_q;
    for (int unsigned stage = 0; stage < Cfg.NextReadLatency; stage++) begin
      next_busy = next_busy || next_pipe_valid_q[stage];
    end
  end

  assign lines_next_rsp_valid = next_rsp_valid &&
      (next_pipe_owner_q[Cfg.NextReadLatency-1] == OwnerLines);
  assign fetch_next_rsp_valid = next_rsp_valid &&
      (next_pipe_owner_q[Cfg.NextReadLatency-1] == OwnerFetch);

  // PAGE RETURN PORT
  logic   free_lock_q;
  owner_e free_lock_owner_q;
  owner_e free_owner;

  assign free_owner = free_lock_q ? free_lock_owner_q :
      (lines_free_valid ? OwnerLines : OwnerFetch);
  assign free_valid = (free_owner == OwnerLines) ? lines_free_valid : fetch_free_valid;
  assign free_page = (free_owner == OwnerLines) ? lines_free_page : fetch_free_page;
  assign lines_free_ready = (free_owner == OwnerLines) && free_ready;
  assign fetch_free_ready = (free_owner == OwnerFetch) && free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_lock_q       <= 1'b0;
      free_lock_owner_q <= OwnerLines;
    end else begin
      free_lock_q       <= free_valid && !free_ready;
      free_lock_owner_q <= free_owner;
    end
  end

  // ACKNOWLEDGE
  // A readout ack is a single cycle and wins, a discard ack waits one cycle.
  logic  ack_valid_q;
  slot_t ack_slot_q;

  assign fetch_ack_ready = !pack_ack_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= 1'b0;
      ack_slot_q  <= '0;
    end else begin
      ack_valid_q <= pack_ack_valid || fetch_ack_valid;
      ack_slot_q  <= pack_ack_valid ? pack_ack_slot : fetch_ack_slot;
    end
  end

  always_comb begin
    ack      = '0;
    ack.slot = ack_slot_q;
  end

  assign ack_valid = ack_valid_q;

  assign idle = fetch_idle && lines_done && pack_idle && !next_busy && !mem_busy && !ack_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (Cfg.NextReadLatency >= 1)
    else $error("tev_builder: next-table latency must be at least one cycle");
    assert (Cfg.MemReadLatency >= 1)
    else $error("tev_builder: line read latency must be at least one cycle");
    assert (Cfg.NumLinks <= MaxLinks)
    else $error("tev_builder: more links than the fragment header holds");
  end

  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd))
  else $error("tev_builder: command dropped or changed before it was taken");

  assert property (desc_rd_valid && !desc_rd_ready |=> desc_rd_valid && $stable(desc_rd))
  else $error("tev_builder: descriptor read dropped or changed");

  assert property (mem_rd_valid && !mem_rd_ready |=> mem_rd_valid && $stable(mem_rd))
  else $error("tev_builder: line read dropped or changed");

  assert property (next_rd_valid && !next_rd_ready |=> next_rd_valid && $stable(next_rd))
  else $error("tev_builder: next read dropped or changed");

  assert property (free_valid && !free_ready |=> free_valid && $stable(free_page))
  else $error("tev_builder: page return dropped or changed");

  // a first word held back by a builder reset stays as it was
  logic word_kept;

  assign word_kept = out_valid || (reset_hold && out_word.first);

  assert property (out_valid && !out_ready |=> out_abort || (word_kept && $stable(out_word)))
  else $error("tev_builder: word dropped or changed before it was accepted");

  // request acts from the next cycle only
  assert property (reset_req |-> !reset_hold)
  else $error("tev_builder: builder reset requested while one runs");

  assert property (reset_req |=> reset_active && reset_hold)
  else $error("tev_builder: reset_active not raised in the cycle after the request");

  assert property (reset_active_q |-> !out_valid)
  else $error("tev_builder: word offered during a builder reset");

  assert property (next_rsp_valid == next_pipe_valid_q[Cfg.NextReadLatency-1])
  else $error("tev_builder: next response out of step with its read");

  assert property (mem_rsp_valid == mem_pipe_valid_q[Cfg.MemReadLatency-1])
  else $error("tev_builder: line response out of step with its read");

  assert property (reset_hold |-> !cmd_ready)
  else $error("tev_builder: command taken during a builder reset");

  assert property (reset_hold |-> !start)
  else $error("tev_builder: fragment started during a builder reset");

  assert property (pack_ack_valid && fetch_ack_valid |=> fetch_ack_valid)
  else $error("tev_builder: discard acknowledge lost");

  // Every command taken is acknowledged exactly once.
  logic [Cfg.NumSlots-1:0] taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        taken_q[cmd.slot] <= 1'b1;
      end
      if (ack_valid) begin
        taken_q[ack.slot] <= 1'b0;
      end
    end
  end

  assert property (cmd_valid && cmd_ready |-> !taken_q[cmd.slot])
  else $error("tev_builder: slot %0d taken twice", cmd.slot);

  assert property (ack_valid |-> taken_q[ack.slot])
  else $error("tev_builder: acknowledge of slot %0d without a command", ack.slot);

  assert property (idle |-> taken_q == '0)
  else $error("tev_builder: idle with a command not acknowledged");
`endif

endmodule
