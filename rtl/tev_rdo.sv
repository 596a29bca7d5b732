// Readout interface: output FIFO, fragment trailer and pause at fragment boundaries.
module tev_rdo #(
    parameter tev_pkg::tev_cfg_t Cfg = tev_pkg::TevCfgDefault,
    parameter type bld_word_t = tev_pkg::bld_word_t,
    parameter type rdo_word_t = tev_pkg::rdo_word_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  bld_word_t           in_word,
    output logic                in_ready,
    output logic                idle,       // nothing queued and between fragments
    output logic                rdo_valid,
    output rdo_word_t           rdo_word,
    input  logic                rdo_ready,
    input  logic                pause,
    input  logic                abort,      // close the open fragment after its queued words
    output tev_pkg::fsm_state_t fsm
);

  import tev_crc_pkg::*;

  localparam logic [7:0] TrailerMarker = 8'h5A;
  localparam int unsigned EofAbortBit = 16;  // abort flag of the end-of-fragment word
  localparam int unsigned TrailerWords = 3;
  localparam int unsigned PauseHoldBit = 3;

  typedef enum logic [1:0] {
    TrailerNone,
    TrailerCount,  // T0 of an aborted fragment
    TrailerMask,
    TrailerCrc
  } trailer_e;

  trailer_e                   trailer_q;
  logic                       open_q;  // first word queued, T2 not yet
  logic                [15:0] count_q;  // words queued of this fragment
  logic                [31:0] crc_q;
  tev_pkg::link_mask_t        mask_q;

  // TRAILER INSERTION
  logic                       push_valid;
  rdo_word_t                  push_word;
  logic                       fifo_ready;
  logic                       push_fire;
  logic                       in_fire;
  logic                [15:0] trailer_count;

  assign in_ready      = fifo_ready && (trailer_q == TrailerNone);
  assign in_fire       = in_valid && in_ready;
  assign trailer_count = count_q + 16'(TrailerWords);

  always_comb begin
    push_valid = 1'b0;
    push_word  = '0;
    unique case (trailer_q)
      TrailerNone: begin
        push_valid = in_fire;
        if (in_word.eof) begin
          push_word.data = {TrailerMarker, 7'h00, in_word.data[EofAbortBit], trailer_count};
        end else begin
          push_word.data  = in_word.data;
          push_word.first = in_word.first;
        end
      end
      TrailerCount: begin
        push_valid     = 1'b1;
        push_word.data = {TrailerMarker, 7'h00, 1'b1, trailer_count};
      end
      TrailerMask: begin
        push_valid     = 1'b1;
        push_word.data = {20'h0, mask_q};
      end
      TrailerCrc: begin
        push_valid     = 1'b1;
        push_word.data = crc32_final(crc_q);
        push_word.last = 1'b1;
      end
    endcase
  end

  assign push_fire = push_valid && fifo_ready;

  // ABORT
  // A word taken in the abort cycle is queued ahead of the trailer, and a first word
  // taken then opens a fragment that the abort closes at once. An end-of-fragment
  // word taken then, or a trailer already under way, leaves nothing to close.
  logic abort_take;
  logic open_now;

  assign open_now   = open_q || (in_fire && in_word.first);
  assign abort_take = abort && (trailer_q == TrailerNone) && open_now && !(in_fire && in_word.eof);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trailer_q <= TrailerNone;
      open_q    <= 1'b0;
      count_q   <= '0;
      mask_q    <= '0;
    end else begin
      if (push_fire) begin
        count_q <= push_word.first ? 16'd1 : count_q + 1'b1;
        unique case (trailer_q)
          TrailerNone: begin
            if (in_word.eof) begin
              trailer_q <= TrailerMask;
              mask_q    <= in_word.data[11:0];
            end else if (in_word.first) begin
              open_q <= 1'b1;
            end
          end
          TrailerCount: trailer_q <= TrailerMask;
          TrailerMask:  trailer_q <= TrailerCrc;
          TrailerCrc: begin
            trailer_q <= TrailerNone;
            open_q    <= 1'b0;
          end
        endcase
      end

      if (abort_take) begin
        trailer_q <= TrailerCount;
        mask_q    <= '0;
      end
    end
  end

  // fragment CRC, each word low byte first
  always_ff @(posedge clk) begin
    if (push_fire) begin
      crc_q <= crc32_update32(push_word.first ? crc32_init() : crc_q, push_word.data);
    end
  end

  // OUTPUT FIFO
  logic                                       fifo_valid;
  rdo_word_t                                  head;
  logic      [$clog2(Cfg.OutFifoDepth+1)-1:0] fifo_level;
  logic                                       offered_q;  // word on offer, not yet taken

  tev_fifo #(
      .Depth       (Cfg.OutFifoDepth),
      .data_t      (rdo_word_t),
      .GatedEntries(1'b1)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (fifo_ready),
      .in_data  (push_word),
      .out_valid(fifo_valid),
      .out_ready(rdo_valid && rdo_ready),
      .out_data (head),
      .level    (fifo_level)
  );

  // PAUSE
  // Pause is registered so that rdo_valid comes from flops only. A first word is
  // offered only while the registered pause is low, and once offered it stays.
  logic pause_q;
  logic pause_hold;

  assign pause_hold = fifo_valid && head.first && pause_q && !offered_q;
  assign rdo_valid  = fifo_valid && !pause_hold;

  // The FIFO entries have no reset, so the flags are masked while it is empty and
  // the stream leaves reset with known first and last outputs.
  always_comb begin
    rdo_word       = head;
    rdo_word.first = head.first && fifo_valid;
    rdo_word.last  = head.last && fifo_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q   <= 1'b1;
      offered_q <= 1'b0;
    end else begin
      pause_q   <= pause;
      offered_q <= rdo_valid && !rdo_ready;
    end
  end

  assign idle = !open_q && (trailer_q == TrailerNone) && (fifo_level == '0);

  // STATE SNAPSHOT
  always_comb begin
    fsm = '0;
    unique case (trailer_q)
      TrailerNone:  fsm[2:0] = open_q ? 3'd1 : 3'd0;
      TrailerCount: fsm[2:0] = 3'd2;
      TrailerMask:  fsm[2:0] = 3'd3;
      TrailerCrc:   fsm[2:0] = 3'd4;
    endcase
    fsm[PauseHoldBit] = pause_hold;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The source drops the words of a cut fragment from the cycle after the abort. It
  // can also hold back a first word, which then stays as it was.
  logic in_kept;

  assign in_kept = in_valid || in_word.first;

  assert property (in_valid && !in_ready && !abort |=> abort || (in_kept && $stable(in_word)))
  else $error("tev_rdo: builder word dropped or changed before it was accepted");

  assert property (rdo_valid && !rdo_ready |=> rdo_valid && $stable(rdo_word))
  else $error("tev_rdo: readout word dropped or changed before it was taken");

  assert property (in_fire && in_word.first |-> !open_q && !in_word.eof)
  else $error("tev_rdo: fragment opened inside a fragment");

  assert property (in_fire && !in_word.first |-> open_q)
  else $error("tev_rdo: word outside a fragment");

  assert property (rdo_valid && rdo_word.first && pause_q |-> offered_q)
  else $error("tev_rdo: fragment started during pause");

  assert property (abort_take |=> trailer_q == TrailerCount)
  else $error("tev_rdo: abort did not start the trailer");

  assert property (trailer_q != TrailerNone |-> open_q)
  else $error("tev_rdo: trailer outside a fragment");

  // first and last pair up on the stream
  logic stream_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_open_q <= 1'b0;
    end else if (rdo_valid && rdo_ready) begin
      stream_open_q <= !rdo_word.last;
    end
  end

  assert property (rdo_valid && rdo_ready |-> rdo_word.first == !stream_open_q)
  else $error("tev_rdo: first and last flags do not pair up");

  assert property (rdo_valid |-> !(rdo_word.first && rdo_word.last))
  else $error("tev_rdo: fragment of one word");
`endif

endmodule
