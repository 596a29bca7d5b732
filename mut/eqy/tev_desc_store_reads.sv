// Descriptor store with its read data taken apart as the builder takes it.
module tev_desc_store_reads
  import tev_pkg::*;
#(
    localparam int unsigned NumLinks = TevCfgDefault.NumLinks,
    localparam int unsigned ReadLatency = TevCfgDefault.DescReadLatency
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        trig_wr_valid,
    input  trig_wr_t                    trig_wr,
    output logic                        trig_wr_ready,
    input  logic         [NumLinks-1:0] close_valid,
    input  sec_close_t                  close        [NumLinks],
    output logic         [NumLinks-1:0] close_ready,
    output logic         [NumLinks-1:0] done_valid,
    output sec_done_t                   done         [NumLinks],
    input  logic                        rd_valid,
    input  desc_rd_req_t                rd_req,
    output logic                        rd_ready,
    output logic                        rd_rsp_valid,
    output trig_rec_t                   record,
    output logic                        recs_valid,
    output sec_rec_t     [         2:0] recs
);

  // READ REQUEST
  // The builder reads group 0 for the trigger record and groups 1 to 4 for the
  // section descriptors, so any other group is mapped onto group 0.
  desc_rd_req_t builder_req;

  always_comb begin
    builder_req = rd_req;
    if (32'(rd_req.group) >= DescGroups) begin
      builder_req.group = '0;
    end
  end

  desc_rd_rsp_t rsp;

  tev_desc_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .trig_wr_valid(trig_wr_valid),
      .trig_wr      (trig_wr),
      .trig_wr_ready(trig_wr_ready),
      .close_valid  (close_valid),
      .close        (close),
      .close_ready  (close_ready),
      .done_valid   (done_valid),
      .done         (done),
      .rd_valid     (rd_valid),
      .rd_req       (builder_req),
      .rd_ready     (rd_ready),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp       (rsp)
  );

  // READ DATA
  // tev_builder reads the record from the rows in every cycle, and tev_bld_fetch
  // takes section records only from the response to a read of groups 1 to 4.
  logic [ReadLatency-1:0] section_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      section_read <= '0;
    end else begin
      section_read <= {
        section_read[ReadLatency-2:0], rd_valid && rd_ready && builder_req.group != '0
      };
    end
  end

  assign record     = unpack_trig_rec(rsp.rows);
  assign recs_valid = rd_rsp_valid && section_read[ReadLatency-1];

  always_comb begin
    for (int unsigned row = 0; row < 3; row++) begin
      recs[row] = recs_valid ? sec_rec_t'(rsp.rows[row][$bits(sec_rec_t)-1:0]) : '0;
    end
  end

endmodule
