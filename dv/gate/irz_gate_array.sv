// the gate netlist keeps irz_block_array as a cell with flat ports, renamed to this module, and
// unpacked arrays are flattened with element 0 in the high bits
module irz_gate_array
  import irz_pkg::*;
#(
    localparam irz_cfg_t Cfg = IrzTestCfg,
    localparam int unsigned Units = Cfg.NumUnits,
    localparam int unsigned ProdW = $bits(irz_spmv_prod_t),
    localparam int unsigned SumW = $bits(irz_spmv_sum_t),
    localparam int unsigned JobW = $bits(irz_bjob_t),
    localparam int unsigned TagW = $bits(irz_blk_tag_t),
    localparam int unsigned BlkSumW = $bits(irz_blk_sum_t)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                cmd_start_i,
    input  irz_cmd_t                            cmd_i,
    input  logic                                kill_i,
    output logic                                idle_o,
    input  logic          [          Units-1:0] spmv_valid_i,
    output logic          [          Units-1:0] spmv_ready_o,
    input  logic          [    Units*ProdW-1:0] spmv_prod_i,
    input  logic          [  Units*RawVecW-1:0] spmv_sum_i,
    output logic          [          Units-1:0] spmv_res_valid_o,
    output logic          [     Units*SumW-1:0] spmv_res_o,
    input  logic                                grp_valid_i,
    output logic                                grp_ready_o,
    input  irz_grp_load_t                       grp_i,
    input  logic          [          Units-1:0] bjob_valid_i,
    output logic          [          Units-1:0] bjob_ready_o,
    input  logic          [     Units*JobW-1:0] bjob_i,
    output logic          [          Units-1:0] acc_req_valid_o,
    input  logic          [          Units-1:0] acc_req_ready_i,
    output logic          [     Units*TagW-1:0] acc_req_tag_o,
    input  logic          [Units*AccBlockW-1:0] acc_sum_i,
    output logic          [          Units-1:0] acc_res_valid_o,
    output logic          [  Units*BlkSumW-1:0] acc_res_o,
    output logic                                flag_invalid_o,
    output logic                                flag_overflow_o,
    output logic          [          Units-1:0] unit_busy_o
);

  irz_spmv_prod_t                 spmv_prod  [Units];
  logic           [  RawVecW-1:0] spmv_sum   [Units];
  irz_spmv_sum_t                  spmv_res   [Units];
  irz_bjob_t                      bjob       [Units];
  irz_blk_tag_t                   acc_req_tag[Units];
  logic           [AccBlockW-1:0] acc_sum    [Units];
  irz_blk_sum_t                   acc_res    [Units];

  for (genvar unit = 0; unit < Units; unit++) begin : gen_unit
    localparam int unsigned Slot = Units - 1 - unit;
    assign spmv_prod[unit] = spmv_prod_i[Slot*ProdW+:ProdW];
    assign spmv_sum[unit] = spmv_sum_i[Slot*RawVecW+:RawVecW];
    assign spmv_res_o[Slot*SumW+:SumW] = spmv_res[unit];
    assign bjob[unit] = bjob_i[Slot*JobW+:JobW];
    assign acc_req_tag_o[Slot*TagW+:TagW] = acc_req_tag[unit];
    assign acc_sum[unit] = acc_sum_i[Slot*AccBlockW+:AccBlockW];
    assign acc_res_o[Slot*BlkSumW+:BlkSumW] = acc_res[unit];
  end

  irz_block_array #(
      .Cfg(Cfg)
  ) u_block_array (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_start_i     (cmd_start_i),
      .cmd_i           (cmd_i),
      .kill_i          (kill_i),
      .idle_o          (idle_o),
      .spmv_valid_i    (spmv_valid_i),
      .spmv_ready_o    (spmv_ready_o),
      .spmv_prod_i     (spmv_prod),
      .spmv_sum_i      (spmv_sum),
      .spmv_res_valid_o(spmv_res_valid_o),
      .spmv_res_o      (spmv_res),
      .grp_valid_i     (grp_valid_i),
      .grp_ready_o     (grp_ready_o),
      .grp_i           (grp_i),
      .bjob_valid_i    (bjob_valid_i),
      .bjob_ready_o    (bjob_ready_o),
      .bjob_i          (bjob),
      .acc_req_valid_o (acc_req_valid_o),
      .acc_req_ready_i (acc_req_ready_i),
      .acc_req_tag_o   (acc_req_tag),
      .acc_sum_i       (acc_sum),
      .acc_res_valid_o (acc_res_valid_o),
      .acc_res_o       (acc_res),
      .flag_invalid_o  (flag_invalid_o),
      .flag_overflow_o (flag_overflow_o),
      .unit_busy_o     (unit_busy_o)
  );

endmodule
