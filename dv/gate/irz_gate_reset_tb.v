`timescale 1ns / 1ps

module irz_gate_reset_tb;

  localparam integer ResetCycles = 8;
  localparam integer RunCycles = 32;

  reg         clk;
  reg         rst_n;
  wire        irq;
  wire [ 3:0] rd_ar_valid;
  wire [ 3:0] rd_r_ready;
  wire [ 1:0] wr_aw_valid;
  wire [ 1:0] wr_w_valid;
  wire [ 1:0] wr_b_ready;
  wire        pready;
  wire        pslverr;
  wire [16:0] control;
  integer     cycle;
  integer     errors;

  irz_gate_top dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_req_i    ('0),
      .apb_rsp_o    (),
      .axi_rd_req_o (),
      .axi_rd_rsp_i ('0),
      .axi_wr_req_o (),
      .axi_wr_rsp_i ('0),
      .irq_o        (irq),
      .rd_ar_valid_o(rd_ar_valid),
      .rd_r_ready_o (rd_r_ready),
      .wr_aw_valid_o(wr_aw_valid),
      .wr_w_valid_o (wr_w_valid),
      .wr_b_ready_o (wr_b_ready),
      .pready_o     (pready),
      .pslverr_o    (pslverr)
  );

  assign control = {rd_ar_valid, rd_r_ready, wr_aw_valid, wr_w_valid, wr_b_ready, pready, pslverr,
                    irq};

  initial clk = 1'b0;
  always #1.39 clk = ~clk;

  // every flop and macro output starts at x, and reset is asserted from the first edge
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    for (cycle = 0; cycle < ResetCycles; cycle = cycle + 1) @(posedge clk);
    #0.5;
    if (^control === 1'bx) begin
      $display("FAIL in reset: control outputs %b", control);
      errors = errors + 1;
    end
    rst_n = 1'b1;
    for (cycle = 0; cycle < RunCycles; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5;
      if (^control === 1'bx) begin
        $display("FAIL cycle %0d after reset: control outputs %b", cycle, control);
        errors = errors + 1;
      end
    end
    $display("control outputs after reset: %b", control);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d checks", errors);
    $finish;
  end

endmodule
