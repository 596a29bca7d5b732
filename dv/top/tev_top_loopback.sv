`timescale 1ns / 1ps

// Stand-in for the design in the build without it: plays the model's fragments back.
//
// It lets the testbench, the model and the scoreboard run alone. The stream carries
// the model's published fragments, busy is the model's (with its own fill time), APB reads return the model's
// register view, and the fill of the free list takes FillCycles.
module tev_top_loopback
  import tev_pkg::*;
  import tev_tb_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  apb_req_t  apb_req,
    output apb_rsp_t  apb_rsp,
    output logic      rdo_valid,
    output rdo_word_t rdo_word,
    input  logic      rdo_ready,
    input  logic      pause,
    output logic      busy,
    output logic      irq
);

  localparam int unsigned FillCycles = 540;

  int next_number;
  int word_index;
  logic [31:0] words[$];
  int fill_count;
  bit active;
  logic [1:0] sync;

  always_comb begin
    apb_rsp = '0;
    if (active && apb_req.psel && apb_req.penable) begin
      apb_rsp.pready = 1'b1;
      if (apb_req.pwrite) begin
        apb_rsp.pslverr =
            tb_top.u_model.write_refused(apb_req.paddr, apb_req.pwdata, apb_req.pstrb);
      end else begin
        apb_rsp.pslverr = tb_top.u_model.read_refused(apb_req.paddr);
        apb_rsp.prdata  = tb_top.u_model.register_value(apb_req.paddr);
        if (apb_req.paddr == RegStatus) apb_rsp.prdata[StatusFillDone] = fill_count >= FillCycles;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync <= '0;
      active <= 0;
      fill_count <= 0;
      rdo_valid <= 0;
      rdo_word <= '0;
      busy <= 1;
      irq <= 0;
      words.delete();
      next_number <= tb_top.u_model.exp_published;
    end else begin
      sync   <= {sync[0], 1'b1};
      active <= sync[1];
      if (active && fill_count < FillCycles) fill_count <= fill_count + 1;
      busy <= |(tb_top.u_model.model_causes & ~(busy_causes_t'(1) << BUSY_FORCED)) || !tb_top.u_model.run_en ||
          tb_top.u_model.force_busy || fill_count < FillCycles;
      irq <= |(tb_top.u_model.irq_status & tb_top.u_model.irq_enable);
      if (rdo_valid && rdo_ready) begin
        if (word_index + 1 < int'(words.size())) begin
          word_index = word_index + 1;
          rdo_word <= '{
              data: words[word_index],
              first: 1'b0,
              last: word_index + 1 == int'(words.size())
          };
        end else begin
          rdo_valid <= 1'b0;
          words.delete();
        end
      end else if (!rdo_valid && active && !pause && next_number < tb_top.u_model.exp_published) begin
        words = tb_top.u_model.exp_words[tb_top.u_model.published_ids[next_number]];
        next_number <= next_number + 1;
        word_index = 0;
        rdo_valid <= 1'b1;
        rdo_word  <= '{data: words[0], first: 1'b1, last: words.size() == 1};
      end
    end
  end

endmodule
