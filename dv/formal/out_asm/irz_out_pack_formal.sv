module irz_out_pack_formal
  import irz_pkg::*;
#(
    parameter int unsigned EntryBytes = 8,
    parameter int unsigned SpanW = 63
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      clear_i,
    input logic      entry_valid_i,
    input axi_addr_t first_addr_i,
    input logic      drain_i,
    input logic      beat_ready_i
);

  localparam int unsigned EntryW = 8 * EntryBytes;
  localparam int unsigned EntryShift = $clog2(EntryBytes);

  logic                    entry_ready;
  axi_addr_t               entry_addr;
  logic      [EntryW-1:0]  entry_data;
  logic                    drained;
  logic                    beat_valid;
  irz_wr_beat_t            beat;

  logic                    started;
  axi_addr_t               next_in;
  logic                    draining_q;

  // entries at consecutive addresses, each carrying its own address as data
  assign started = u_dut.u_pack_sva.started_q;
  assign next_in = u_dut.u_pack_sva.next_in_q;
  assign entry_addr = started ? next_in : first_addr_i;
  assign entry_data = EntryW'(entry_addr);

  irz_out_pack #(
      .EntryBytes(EntryBytes),
      .Region    (RegionOut1)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .entry_valid_i(entry_valid_i),
      .entry_ready_o(entry_ready),
      .entry_addr_i (entry_addr),
      .entry_data_i (entry_data),
      .drain_i      (drain_i),
      .drained_o    (drained),
      .beat_valid_o (beat_valid),
      .beat_ready_i (beat_ready_i),
      .beat_o       (beat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q <= 1'b0;
    end else if (clear_i) begin
      draining_q <= 1'b0;
    end else if (drain_i) begin
      draining_q <= 1'b1;
    end
  end

  // environment: aligned entries that never wrap the address space, and no entry once draining
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (first_addr_i[EntryShift-1:0] == '0);
    assume (first_addr_i[AxiAddrW-1:SpanW] == '0);
    if (started) begin
      assume (next_in[AxiAddrW-1:SpanW] == '0);
    end
    if (draining_q || drain_i) begin
      assume (!entry_valid_i);
    end
  end

endmodule
