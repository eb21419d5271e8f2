interface cmd_proc_apb_if (
    input logic clk
);
  irz_pkg::apb_req_t req;
  irz_pkg::apb_rsp_t rsp;
endinterface
