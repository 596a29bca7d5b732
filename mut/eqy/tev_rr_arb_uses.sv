// The round-robin arbiter at every width the block instantiates.
module tev_rr_arb_uses
  import tev_pkg::*;
#(
    localparam int unsigned DescWidth   = (TevCfgDefault.NumLinks + 2) / 3,
    localparam int unsigned LinkWidth   = TevCfgDefault.NumLinks,
    localparam int unsigned AllocWidth  = TevCfgDefault.NumLinks + 1,
    localparam int unsigned RegionWidth = TevCfgDefault.NumBanks
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [  DescWidth-1:0] desc_req,
    input  logic                   desc_advance,
    output logic [  DescWidth-1:0] desc_grant,
    input  logic [  LinkWidth-1:0] link_req,
    input  logic                   link_advance,
    output logic [  LinkWidth-1:0] link_grant,
    input  logic [ AllocWidth-1:0] alloc_req,
    input  logic                   alloc_advance,
    output logic [ AllocWidth-1:0] alloc_grant,
    input  logic [RegionWidth-1:0] region_req,
    input  logic                   region_advance,
    output logic [RegionWidth-1:0] region_grant
);

  // closes per descriptor macro
  tev_rr_arb #(
      .N(DescWidth)
  ) u_desc (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (desc_req),
      .advance(desc_advance),
      .grant  (desc_grant)
  );

  // links at the page grants and the memory banks
  tev_rr_arb #(
      .N(LinkWidth)
  ) u_link (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (link_req),
      .advance(link_advance),
      .grant  (link_grant)
  );

  // next-pointer writes of the links and the read
  tev_rr_arb #(
      .N(AllocWidth)
  ) u_alloc (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (alloc_req),
      .advance(alloc_advance),
      .grant  (alloc_grant)
  );

  // page regions
  tev_rr_arb #(
      .N(RegionWidth)
  ) u_region (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (region_req),
      .advance(region_advance),
      .grant  (region_grant)
  );

endmodule
