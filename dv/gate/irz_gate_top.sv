module irz_gate_top (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  irz_pkg::apb_req_t          apb_req_i,
    output irz_pkg::apb_rsp_t          apb_rsp_o,
    output irz_pkg::axi_rd_req_t [3:0] axi_rd_req_o,
    input  irz_pkg::axi_rd_rsp_t [3:0] axi_rd_rsp_i,
    output irz_pkg::axi_wr_req_t [1:0] axi_wr_req_o,
    input  irz_pkg::axi_wr_rsp_t [1:0] axi_wr_rsp_i,
    output logic                       irq_o,
    output logic                 [3:0] rd_ar_valid_o,
    output logic                 [3:0] rd_r_ready_o,
    output logic                 [1:0] wr_aw_valid_o,
    output logic                 [1:0] wr_w_valid_o,
    output logic                 [1:0] wr_b_ready_o,
    output logic                       pready_o,
    output logic                       pslverr_o
);

  irz_pkg::axi_rd_req_t rd_req[4];
  irz_pkg::axi_rd_rsp_t rd_rsp[4];
  irz_pkg::axi_wr_req_t wr_req[2];
  irz_pkg::axi_wr_rsp_t wr_rsp[2];

  // control outputs as plain bits for the reset check, which cannot read irz_pkg
  for (genvar p = 0; p < 4; p++) begin : gen_rd
    assign axi_rd_req_o[p] = rd_req[p];
    assign rd_rsp[p] = axi_rd_rsp_i[p];
    assign rd_ar_valid_o[p] = rd_req[p].ar_valid;
    assign rd_r_ready_o[p] = rd_req[p].r_ready;
  end

  for (genvar p = 0; p < 2; p++) begin : gen_wr
    assign axi_wr_req_o[p] = wr_req[p];
    assign wr_rsp[p] = axi_wr_rsp_i[p];
    assign wr_aw_valid_o[p] = wr_req[p].aw_valid;
    assign wr_w_valid_o[p] = wr_req[p].w_valid;
    assign wr_b_ready_o[p] = wr_req[p].b_ready;
  end

  assign pready_o  = apb_rsp_o.pready;
  assign pslverr_o = apb_rsp_o.pslverr;

  irz_spgemm_top #(
      .Cfg(irz_pkg::IrzTestCfg)
  ) u_top (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .apb_req_i   (apb_req_i),
      .apb_rsp_o   (apb_rsp_o),
      .axi_rd_req_o(rd_req),
      .axi_rd_rsp_i(rd_rsp),
      .axi_wr_req_o(wr_req),
      .axi_wr_rsp_i(wr_rsp),
      .irq_o       (irq_o)
  );

endmodule
