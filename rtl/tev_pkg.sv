// Shared configuration and interface types of Trapani-EVB.
package tev_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned NumLinks;         // front-end links
    int unsigned NumBanks;         // event memory banks
    int unsigned BankRows;         // rows of 64 bits per bank
    int unsigned PageLines;        // 64-bit lines per page
    int unsigned NumPages;         // pages of event memory
    int unsigned NumSlots;         // events in flight
    int unsigned LineFifoDepth;    // per-link line FIFO
    int unsigned SparePages;       // pages held by every link
    int unsigned MaxCapWords;      // largest per-link cap, 16-bit words
    int unsigned ReadBurst;        // lines of a read burst
    int unsigned MemReadLatency;   // read grant to data, cycles
    int unsigned NextReadLatency;  // next-table grant to data, cycles
    int unsigned DescReadLatency;  // descriptor grant to data, cycles
    int unsigned OutFifoDepth;     // readout words
    int unsigned ReadDataDepth;    // builder read-data FIFO, lines
  } tev_cfg_t;

  localparam tev_cfg_t TevCfgDefault = '{
      NumLinks: 12,
      NumBanks: 8,
      BankRows: 2048,
      PageLines: 32,
      NumPages: 512,
      NumSlots: 8,
      LineFifoDepth: 4,
      SparePages: 4,
      MaxCapWords: 2048,
      ReadBurst: 4,
      MemReadLatency: 4,
      NextReadLatency: 3,
      DescReadLatency: 3,
      OutFifoDepth: 2,
      ReadDataDepth: 8
  };

  // Field widths are fixed by the full-size block. Smaller configurations (formal,
  // unit tests) leave the upper bits of these fields at zero.
  localparam int unsigned MaxLinks = TevCfgDefault.NumLinks;
  localparam int unsigned LinkIdWidth = $clog2(MaxLinks);
  localparam int unsigned PageWidth = $clog2(TevCfgDefault.NumPages);
  localparam int unsigned LineIdxWidth = $clog2(TevCfgDefault.PageLines);
  localparam int unsigned SlotWidth = $clog2(TevCfgDefault.NumSlots);
  localparam int unsigned SecLenWidth = $clog2(TevCfgDefault.MaxCapWords + 1);
  localparam int unsigned BankWidth = $clog2(TevCfgDefault.NumBanks);
  localparam int unsigned RowWidth = $clog2(TevCfgDefault.BankRows);
  localparam int unsigned LinkWordWidth = 16;
  localparam int unsigned LineWidth = 64;
  localparam int unsigned WordsPerLine = LineWidth / LinkWordWidth;
  localparam int unsigned WordsPerPage = WordsPerLine * TevCfgDefault.PageLines;
  localparam int unsigned PageWordShift = $clog2(WordsPerPage);
  // A section with data also holds its close line, four words at line 0 of its
  // first page.
  localparam int unsigned PagesPerSecMax =
      (TevCfgDefault.MaxCapWords + WordsPerLine + WordsPerPage - 1) / WordsPerPage;
  localparam int unsigned ClaimWidth = $clog2(PagesPerSecMax + 1);
  localparam int unsigned PageCountWidth = $clog2(TevCfgDefault.NumPages + 1);
  localparam int unsigned SecFlagsWidth = 8;
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned TimeWidth = 16;  // bunch-strobe time stamps and windows
  localparam int unsigned MaxSlots = TevCfgDefault.NumSlots;

  // BASIC TYPES
  typedef logic [LinkWordWidth-1:0] link_word_t;
  typedef logic [LineWidth-1:0] line_data_t;
  typedef logic [PageWidth-1:0] page_t;
  typedef logic [LineIdxWidth-1:0] line_idx_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [LinkIdWidth-1:0] link_id_t;
  typedef logic [MaxLinks-1:0] link_mask_t;
  typedef logic [SecLenWidth-1:0] sec_len_t;
  typedef logic [ClaimWidth-1:0] claim_t;
  typedef logic [PageCountWidth-1:0] page_count_t;
  typedef logic [23:0] evt_cnt_t;
  typedef logic [11:0] bc_cnt_t;
  typedef logic [31:0] orbit_cnt_t;
  typedef logic [99:0] class_mask_t;
  typedef logic [3:0] cluster_t;
  typedef logic [CrcWidth-1:0] crc_t;
  typedef logic [TimeWidth-1:0] bunch_time_t;

  // LINK WORDS
  typedef struct packed {
    logic       valid;
    logic       ctrl;      // control word
    logic       code_err;  // deserializer code error
    link_word_t data;
  } link_in_t;

  typedef enum logic [3:0] {
    CTRL_IDLE   = 4'h0,
    CTRL_HEADER = 4'h1,
    CTRL_END    = 4'h2
  } ctrl_kind_e;

  localparam link_word_t EndWord = 16'h2000;  // canonical END control word

  // SECTION FLAGS
  typedef enum int unsigned {
    FLAG_TRUNCATED   = 0,
    FLAG_TIMEOUT     = 1,
    FLAG_MISSING     = 2,
    FLAG_NO_END      = 3,
    FLAG_BC_MISMATCH = 4,
    FLAG_CODE_ERR    = 5,
    FLAG_UNEXP_CTRL  = 6,
    FLAG_RESET       = 7
  } sec_flag_e;

  typedef logic [SecFlagsWidth-1:0] sec_flags_t;

  // Per-link error pulses, one bit each, counted by the register file.
  typedef enum int unsigned {
    LINK_EV_SECTION   = 0,
    LINK_EV_TRUNCATED = 1,
    LINK_EV_TIMEOUT   = 2,
    LINK_EV_MISSING   = 3,
    LINK_EV_NO_END    = 4,
    LINK_EV_HDR_BC    = 5,
    LINK_EV_STRAY     = 6,
    LINK_EV_CODE_ERR  = 7
  } link_ev_e;

  typedef logic [7:0] link_ev_t;

  // TRIGGER MESSAGES
  typedef enum logic [2:0] {
    TRIG_L0  = 3'd0,
    TRIG_L1A = 3'd1,
    TRIG_L1R = 3'd2,
    TRIG_L2A = 3'd3,
    TRIG_L2R = 3'd4
  } trig_kind_e;

  typedef struct packed {
    logic [2:0]  kind;     // trig_kind_e; 5 to 7 are illegal
    evt_cnt_t    evt;
    bc_cnt_t     bc;
    orbit_cnt_t  orbit;
    class_mask_t classes;
    cluster_t    cluster;
  } trig_msg_t;

  typedef enum logic [3:0] {
    VIOL_NONE         = 4'd0,
    VIOL_L1_WINDOW    = 4'd1,
    VIOL_L2_WINDOW    = 4'd2,
    VIOL_L1_TIMEOUT   = 4'd3,
    VIOL_L2_TIMEOUT   = 4'd4,
    VIOL_DUPLICATE    = 4'd5,
    VIOL_ORPHAN       = 4'd6,
    VIOL_L2_NOT_L1A   = 4'd7,
    VIOL_MISMATCH     = 4'd8,
    VIOL_CLUSTER      = 4'd9,
    VIOL_EVT_SEQUENCE = 4'd10,
    VIOL_L0_BUSY      = 4'd11,
    VIOL_L0_NO_RES    = 4'd12,
    VIOL_BAD_TYPE     = 4'd13
  } viol_code_e;

  localparam int unsigned NumViolCodes = 16;

  typedef struct packed {
    logic [3:0] code;  // viol_code_e
    logic [2:0] kind;  // message type that caused it
    evt_cnt_t   evt;
    bc_cnt_t    bc;
    logic [31:0] stamp;  // run cycle counter
  } viol_rpt_t;

  // One row of the trigger-message log: a message with its violation code
  // (VIOL_NONE if it had none), or a timeout report with kind 0.
  localparam int unsigned LogStampWidth = 21;

  typedef struct packed {
    logic [LogStampWidth-1:0] stamp;  // low bits of the run cycle counter
    bc_cnt_t                  bc;
    evt_cnt_t                 evt;
    logic [2:0]               kind;
    logic [3:0]               code;   // viol_code_e
  } trig_log_t;

  // Trigger status bits carried in the fragment header
  typedef enum int unsigned {
    TSTAT_L1_WINDOW = 0,
    TSTAT_L2_WINDOW = 1,
    TSTAT_EVT_SEQ   = 2,
    TSTAT_L0_BUSY   = 3
  } trig_status_e;

  typedef logic [7:0] trig_status_t;

  // Per-event trigger record, kept in the descriptor store
  typedef struct packed {
    evt_cnt_t    evt;
    bc_cnt_t     bc;
    orbit_cnt_t  orbit;
    class_mask_t classes;
    cluster_t    cluster;
  } trig_rec_t;

  // EXPECTED EVENTS OF THE LINKS
  // Every link keeps its own queue position and copies of two events: its window, the
  // first event from the expected one that it will compare a header with, and the next
  // such event. The MEC drives the queue and the per-slot state from flops, and two
  // events a cycle for the links to copy: one that a link asks for, and the last event
  // in the queue, from the cycle after its L1 accept until the next accept.
  localparam int unsigned QueuePosWidth = SlotWidth + 1;

  typedef logic [QueuePosWidth-1:0] queue_pos_t;

  typedef struct packed {
    logic [MaxSlots-1:0][SlotWidth-1:0] slots;         // slot at each queue index
    queue_pos_t                         tail;
    logic [MaxSlots-1:0]                enabled;       // the link's bit of each link mask
    logic [MaxSlots-1:0]                timed_out;     // link deadline of the slot has passed
    logic [MaxSlots-1:0]                rejected;      // L2 reject (or L2 timeout) known
    logic                               load_valid;
    queue_pos_t                         load_pos;      // queue position of the event below
    evt_cnt_t                           load_evt;
    bc_cnt_t                            load_bc;       // trigger bunch counter
    logic                               accept_valid;  // event at tail - 1, the last accepted
    evt_cnt_t                           accept_evt;
    bc_cnt_t                            accept_bc;
  } link_exp_t;

  // Link to MEC, from flops of the link: the copies that the link asks for
  typedef struct packed {
    queue_pos_t pos;        // queue position of the window
    logic       need_exp;   // no copy of the window event yet
    queue_pos_t next_pos;   // second entry, or the event it fetches
    logic       need_next;  // no copy of that event yet
  } link_pos_t;

  // Expected event as the link sees it. The copy that copy selects holds the expected
  // event and the other one the event after it, each valid while its loaded bit is set.
  typedef struct packed {
    logic           valid;          // an L1-accepted event is pending for this link
    slot_t          slot;
    logic           enabled;
    logic           timed_out;
    logic           rejected;
    logic           next_valid;     // a second queue entry exists behind it
    logic           next_enabled;   // mask bit and reject flag of that entry
    logic           next_rejected;
    logic           copy;           // copy of the expected event
    logic           ready;          // that copy is loaded or loads in this cycle
    logic [1:0]     loaded;
    evt_cnt_t [1:0] evt;
    bc_cnt_t [1:0]  bc;             // aligned by the link's bunch offset
  } link_cur_t;

  // SECTIONS AND DESCRIPTORS
  // Record of a close, kept in the descriptor store. The length, CRC and flags of a
  // section with data are in its close line instead.
  typedef struct packed {
    logic       has_data;    // a close line sits at line 0 of first_page
    page_t      first_page;  // meaningful with has_data
    sec_flags_t flags;       // of a section without data, zero with has_data
  } sec_rec_t;

  typedef struct packed {
    slot_t    slot;
    sec_rec_t rec;
    claim_t   claim_return;  // pages of the claim left unused
  } sec_close_t;

  // Line 0 of the first page of a section with data
  localparam int unsigned CloseZeroWidth = LineWidth - SecFlagsWidth - SecLenWidth - CrcWidth;

  typedef struct packed {
    logic [CloseZeroWidth-1:0] zero;
    sec_flags_t                flags;
    sec_len_t                  len;
    crc_t                      crc;
  } close_line_t;

  // Pages claimed for a link with the given cap: its payload and the close line
  function automatic claim_t claim_of_cap(sec_len_t cap);
    logic [SecLenWidth:0] words;
    words = (SecLenWidth + 1)'(cap) + (SecLenWidth + 1)'(WordsPerLine + WordsPerPage - 1);
    return claim_t'(words >> PageWordShift);
  endfunction

  typedef struct packed {
    slot_t  slot;
    claim_t claim_return;
  } sec_done_t;

  // Section of the readout that the builder prepares, from its close record and its
  // close line
  typedef struct packed {
    logic       has_data;
    page_t      first_page;
    sec_len_t   len;
    sec_flags_t flags;
  } bld_sec_t;

  typedef struct packed {
    slot_t     slot;
    trig_rec_t rec;
  } trig_wr_t;

  // Group 0 is the trigger record, group g in 1..4 holds links 3(g-1) to 3(g-1)+2.
  typedef struct packed {
    slot_t      slot;
    logic [2:0] group;
  } desc_rd_req_t;

  localparam int unsigned DescGroups = 5;
  localparam int unsigned DescRowWidth = 64;
  typedef logic [2:0][DescRowWidth-1:0] desc_rows_t;

  typedef struct packed {desc_rows_t rows;} desc_rd_rsp_t;

  function automatic desc_rows_t pack_trig_rec(trig_rec_t rec);
    logic [3*DescRowWidth-1:0] flat;
    flat = '0;
    flat[$bits(trig_rec_t)-1:0] = rec;
    return desc_rows_t'(flat);
  endfunction

  function automatic trig_rec_t unpack_trig_rec(desc_rows_t rows);
    logic [3*DescRowWidth-1:0] flat;
    flat = {rows};
    return flat[$bits(trig_rec_t)-1:0];
  endfunction

  // EVENT MEMORY
  typedef struct packed {
    bank_t bank;  // (page + line) mod NumBanks, from a register
  } mem_wr_req_t;

  // The line a link presented with its request, driven one cycle after it
  typedef struct packed {
    page_t      page;
    line_idx_t  line;
    line_data_t data;
  } mem_wr_line_t;

  typedef struct packed {
    page_t     page;
    line_idx_t line;
  } mem_rd_req_t;

  typedef struct packed {line_data_t data;} mem_rd_rsp_t;

  // PAGES
  typedef struct packed {
    page_t page;
    page_t next;
  } next_wr_t;

  typedef struct packed {page_t page;} next_rd_req_t;

  typedef struct packed {page_t next;} next_rd_rsp_t;

  // BUILDER COMMANDS
  typedef enum logic {
    BLD_READOUT = 1'b0,
    BLD_DISCARD = 1'b1
  } bld_op_e;

  typedef struct packed {
    logic         op;         // bld_op_e
    slot_t        slot;
    link_mask_t   link_mask;
    trig_status_t status;
  } bld_cmd_t;

  typedef struct packed {slot_t slot;} bld_ack_t;

  // Builder to readout interface. A word with eof set is not sent; it carries the
  // mask of links whose recomputed CRC differs in data[11:0] and the abort flag in
  // data[16], and the readout interface replaces it with the trailer.
  typedef struct packed {
    logic [31:0] data;
    logic        first;
    logic        eof;
  } bld_word_t;

  // READOUT STREAM
  typedef struct packed {
    logic [31:0] data;
    logic        first;
    logic        last;
  } rdo_word_t;

  // APB4
  localparam int unsigned ApbAddrWidth = 16;

  typedef struct packed {
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [ApbAddrWidth-1:0] paddr;
    logic [31:0]             pwdata;
    logic [3:0]              pstrb;
    logic [2:0]              pprot;
  } apb_req_t;

  typedef struct packed {
    logic [31:0] prdata;
    logic        pready;
    logic        pslverr;
  } apb_rsp_t;

  // BUSY CAUSES
  typedef enum int unsigned {
    BUSY_SLOT     = 0,
    BUSY_PAGE     = 1,
    BUSY_HALT     = 2,
    BUSY_FORCED   = 3,
    BUSY_RECOVERY = 4
  } busy_cause_e;

  localparam int unsigned NumBusyCauses = 5;
  typedef logic [NumBusyCauses-1:0] busy_causes_t;

  // REGISTER WINDOWS
  // A window access is one APB transfer forwarded to a RAM-backed unit. The unit
  // takes the request with valid/ready and answers once with rsp_valid, for a
  // write as well as for a read. addr is the word address inside the window.
  localparam int unsigned WinAddrWidth = 12;

  typedef struct packed {
    logic                    write;
    logic [WinAddrWidth-1:0] addr;
    logic [31:0]             wdata;
  } win_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;    // answered with PSLVERR, a write has no effect
  } win_rsp_t;

  // PATTERN INJECTOR
  localparam int unsigned InjLengthWidth = 12;
  localparam int unsigned InjIdleWidth = 4;

  typedef struct packed {
    logic [InjLengthWidth-1:0] length;      // payload words per section
    logic [InjIdleWidth-1:0]   idle;        // IDLE words after every payload word
    logic                      code_err;    // fault: code error on the first payload word
    logic                      bad_header;  // fault: header that never matches
    logic                      drop_end;    // fault: no END pair
    logic                      self_test;   // play the front end of this link
  } inj_ctl_t;

  // FSM SNAPSHOT
  // State of every control FSM, captured by the register file. Each unit drives
  // its own field; the encodings are listed in the specification.
  localparam int unsigned FsmWidth = 4;

  typedef logic [FsmWidth-1:0] fsm_state_t;
  typedef logic [MaxSlots-1:0][2:0] slot_fsm_t;

  typedef struct packed {
    fsm_state_t                alloc;
    fsm_state_t                recovery;
    fsm_state_t                rdo;
    fsm_state_t                pack;
    fsm_state_t                lines;
    fsm_state_t                fetch;
    slot_fsm_t                 slot;
    fsm_state_t [MaxLinks-1:0] inject;
    fsm_state_t [MaxLinks-1:0] link;
  } tev_fsm_t;

  // REGISTER FILE OUTPUTS
  typedef struct packed {
    logic                                 run_en;
    logic                                 force_busy;
    link_mask_t                           link_en;
    bc_cnt_t                              orbit_len;
    bunch_time_t                          l1_win_min;
    bunch_time_t                          l1_win_max;
    bunch_time_t                          l1_timeout;
    bunch_time_t                          l2_win_min;
    bunch_time_t                          l2_win_max;
    bunch_time_t                          l2_timeout;
    bunch_time_t                          link_timeout;
    bunch_time_t                          reaction_time;
    logic [SlotWidth:0]                   slot_reserve;
    page_count_t                          page_reserve;
    logic [NumViolCodes-1:0]              halt_mask;
    logic [MaxLinks-1:0][SecLenWidth-1:0] cap;            // payload words
    logic [MaxLinks-1:0][11:0]            bc_offset;      // bunches, below orbit_len
    inj_ctl_t [MaxLinks-1:0]              inj;            // pattern injector per link
  } tev_ctl_t;

  // Recovery requests, one-cycle pulses from the register file. The register file
  // forwards a request only while no other one runs.
  typedef struct packed {
    logic       run_clear;
    logic       halt_clear;
    logic       builder_reset;
    link_mask_t link_reset;
  } tev_cmd_t;

  // Recovery controller to register file
  typedef struct packed {
    logic busy;                // a request is running
    logic run_clear_active;
    logic builder_reset_done;  // one-cycle pulses
    logic link_reset_done;
    logic run_clear_done;
    logic counter_clear;       // run clear clears every counter
  } tev_rcv_t;

  // STATUS AND EVENTS INTO THE REGISTER FILE
  typedef struct packed {
    logic                    fill_done;             // free list filled after reset
    logic                    run_idle;              // every slot FREE and no claim outstanding
    logic                    halted;
    logic                    busy;
    busy_causes_t            busy_causes;
    logic [SlotWidth:0]      free_slots;
    page_count_t             free_pages;
    logic [PageCountWidth:0] avail_pages;           // two's complement
    logic                    builder_idle;
    logic                    builder_reset_active;
    link_mask_t              link_reset_active;
  } tev_stat_t;

  typedef struct packed {
    logic        l0_busy;        // L0 received while busy
    logic        acq_done;       // last section of an event closed
    logic [15:0] acq_cycles;     // L1A to last close
    logic        rdo_done;       // builder acknowledged a readout
    logic [15:0] rdo_cycles;     // command to acknowledge
    logic        evt_read;
    logic        evt_discarded;
  } tev_evt_t;

endpackage
