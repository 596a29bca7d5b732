// Packer stage of the builder: fragment words, section CRC checks and readout acks.
module tev_bld_pack #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type bld_word_t = tev_pkg::bld_word_t
) (
    input logic clk,
    input logic rst_n,
    input logic hold,  // builder reset: start nothing
    input logic abort,  // builder reset: drop the fragment and its read data
    // prepared readout, the record read from the descriptor rows
    input logic prepared,
    input logic record_valid,  // record fields valid in this cycle
    input tev_pkg::trig_rec_t record,
    input tev_pkg::trig_status_t record_status,
    input tev_pkg::link_mask_t record_mask,
    input tev_pkg::slot_t record_slot,
    output logic start,  // first word taken by the readout interface
    output logic record_release,
    output logic header_busy,  // header words still read the prepared sections
    // sections of the prepared readout
    input tev_pkg::bld_sec_t secs[Cfg.NumLinks],
    input logic lines_done,  // line fetch idle
    // read data
    input logic rsp_valid,
    input tev_pkg::line_data_t rsp_line,
    output logic line_pop,
    // readout interface
    output logic out_valid,
    output bld_word_t out_word,
    input logic out_ready,
    output logic ack_valid,
    output tev_pkg::slot_t ack_slot,
    output logic idle,
    output tev_pkg::fsm_state_t fsm
);

  import tev_pkg::*;
  import tev_crc_pkg::*;

  localparam int unsigned HeaderWords = 20;
  localparam int unsigned HeaderLinkBase = 8;
  localparam int unsigned HeaderIndexWidth = $clog2(HeaderWords);
  localparam logic [7:0] HeaderMarker = 8'hA5;
  localparam logic [3:0] FormatVersion = 4'h1;
  localparam logic [31:0] EndPair = {EndWord, EndWord};
  localparam crc_t EmptyCrc = crc32_final(crc32_update32(crc32_init(), EndPair));
  localparam int unsigned AckWaitBit = 3;

  typedef logic [HeaderIndexWidth-1:0] header_index_t;
  typedef logic [Cfg.NumLinks-1:0] links_t;

  typedef enum logic [2:0] {
    PackIdle,
    PackHeader,
    PackSection,
    PackCrc,
    PackEof
  } pack_state_e;

  pack_state_e   state_q;
  header_index_t header_index_q;
  slot_t         slot_q;
  links_t        mask_q;
  links_t        data_q;  // links with a close line
  links_t        remaining_q;  // links after link_q
  link_id_t      link_q;
  sec_len_t      words_left_q;
  logic          upper_q;  // upper half of the line goes next
  crc_t          crc_q;
  crc_t          crc_word_q;  // CRC of the section as computed at the input
  link_mask_t    mismatch_q;
  logic          out_valid_q;
  bld_word_t     out_word_q;
  logic          readout_q;  // command taken, not yet acknowledged
  logic          ack_pending_q;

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

  // READ DATA
  logic                                         line_valid;
  line_data_t                                   line_data;
  logic                                         fifo_ready;
  logic       [$clog2(Cfg.ReadDataDepth+1)-1:0] line_level;

  tev_fifo #(
      .Depth       (Cfg.ReadDataDepth),
      .data_t      (line_data_t),
      .GatedEntries(1'b1)
  ) u_read_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_valid),
      .in_ready (fifo_ready),
      .in_data  (rsp_line),
      .out_valid(line_valid),
      .out_ready(line_pop),
      .out_data (line_data),
      .level    (line_level)
  );

  // TRIGGER WORDS
  // The record comes straight from the descriptor macros, so its fields pass one
  // select into a word register ahead of the header word that carries them.
  header_index_t        header_index;
  logic                 load;
  header_index_t        record_index;
  logic          [31:0] record_field;
  logic          [31:0] record_word_q;

  assign header_index = (state_q == PackIdle) ? '0 : header_index_q;

  // Between fragments the register holds the first field for the next header word.
  always_comb begin
    record_index = '0;
    unique case (state_q)
      PackIdle: record_index = load ? header_index_t'(1) : '0;
      PackHeader: record_index = load ? header_index_q + 1'b1 : header_index_q;
      PackSection, PackCrc, PackEof: ;
    endcase
  end


  always_comb begin
    record_field = '0;
    case (record_index)
      0: record_field[$bits(cluster_t)-1:0] = record.cluster;
      1: record_field[$bits(evt_cnt_t)-1:0] = record.evt;
      2: record_field[$bits(bc_cnt_t)-1:0] = record.bc;
      3: record_field = record.orbit;
      4: record_field = record.classes[31:0];
      5: record_field = record.classes[63:32];
      6: record_field = record.classes[95:64];
      7: record_field[3:0] = record.classes[99:96];
      default: ;
    endcase
  end

  logic record_word_valid_q;

  always_ff @(posedge clk) begin
    record_word_q <= record_field;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_word_valid_q <= 1'b0;
    end else begin
      record_word_valid_q <= record_valid;
    end
  end

  // HEADER WORDS
  link_id_t        header_link;
  logic     [31:0] header_data;
  logic            header_ready;

  assign header_link = link_id_t'(header_index - header_index_t'(HeaderLinkBase));

  always_comb begin
    header_ready = 1'b1;
    header_data  = '0;
    if (header_index < header_index_t'(HeaderLinkBase)) begin
      header_ready = record_word_valid_q;
    end
    case (header_index)
      0: begin
        header_data = {HeaderMarker, FormatVersion, 4'h0, 8'(HeaderWords), 4'h0, 4'h0};
        header_data[$bits(cluster_t)-1:0] = record_word_q[$bits(cluster_t)-1:0];
      end
      1: header_data = {record_status, record_word_q[$bits(evt_cnt_t)-1:0]};
      2: header_data = {4'h0, record_mask, 4'h0, record_word_q[$bits(bc_cnt_t)-1:0]};
      3, 4, 5, 6, 7: header_data = record_word_q;
      default: begin
        if ((32'(header_link) < Cfg.NumLinks) && mask_q[header_link]) begin
          header_data = {secs[header_link].flags, 12'h000, secs[header_link].len};
        end
      end
    endcase
  end

  // SECTION WORDS
  logic [31:0] payload_data;
  logic        payload_last;  // last payload word of the section
  crc_t        payload_crc;
  crc_t        section_crc;

  assign payload_last = words_left_q <= sec_len_t'(1);
  assign payload_data = {
    payload_last ? 16'h0000 : (upper_q ? line_data[63:48] : line_data[31:16]),
    upper_q ? line_data[47:32] : line_data[15:0]
  };
  assign payload_crc = payload_last ? crc32_update16(
      crc_q, payload_data[15:0]
  ) : crc32_update32(
      crc_q, payload_data
  );
  assign section_crc = crc32_final(crc32_update32(crc_q, EndPair));

  // SECTION ENTRY
  // The next link's section is entered with the last header word or with the CRC
  // word of the link before. Its close line, the first line of its walk, is taken from
  // the read-data FIFO in the same cycle and gives the length and the CRC word.
  logic        entry_point;
  links_t      entry_links;
  link_id_t    entry_link;
  logic        entry_close;
  // the flags of a close line are in the header already
  /* verilator lint_off UNUSEDSIGNAL */
  close_line_t close_line;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_point = ((state_q == PackHeader) &&
                        (header_index_q == header_index_t'(HeaderWords - 1))) ||
      (state_q == PackCrc);
  assign entry_links = (state_q == PackHeader) ? mask_q : remaining_q;
  assign entry_link = first_link(entry_links);
  assign entry_close = entry_point && (entry_links != '0) && data_q[entry_link];
  assign close_line = close_line_t'(line_data);

  // NEXT WORD
  // A first word is held back from the first cycle of a builder reset, a cycle ahead
  // of the abort, so that no readout starts inside the reset.
  logic      withhold;
  logic      advance;
  logic      word_valid;
  bld_word_t word;

  assign withhold = hold && out_word_q.first;
  assign advance  = !out_valid_q || (out_ready && !withhold);

  always_comb begin
    word       = '0;
    word_valid = 1'b0;
    unique case (state_q)
      PackIdle: begin
        word_valid = prepared && header_ready && lines_done && !hold && !ack_pending_q;
        word.data  = header_data;
        word.first = 1'b1;
      end
      PackHeader: begin
        word_valid = header_ready && (!entry_close || line_valid);
        word.data  = header_data;
      end
      PackSection: begin
        if (words_left_q != '0) begin
          word_valid = line_valid;
          word.data  = payload_data;
        end else begin
          word_valid = 1'b1;
          word.data  = EndPair;
        end
      end
      PackCrc: begin
        word_valid = !entry_close || line_valid;
        word.data  = crc_word_q;
      end
      PackEof: begin
        word_valid = 1'b1;
        word.eof   = 1'b1;
        word.data  = 32'(mismatch_q);
      end
    endcase
  end

  // The readout is taken from the command port only when the readout interface
  // takes its first word. A first word still held here when a builder reset cuts
  // the fragment is dropped, and its event stays queued.
  assign load = advance && word_valid && !abort;
  assign start = out_valid && out_ready && out_word_q.first;
  assign record_release = load && (state_q == PackHeader) &&
      (header_index_q == header_index_t'(HeaderLinkBase - 1));
  assign header_busy = state_q == PackHeader;

  // Lines left in the FIFO by a cut fragment are dropped during the reset.
  logic payload_load;
  logic entry_step;

  assign payload_load = load && (state_q == PackSection) && (words_left_q != '0);
  assign entry_step = load && entry_point;
  assign line_pop = abort ? line_valid :
      ((payload_load && (upper_q || (words_left_q <= sec_len_t'(2)))) || (entry_step && entry_close));

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= PackIdle;
      header_index_q <= '0;
      slot_q         <= '0;
      mask_q         <= '0;
      data_q         <= '0;
      remaining_q    <= '0;
      link_q         <= '0;
      words_left_q   <= '0;
      upper_q        <= 1'b0;
      mismatch_q     <= '0;
    end else if (abort) begin
      state_q <= PackIdle;
    end else if (load) begin
      unique case (state_q)
        PackIdle: begin
          state_q        <= PackHeader;
          header_index_q <= header_index_t'(1);
          slot_q         <= record_slot;
          mask_q         <= record_mask[Cfg.NumLinks-1:0];
          for (int unsigned link = 0; link < Cfg.NumLinks; link++) begin
            data_q[link] <= record_mask[link] && secs[link].has_data;
          end
          mismatch_q <= '0;
        end
        PackHeader: begin
          header_index_q <= header_index_q + 1'b1;
        end
        PackSection: begin
          if (words_left_q != '0) begin
            words_left_q <= payload_last ? '0 : words_left_q - sec_len_t'(2);
            upper_q      <= !upper_q;
          end else begin
            state_q            <= PackCrc;
            mismatch_q[link_q] <= section_crc != crc_word_q;
          end
        end
        PackCrc: ;
        PackEof: begin
          state_q <= PackIdle;
        end
      endcase

      // next section, or the end of the fragment after the last one
      if (entry_point) begin
        if (entry_links != '0) begin
          state_q      <= PackSection;
          link_q       <= entry_link;
          remaining_q  <= entry_links & (entry_links - 1'b1);
          words_left_q <= entry_close ? close_line.len : '0;
          upper_q      <= 1'b0;
        end else begin
          state_q <= PackEof;
        end
      end
    end
  end

  // CRC word of the section, from its close line
  always_ff @(posedge clk) begin
    if (entry_step) begin
      crc_word_q <= entry_close ? close_line.crc : EmptyCrc;
    end
  end

  // section CRC over payload and END words
  always_ff @(posedge clk) begin
    if (entry_step) begin
      crc_q <= crc32_init();
    end else if (payload_load) begin
      crc_q <= payload_crc;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (abort) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= word_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_word_q <= word;
    end
  end

  // The word on offer is withdrawn while a builder reset cuts the fragment.
  assign out_valid = out_valid_q && !abort && !withhold;
  assign out_word  = out_word_q;

  // ACKNOWLEDGE
  // The slot goes back once the last word is accepted, or the fragment is cut, and
  // every page is returned.
  logic eof_fire;

  assign eof_fire  = out_valid && out_ready && out_word_q.eof;
  assign ack_valid = (eof_fire || ack_pending_q) && lines_done;
  assign ack_slot  = slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_q     <= 1'b0;
      ack_pending_q <= 1'b0;
    end else begin
      if (start) begin
        readout_q <= 1'b1;
      end else if (ack_valid) begin
        readout_q <= 1'b0;
      end
      if (ack_valid) begin
        ack_pending_q <= 1'b0;
      end else if (eof_fire || (abort && readout_q)) begin
        ack_pending_q <= 1'b1;
      end
    end
  end

  assign idle = (state_q == PackIdle) && !out_valid_q && !readout_q && (line_level == '0);

  // STATE SNAPSHOT
  always_comb begin
    fsm             = '0;
    fsm[2:0]        = state_q;
    fsm[AckWaitBit] = ack_pending_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a first word held back by a builder reset stays as it was
  logic word_kept;

  assign word_kept = out_valid || withhold;

  assert property (out_valid && !out_ready |=> abort || (word_kept && $stable(out_word)))
  else $error("tev_bld_pack: word dropped or changed before it was accepted");

  assert property (rsp_valid |-> fifo_ready)
  else $error("tev_bld_pack: read-data FIFO overflow");

  assert property (line_pop |-> line_valid)
  else $error("tev_bld_pack: read-data FIFO underflow");

  assert property (load && (state_q == PackIdle) |-> !out_valid_q || eof_fire)
  else $error("tev_bld_pack: fragment started before the previous one closed");

  assert property (start |-> (state_q != PackIdle) && !readout_q)
  else $error("tev_bld_pack: two readouts in progress");

  assert property (ack_valid |-> readout_q)
  else $error("tev_bld_pack: acknowledge without a readout");

  assert property (ack_pending_q |-> readout_q)
  else $error("tev_bld_pack: acknowledge pending without a readout");

  assert property (out_valid && out_word.first |-> !out_word.eof)
  else $error("tev_bld_pack: first word marked as end of fragment");

  assert property ((state_q == PackIdle) && !abort |-> !line_valid)
  else $error("tev_bld_pack: read data outside a fragment");

  assert property (entry_step && entry_close |-> close_line.zero == '0)
  else $error("tev_bld_pack: section entered on a line that is not a close line");
`endif

endmodule
