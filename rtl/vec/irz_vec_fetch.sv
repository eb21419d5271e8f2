module irz_vec_fetch #(
    parameter int unsigned BeatCountW = 29
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic                                  load_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::axi_addr_t                    base_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [BeatCountW-1:0] beats_i,
    output logic                                  busy_o,
    output logic                                  req_valid_o,
    input  logic                                  req_ready_i,
    output irz_pkg::irz_rd_req_t                  req_o
);

  import irz_pkg::*;

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned GranuleShift = $clog2(GranuleBytes);
  localparam int unsigned PhaseW = GranuleShift - BeatShift;
  localparam int unsigned BurstW = PhaseW + 1;

  logic        [AxiAddrW-1:BeatShift] addr_q;
  logic        [      BeatCountW-1:0] left_q;
  logic                               req_valid_q;
  irz_rd_req_t                        req_q;

  logic        [          BurstW-1:0] room;
  logic                               short_tail;
  logic        [          BurstW-1:0] burst;
  logic                               issue;

  // next burst, clipped at the granule end and at the last beat
  assign room = BurstW'(MaxBurstBeats) - BurstW'(addr_q[GranuleShift-1:BeatShift]);
  assign short_tail = (left_q[BeatCountW-1:BurstW] == '0) && (left_q[BurstW-1:0] < room);
  assign burst = short_tail ? left_q[BurstW-1:0] : room;
  assign issue = !clear_i && !load_i && (left_q != '0) && (!req_valid_q || req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      req_valid_q <= 1'b0;
    end else if (clear_i) begin
      left_q <= '0;
      req_valid_q <= 1'b0;
    end else if (load_i) begin
      left_q <= beats_i;
      req_valid_q <= 1'b0;
    end else if (issue) begin
      left_q <= left_q - BeatCountW'(burst);
      req_valid_q <= 1'b1;
    end else if (req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      addr_q <= base_i[AxiAddrW-1:BeatShift];
    end else if (issue) begin
      addr_q <= addr_q + (AxiAddrW - BeatShift)'(burst);
    end
    if (issue) begin
      req_q.addr <= {addr_q, BeatShift'(0)};
      req_q.len  <= 2'(burst - 1'b1);
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign busy_o = (left_q != '0) || req_valid_q;

`ifndef SYNTHESIS
  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
        req_o
    );
  endproperty
  assert property (p_req_hold);

  property p_inside_granule;
    @(posedge clk_i) disable iff (!rst_ni)
    req_valid_o |-> (32'(req_o.addr[GranuleShift-1:BeatShift]) + 32'(req_o.len)) < MaxBurstBeats;
  endproperty
  assert property (p_inside_granule);

  property p_no_load_while_busy;
    @(posedge clk_i) disable iff (!rst_ni) load_i |-> !busy_o;
  endproperty
  assert property (p_no_load_while_busy);
`endif

endmodule
