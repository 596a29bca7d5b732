`timescale 1ns / 1ps

// Gate-level stand-in for tev_top that packs the struct ports onto the netlist's vectors.
module tev_top
  import tev_pkg::*;
#(
    parameter tev_cfg_t Cfg = TevCfgDefault
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      bc_strobe,
    input  link_in_t  link_in   [Cfg.NumLinks],
    input  logic      trig_valid,
    input  trig_msg_t trig_msg,
    input  apb_req_t  apb_req,
    output apb_rsp_t  apb_rsp,
    output logic      rdo_valid,
    output rdo_word_t rdo_word,
    input  logic      rdo_ready,
    input  logic      pause,
    output logic      busy,
    output logic      irq
);

  localparam int unsigned LinkBits = $bits(link_in_t);

  // LINK PORT
  // Synthesis flattens the unpacked link array with link 0 in the top bits.
  logic [Cfg.NumLinks*LinkBits-1:0] link_in_bits;

  for (genvar link = 0; link < Cfg.NumLinks; link++) begin : g_link
    assign link_in_bits[(Cfg.NumLinks-1-link)*LinkBits+:LinkBits] = link_in[link];
  end

  // NETLIST
  tev_top_gates u_gates (
      .clk       (clk),
      .rst_n     (rst_n),
      .bc_strobe (bc_strobe),
      .link_in   (link_in_bits),
      .trig_valid(trig_valid),
      .trig_msg  (trig_msg),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .rdo_valid (rdo_valid),
      .rdo_word  (rdo_word),
      .rdo_ready (rdo_ready),
      .pause     (pause),
      .busy      (busy),
      .irq       (irq)
  );

endmodule
