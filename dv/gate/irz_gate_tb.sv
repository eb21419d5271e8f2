module irz_gate_tb;

  import irz_pkg::*;
  import irz_tb_pkg::*;

  localparam int unsigned NumRd = 4;
  localparam int unsigned NumWr = 2;
  localparam int unsigned ReleaseEdges = 4;

  logic clk;
  logic rst_n;
  logic guard;
  logic active;
  logic [2:0] release_count;

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_rd_req_t [NumRd-1:0] rd_req;
  axi_rd_rsp_t [NumRd-1:0] rd_rsp;
  axi_wr_req_t [NumWr-1:0] wr_req;
  axi_wr_rsp_t [NumWr-1:0] wr_rsp;
  logic irq;

  logic [NumRd-1:0] rd_event;
  logic [NumWr-1:0] wr_event;
  logic [NumWr-1:0] wr_stalled;
  int unsigned wr_data_outstanding[NumWr];

  initial clk = 1'b0;
  always #2 clk = ~clk;

  always @(posedge clk) cycle++;

  // reset window: low reset up to the fourth rising edge after it rises
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_count <= '0;
    else if (release_count != 3'(ReleaseEdges)) release_count <= release_count + 3'd1;
  end

  assign guard  = !rst_n || release_count != 3'(ReleaseEdges);
  assign active = !guard;

  // synthesized netlist of irz_gate_top
  irz_gate_top dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .axi_rd_req_o (rd_req),
      .axi_rd_rsp_i (rd_rsp),
      .axi_wr_req_o (wr_req),
      .axi_wr_rsp_i (wr_rsp),
      .irq_o        (irq),
      .rd_ar_valid_o(),
      .rd_r_ready_o (),
      .wr_aw_valid_o(),
      .wr_w_valid_o (),
      .wr_b_ready_o (),
      .pready_o     (),
      .pslverr_o    ()
  );

  irz_tb_host host (
      .clk_i    (clk),
      .guard_i  (guard),
      .rst_no   (rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp),
      .irq_i    (irq)
  );

  for (genvar p = 0; p < NumRd; p++) begin : g_rd
    irz_tb_axi_rd #(
        .Port(p)
    ) memory_rd (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .active_i    (active),
        .req_i       (rd_req[p]),
        .rsp_o       (rd_rsp[p]),
        .data_event_o(rd_event[p])
    );
  end

  for (genvar p = 0; p < NumWr; p++) begin : g_wr
    irz_tb_axi_wr #(
        .Port(p)
    ) memory_wr (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .active_i          (active),
        .req_i             (wr_req[p]),
        .rsp_o             (wr_rsp[p]),
        .data_event_o      (wr_event[p]),
        .stall_o           (wr_stalled[p]),
        .data_outstanding_o(wr_data_outstanding[p])
    );
  end

  // outputs quiet and known in reset
  always @(posedge clk) begin
    if (guard && cycle > 2) begin
      for (int p = 0; p < int'(NumRd); p++) begin
        if (rd_req[p].ar_valid !== 1'b0 || rd_req[p].r_ready !== 1'b0) begin
          fail(
              $sformatf(
              "rd port %0d: ARVALID %b RREADY %b in reset", p, rd_req[p].ar_valid, rd_req[p].r_ready
              ));
        end
      end
      for (int p = 0; p < int'(NumWr); p++) begin
        if (wr_req[p].aw_valid !== 1'b0 || wr_req[p].w_valid !== 1'b0 ||
            wr_req[p].b_ready !== 1'b0) begin
          fail($sformatf(
               "wr port %0d: AWVALID %b WVALID %b BREADY %b in reset",
               p,
               wr_req[p].aw_valid,
               wr_req[p].w_valid,
               wr_req[p].b_ready
               ));
        end
      end
      if (apb_rsp.pready !== 1'b0) fail("PREADY high in reset");
      if (irq !== 1'b0) fail("irq_o high in reset");
    end
  end

endmodule
