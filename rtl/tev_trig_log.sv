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
    input  trig_msg_t log_msg,        // orbit, classes and cluster of the first violation
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      halted,
    input  logic      clear,          // counter clear, also at the end of a run clear
    // log window
    input  logic      win_valid,
    input  win_req_t  win_req,
    output logic      win_ready,
    output logic      win_rsp_valid,
    output win_rsp_t  win_rsp,
    output logic      overflow        // an entry was dropped with the queue full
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

  // FREEZE
  // The entry that halts the run arrives in the cycle in which halted rises, so
  // the freeze starts one cycle later.
  logic halted_before;
  logic frozen;

  assign frozen = halted && halted_before;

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

  assign accept = log_valid && !frozen;
  assign write_queued = !row_read && queue_count != '0;
  assign write_direct = !row_read && queue_count == '0 && accept;
  assign push         = accept && !write_direct &&
      (queue_count != QueueCountWidth'(QueueDepth) || write_queued);
  assign drop_full = accept && !write_direct && !push;
  assign drop_frozen = log_valid && frozen;
  assign queue_tail = queue_head ^ queue_count[0];
  assign overflow = drop_full;

  always_ff @(posedge clk) begin
    if (push) begin
      queue[queue_tail] <= row_t'(log);
    end
  end

  // RING
  logic                      ram_write;
  row_t                      ram_wdata;
  row_t                      ram_rdata;
  row_addr_t                 write_ptr;
  logic      [WrapWidth-1:0] wrap_count;

  assign ram_write = write_queued || write_direct;
  assign ram_wdata = write_queued ? queue[queue_head] : row_t'(log);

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
  logic                            fv_valid;
  logic                            fv_capture;
  logic        [              3:0] fv_code;
  logic        [              2:0] fv_kind;
  cluster_t                        fv_cluster;
  evt_cnt_t                        fv_evt;
  bc_cnt_t                         fv_bc;
  orbit_cnt_t                      fv_orbit;
  class_mask_t                     fv_classes;
  logic        [LogStampWidth-1:0] fv_stamp;

  assign fv_capture = log_valid && log.code != VIOL_NONE && !fv_valid && !clear;

  always_ff @(posedge clk) begin
    if (fv_capture) begin
      fv_code    <= log.code;
      fv_kind    <= log.kind;
      fv_evt     <= log.evt;
      fv_bc      <= log.bc;
      fv_stamp   <= log.stamp;
      fv_orbit   <= log_msg.orbit;
      fv_classes <= log_msg.classes;
      fv_cluster <= log_msg.cluster;
    end
  end

  // STATE
  logic [DropWidth-1:0] drops;
  logic                 overflow_seen;
  logic [HalfWidth-1:0] latched_high;
  logic                 rsp_valid;
  sel_t                 rsp_sel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_before <= 1'b0;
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
      halted_before <= halted;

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

      // drops, overflow and first violation; a clear wins
      if (clear) begin
        drops         <= '0;
        overflow_seen <= 1'b0;
        fv_valid      <= 1'b0;
      end else begin
        if (drop_full || drop_frozen) begin
          drops <= drops + 1'b1;
        end
        if (drop_full) begin
          overflow_seen <= 1'b1;
        end
        if (fv_capture) begin
          fv_valid <= 1'b1;
        end
      end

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
      SelFvInfo:   fv_word = {1'b1, 19'h0, fv_cluster, 1'b0, fv_kind, fv_code};
      SelFvEvt:    fv_word = 32'(fv_evt);
      SelFvBc:     fv_word = 32'(fv_bc);
      SelFvOrbit:  fv_word = fv_orbit;
      SelFvClass0: fv_word = fv_classes[31:0];
      SelFvClass1: fv_word = fv_classes[63:32];
      SelFvClass2: fv_word = fv_classes[95:64];
      SelFvClass3: fv_word = 32'(fv_classes[99:96]);
      SelFvStamp:  fv_word = 32'(fv_stamp);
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

  assert property (log_valid |-> (ram_write && write_direct) || push || drop_full || drop_frozen)
  else $error("tev_trig_log: entry neither written, queued nor dropped");

  assert property (win_rsp_valid == $past(take))
  else $error("tev_trig_log: window access not answered in the next cycle");

  assert property (win_valid |-> !$isunknown(win_req))
  else $error("tev_trig_log: unknown window request");

  assert property (log_valid |-> !$isunknown(log))
  else $error("tev_trig_log: unknown log entry");

endmodule
