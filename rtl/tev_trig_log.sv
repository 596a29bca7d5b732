// Trigger-message log: a 256-row ring in SRAM with a first-violation record.
module tev_trig_log #(
    parameter type trig_log_t = tev_pkg::trig_log_t,
    parameter type trig_msg_t = tev_pkg::trig_msg_t,
    parameter type win_req_t  = tev_pkg::win_req_t,
    parameter type win_rsp_t  = tev_pkg::win_rsp_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      log_valid,
    input  trig_log_t log,
    /* verilator lint_off UNUSEDSIGNAL */
    input  trig_msg_t log_msg,        // orbit, classes and cluster, from the message register
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      halted,
    input  logic      clear,          // counter clear of the cycle before, from a flop
    // log window
    input  logic      win_valid,
    input  win_req_t  win_req,
    output logic      win_ready,
    output logic      win_rsp_valid,
    output win_rsp_t  win_rsp,
    output logic      overflow        // an entry was dropped with the queue full, a cycle before
);

  import tev_pkg::*;

  localparam int unsigned Rows = 256;
  localparam int unsigned RowAddrWidth = $clog2(Rows);
  localparam int unsigned LogRowWidth = $bits(trig_log_t);
  localparam int unsigned HalfWidth = LogRowWidth / 2;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned WrapWidth = 16;
  localparam int unsigned DropWidth = 32;

  typedef logic [RowAddrWidth-1:0] row_addr_t;
  typedef logic [LogRowWidth-1:0] row_t;
  typedef logic [WinAddrWidth-1:0] win_addr_t;

  // WINDOW MAP (word addresses)
  localparam win_addr_t RowsEnd = win_addr_t'(2 * Rows);
  localparam win_addr_t AddrStatus = 'h200;
  localparam win_addr_t AddrDrops = 'h201;
  localparam win_addr_t AddrFvInfo = 'h204;
  localparam win_addr_t AddrFvEvt = 'h205;
  localparam win_addr_t AddrFvBc = 'h206;
  localparam win_addr_t AddrFvOrbit = 'h207;
  localparam win_addr_t AddrFvClass0 = 'h208;
  localparam win_addr_t AddrFvClass1 = 'h209;
  localparam win_addr_t AddrFvClass2 = 'h20A;
  localparam win_addr_t AddrFvClass3 = 'h20B;
  localparam win_addr_t AddrFvStamp = 'h20C;

  typedef logic [3:0] sel_t;

  localparam sel_t SelNone = 4'd0;
  localparam sel_t SelRowLow = 4'd1;
  localparam sel_t SelRowHigh = 4'd2;
  localparam sel_t SelStatus = 4'd3;
  localparam sel_t SelDrops = 4'd4;
  localparam sel_t SelFvInfo = 4'd5;
  localparam sel_t SelFvEvt = 4'd6;
  localparam sel_t SelFvBc = 4'd7;
  localparam sel_t SelFvOrbit = 4'd8;
  localparam sel_t SelFvClass0 = 4'd9;
  localparam sel_t SelFvClass1 = 4'd10;
  localparam sel_t SelFvClass2 = 4'd11;
  localparam sel_t SelFvClass3 = 4'd12;
  localparam sel_t SelFvStamp = 4'd13;

  // WINDOW DECODE
  logic take;
  sel_t req_sel;
  logic row_read;

  assign win_ready = 1'b1;
  assign take      = win_valid;

  always_comb begin
    req_sel = SelNone;
    if (!win_req.write) begin
      if (win_req.addr < RowsEnd) begin
        req_sel = win_req.addr[0] ? SelRowHigh : SelRowLow;
      end else begin
        case (win_req.addr)
          AddrStatus:   req_sel = SelStatus;
          AddrDrops:    req_sel = SelDrops;
          AddrFvInfo:   req_sel = SelFvInfo;
          AddrFvEvt:    req_sel = SelFvEvt;
          AddrFvBc:     req_sel = SelFvBc;
          AddrFvOrbit:  req_sel = SelFvOrbit;
          AddrFvClass0: req_sel = SelFvClass0;
          AddrFvClass1: req_sel = SelFvClass1;
          AddrFvClass2: req_sel = SelFvClass2;
          AddrFvClass3: req_sel = SelFvClass3;
          AddrFvStamp:  req_sel = SelFvStamp;
          default:      req_sel = SelNone;
        endcase
      end
    end
  end

  assign row_read = take && req_sel == SelRowLow;

  // INPUT STAGE
  // The entry and halted are registered at the port, so no logic of the log hangs
  // on the combinational code and valid of the trigger receiver. The register file
  // delays the clear by the same cycle, so an entry made in cycle m arrives here in
  // m+1 and meets halted and clear of cycle m. Window accesses are not delayed. The
  // orbit, classes and cluster of log_msg are not registered here: they go straight
  // to the first-violation registers (FIRST VIOLATION). The entry loads in every
  // cycle and is read only with entry_valid.
  logic      entry_valid;
  trig_log_t entry;
  logic      halted_q;

  always_ff @(posedge clk) begin
    entry <= log;
  end

  // FREEZE
  // The entry that halts the run is made in the cycle before halted rises (h) and
  // arrives in h, so the freeze runs from h+2, when halted_q has been high for a
  // cycle, to the cycle after the last cycle of the halt. frozen is a flop.
  logic                       frozen;

  // WRITE QUEUE
  // A row read always gets the RAM. Entries that cannot be written wait here, and a
  // queued entry is written in the next cycle without a read.
  row_t                       queue        [QueueDepth];
  logic                       queue_head;
  logic [QueueCountWidth-1:0] queue_count;
  logic                       accept;
  logic                       write_queued;
  logic                       write_direct;
  logic                       push;
  logic                       drop_full;
  logic                       drop_frozen;
  logic                       queue_tail;

  assign accept = entry_valid && !frozen;
  assign write_queued = !row_read && queue_count != '0;
  assign write_direct = !row_read && queue_count == '0 && accept;
  assign push         = accept && !write_direct &&
      (queue_count != QueueCountWidth'(QueueDepth) || write_queued);
  assign drop_full = accept && !write_direct && !push;
  assign drop_frozen = entry_valid && frozen;
  assign queue_tail = queue_head ^ queue_count[0];

  always_ff @(posedge clk) begin
    if (push) begin
      queue[queue_tail] <= row_t'(entry);
    end
  end

  // RING
  logic                      ram_write;
  row_t                      ram_wdata;
  row_t                      ram_rdata;
  row_addr_t                 write_ptr;
  logic      [WrapWidth-1:0] wrap_count;

  assign ram_write = write_queued || write_direct;
  assign ram_wdata = write_queued ? queue[queue_head] : row_t'(entry);

  tev_ram_sp #(
      .Words(Rows),
      .Width(LogRowWidth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_write || row_read),
      .we   (ram_write),
      .addr (row_read ? win_req.addr[RowAddrWidth:1] : write_ptr),
      .wdata(ram_wdata),
      .wmask('1),
      .rdata(ram_rdata)
  );

  // FIRST VIOLATION
  // The entry of cycle m is confirmed as first violation in m+1 from the registered
  // entry (fv_confirm: the valid bit, and code, kind, counters and stamp from the
  // entry). Its orbit, classes and cluster are captured speculatively in m from
  // log_msg, which comes from the message register. The capture is enabled in
  // every cycle after which no violation is kept (fv_valid_next low): then an entry
  // made in m can be confirmed in m+1, and the capture of m+1 is off exactly when
  // m+1 confirms or keeps a violation. A clear in m empties the record, so the
  // capture of m is on even if a violation was kept in m. Both enables come from
  // flops alone.
  typedef struct packed {
    orbit_cnt_t  orbit;
    class_mask_t classes;
    cluster_t    cluster;
  } fv_msg_t;

  logic      fv_valid;
  logic      fv_valid_next;
  logic      fv_confirm;
  logic      fv_msg_capture;
  trig_log_t fv_entry;
  fv_msg_t   fv_msg_in;
  fv_msg_t   fv_msg;

  assign fv_msg_in = '{orbit: log_msg.orbit, classes: log_msg.classes, cluster: log_msg.cluster};
  assign fv_confirm = entry_valid && entry.code != VIOL_NONE && !fv_valid && !clear;
  assign fv_valid_next = !clear && (fv_valid || fv_confirm);
  assign fv_msg_capture = !fv_valid_next;

  tev_gated_reg #(
      .data_t(trig_log_t)
  ) u_fv_entry (
      .clk   (clk),
      .enable(fv_confirm),
      .d     (entry),
      .q     (fv_entry)
  );

  tev_gated_reg #(
      .data_t(fv_msg_t)
  ) u_fv_msg (
      .clk   (clk),
      .enable(fv_msg_capture),
      .d     (fv_msg_in),
      .q     (fv_msg)
  );

  // STATE
  logic [DropWidth-1:0] drops;
  logic                 overflow_seen;
  logic [HalfWidth-1:0] latched_high;
  logic                 rsp_valid;
  sel_t                 rsp_sel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid   <= 1'b0;
      halted_q      <= 1'b0;
      frozen        <= 1'b0;
      overflow      <= 1'b0;
      queue_head    <= 1'b0;
      queue_count   <= '0;
      write_ptr     <= '0;
      wrap_count    <= '0;
      drops         <= '0;
      overflow_seen <= 1'b0;
      fv_valid      <= 1'b0;
      latched_high  <= '0;
      rsp_valid     <= 1'b0;
      rsp_sel       <= SelNone;
    end else begin
      entry_valid <= log_valid;
      halted_q    <= halted;
      frozen      <= halted && halted_q;

      // queue
      if (write_queued) begin
        queue_head <= !queue_head;
      end
      if (push && !write_queued) begin
        queue_count <= queue_count + 1'b1;
      end else if (write_queued && !push) begin
        queue_count <= queue_count - 1'b1;
      end

      // ring pointer
      if (ram_write) begin
        write_ptr <= write_ptr + 1'b1;
        if (write_ptr == row_addr_t'(Rows - 1)) begin
          wrap_count <= wrap_count + 1'b1;
        end
      end

      // drops, overflow and first violation; a clear wins, but not for the interrupt
      overflow <= drop_full;
      if (clear) begin
        drops         <= '0;
        overflow_seen <= 1'b0;
      end else begin
        if (drop_full || drop_frozen) begin
          drops <= drops + 1'b1;
        end
        if (drop_full) begin
          overflow_seen <= 1'b1;
        end
      end
      fv_valid  <= fv_valid_next;

      // window response
      rsp_valid <= take;
      if (take) begin
        rsp_sel <= req_sel;
      end
      if (rsp_valid && rsp_sel == SelRowLow) begin
        latched_high <= ram_rdata[LogRowWidth-1:HalfWidth];
      end
    end
  end

  // READ DATA
  logic [31:0] fv_word;

  always_comb begin
    fv_word = '0;
    case (rsp_sel)
      SelFvInfo:   fv_word = {1'b1, 19'h0, fv_msg.cluster, 1'b0, fv_entry.kind, fv_entry.code};
      SelFvEvt:    fv_word = 32'(fv_entry.evt);
      SelFvBc:     fv_word = 32'(fv_entry.bc);
      SelFvOrbit:  fv_word = fv_msg.orbit;
      SelFvClass0: fv_word = fv_msg.classes[31:0];
      SelFvClass1: fv_word = fv_msg.classes[63:32];
      SelFvClass2: fv_word = fv_msg.classes[95:64];
      SelFvClass3: fv_word = 32'(fv_msg.classes[99:96]);
      SelFvStamp:  fv_word = 32'(fv_entry.stamp);
      default:     fv_word = '0;
    endcase
  end

  assign win_rsp_valid = rsp_valid;

  always_comb begin
    win_rsp     = '0;
    win_rsp.err = rsp_sel == SelNone;
    case (rsp_sel)
      SelRowLow:  win_rsp.rdata = ram_rdata[HalfWidth-1:0];
      SelRowHigh: win_rsp.rdata = latched_high;
      SelStatus:  win_rsp.rdata = {6'h0, frozen, overflow_seen, wrap_count, write_ptr};
      SelDrops:   win_rsp.rdata = drops;
      default:    win_rsp.rdata = fv_valid ? fv_word : '0;
    endcase
  end

  // ASSERTIONS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (32'(queue_count) <= QueueDepth)
  else $error("tev_trig_log: write queue overflow");

  assert property (!(row_read && ram_write))
  else $error("tev_trig_log: row read and entry write in one cycle");

  assert property (drop_full |-> row_read && 32'(queue_count) == QueueDepth)
  else $error("tev_trig_log: entry dropped with room in the queue");

  assert property (queue_count != '0 && !row_read |-> ram_write && write_queued)
  else $error("tev_trig_log: queued entry not written in a free cycle");

  assert property (entry_valid |-> (ram_write && write_direct) || push || drop_full || drop_frozen)
  else $error("tev_trig_log: entry neither written, queued nor dropped");

  assert property (win_rsp_valid == $past(take))
  else $error("tev_trig_log: window access not answered in the next cycle");

  assert property (win_valid |-> !$isunknown(win_req))
  else $error("tev_trig_log: unknown window request");

  assert property (log_valid |-> !$isunknown(log))
  else $error("tev_trig_log: unknown log entry");

  // input stage: every entry meets halted and the clear of the cycle it was made in
  assert property ($past(rst_n) |-> entry_valid == $past(log_valid))
  else $error("tev_trig_log: entry valid not delayed by one cycle");

  assert property ($past(rst_n) |-> halted_q == $past(halted))
  else $error("tev_trig_log: halted not delayed by one cycle");

  // the interrupt sees a drop in the cycle after, also in the cycle of a clear
  assert property ($past(rst_n) |-> overflow == $past(drop_full))
  else $error("tev_trig_log: overflow is not the drop of the cycle before");

  assert property (entry_valid |-> entry == $past(log))
  else $error("tev_trig_log: arriving entry is not the entry of the last cycle");

  assert property ($past(rst_n) |-> frozen == $past(halted && halted_q))
  else $error("tev_trig_log: freeze not from halted of the two cycles before");

  // speculative capture: the record confirmed holds the message of its own entry,
  // which was made in the cycle before
  assert property (fv_confirm |-> fv_msg == $past(fv_msg_in))
  else $error("tev_trig_log: first violation without the message of its entry");

  // and an arriving entry that may be confirmed always had the capture open
  assert property (entry_valid && !fv_valid && $past(rst_n) |-> $past(fv_msg_capture))
  else $error("tev_trig_log: capture closed before an entry that may be confirmed");

  // a kept violation is never overwritten until a clear
  assert property (fv_valid && $past(fv_valid) |-> $stable(fv_entry) && $stable(fv_msg))
  else $error("tev_trig_log: kept first violation changed");

  assert property (fv_valid && !$past(fv_valid) |-> $past(fv_confirm))
  else $error("tev_trig_log: first violation kept without a confirm");

  // an entry in the cycle of the clear is never kept
  assert property (clear |=> !fv_valid)
  else $error("tev_trig_log: violation kept through a clear");

endmodule
