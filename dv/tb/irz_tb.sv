module irz_tb;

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
  axi_rd_req_t rd_req[NumRd];
  axi_rd_rsp_t rd_rsp[NumRd];
  axi_wr_req_t wr_req[NumWr];
  axi_wr_rsp_t wr_rsp[NumWr];
  logic irq;

  logic [NumRd-1:0] rd_event;
  logic [NumWr-1:0] wr_event;
  logic [NumWr-1:0] wr_stalled;
  int unsigned wr_data_outstanding[NumWr];

  // clock
  initial clk = 1'b0;
  always #2 clk = ~clk;

  always @(posedge clk) cycle++;

  // flops start from random values and the synchronized reset may already be low, so the first
  // edge of reset is the one that clears them; assertions start after it
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    $asserton;
  end

  // reset window: low reset up to the fourth rising edge after it rises
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_count <= '0;
    else if (release_count != 3'(ReleaseEdges)) release_count <= release_count + 3'd1;
  end

  assign guard  = !rst_n || release_count != 3'(ReleaseEdges);
  assign active = !guard;

  irz_spgemm_top #(
      .Cfg(`ifdef IRZ_TEST_CFG IrzTestCfg `else IrzDefaultCfg `endif),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .rd_req_t(axi_rd_req_t),
      .rd_rsp_t(axi_rd_rsp_t),
      .wr_req_t(axi_wr_req_t),
      .wr_rsp_t(axi_wr_rsp_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_rd_req_o(rd_req),
      .axi_rd_rsp_i(rd_rsp),
      .axi_wr_req_o(wr_req),
      .axi_wr_rsp_i(wr_rsp),
      .irq_o(irq)
  );

  irz_tb_host host (
      .clk_i(clk),
      .guard_i(guard),
      .rst_no(rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp),
      .irq_i(irq)
  );

  // memory models
  for (genvar p = 0; p < NumRd; p++) begin : g_rd
    irz_tb_axi_rd #(
        .Port(p)
    ) memory_rd (
        .clk_i(clk),
        .rst_ni(rst_n),
        .active_i(active),
        .req_i(rd_req[p]),
        .rsp_o(rd_rsp[p]),
        .data_event_o(rd_event[p])
    );
  end

  for (genvar p = 0; p < NumWr; p++) begin : g_wr
    irz_tb_axi_wr #(
        .Port(p)
    ) memory_wr (
        .clk_i(clk),
        .rst_ni(rst_n),
        .active_i(active),
        .req_i(wr_req[p]),
        .rsp_o(wr_rsp[p]),
        .data_event_o(wr_event[p]),
        .stall_o(wr_stalled[p]),
        .data_outstanding_o(wr_data_outstanding[p])
    );
  end

  irz_tb_csr_check #(
      .NumWr(NumWr)
  ) csr_check (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp),
      .wr_req_i(wr_req),
      .wr_rsp_i(wr_rsp)
  );

  irz_tb_region_check #(
      .NumWr(NumWr)
  ) region_check (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp),
      .wr_req_i(wr_req),
      .wr_rsp_i(wr_rsp)
  );

  // outputs quiet in reset
  function automatic string release_edge();
    if (!rst_n) return "";
    return $sformatf(" at rising edge %0d after rst_ni rose", release_count + 3'd1);
  endfunction

  always @(posedge clk) begin
    if (guard && cycle > 2) begin
      for (int p = 0; p < int'(NumRd); p++) begin
        if (rd_req[p].ar_valid !== 1'b0 || rd_req[p].r_ready !== 1'b0) begin
          fail($sformatf(
               "rd port %0d: ARVALID %b RREADY %b in reset%s",
               p,
               rd_req[p].ar_valid,
               rd_req[p].r_ready,
               release_edge()
               ));
        end
      end
      for (int p = 0; p < int'(NumWr); p++) begin
        if (wr_req[p].aw_valid !== 1'b0 || wr_req[p].w_valid !== 1'b0 ||
            wr_req[p].b_ready !== 1'b0) begin
          fail($sformatf(
               "wr port %0d: AWVALID %b WVALID %b BREADY %b in reset%s",
               p,
               wr_req[p].aw_valid,
               wr_req[p].w_valid,
               wr_req[p].b_ready,
               release_edge()
               ));
        end
      end
      if (apb_rsp.pready !== 1'b0) fail({"PREADY high in reset", release_edge()});
      if (irq !== 1'b0) fail({"irq_o high in reset", release_edge()});
    end
  end

  // completion bound
  longint unsigned quiet_cycles;
  bit data_seen;
  bit [NumWr-1:0] record_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_cycles = 0;
      data_seen = 1'b0;
      record_waiting = '0;
    end else begin
      automatic bit record_start = 1'b0;
      for (int p = 0; p < int'(NumWr); p++) begin
        automatic bit is_record = wr_req[p].aw_valid && is_record_addr(wr_req[p].aw.addr);
        if (is_record && !record_waiting[p]) begin
          record_start = 1'b1;
          if (wr_data_outstanding[0] != 0 || wr_data_outstanding[1] != 0) begin
            fail($sformatf("record AW at %h while data writes wait for B", wr_req[p].aw.addr));
          end
        end
        record_waiting[p] = is_record && !wr_rsp[p].aw_ready;
      end
      if (record_start) begin
        if (data_seen && quiet_cycles > completion_bound) begin
          fail($sformatf(
               "record AW %0d cycles after the last data response, bound %0d",
               quiet_cycles,
               completion_bound
               ));
        end
        if (data_seen && quiet_cycles > completion_gap_max) completion_gap_max = quiet_cycles;
        data_seen = 1'b0;
        quiet_cycles = 0;
      end
      if (rd_event != '0 || wr_event != '0) begin
        data_seen = 1'b1;
        quiet_cycles = 0;
      end else if (wr_stalled == '0) begin
        quiet_cycles++;
      end
    end
  end

endmodule
