module irz_spmm_out_pack_send #(
    localparam int unsigned Rows = 4,
    localparam int unsigned BeatAddrW = irz_pkg::AxiAddrW - 6
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    // heads of the row queues
    input  logic                  [     Rows-1:0] queue_valid_i,
    input  logic                  [BeatAddrW-1:0] queue_addr_i [Rows],
    input  irz_pkg::axi_data_t                    queue_data_i [Rows],
    input  irz_pkg::axi_strb_t                    queue_strb_i [Rows],
    output logic                  [     Rows-1:0] pop_o,
    output logic                                  busy_o,
    // WrSpmvY
    output logic                                  wr_valid_o,
    input  logic                                  wr_ready_i,
    output irz_pkg::irz_wr_beat_t                 wr_o
);

  import irz_pkg::*;

  localparam int unsigned RowW = $clog2(Rows);

  // one beat per cycle from the row queues
  logic [Rows-1:0] grant;
  logic [RowW-1:0] grant_idx;
  logic out_free;
  logic send;

  assign out_free = ~wr_valid_o | wr_ready_i;
  assign send = (|queue_valid_i) & out_free & ~clear_i;
  assign pop_o = send ? grant : '0;

  irz_rr_arb #(
      .N(Rows)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (queue_valid_i),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (send)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_o <= 1'b0;
      wr_o <= '0;
    end else if (clear_i) begin
      wr_valid_o <= 1'b0;
    end else if (send) begin
      wr_valid_o <= 1'b1;
      wr_o <= '{
          addr: {queue_addr_i[grant_idx], 6'd0},
          len: 2'd0,
          region: RegionOut0,
          data: queue_data_i[grant_idx],
          strb: queue_strb_i[grant_idx],
          last: 1'b1
      };
    end else if (wr_ready_i) begin
      wr_valid_o <= 1'b0;
    end
  end

  assign busy_o = (|queue_valid_i) | wr_valid_o;

`ifndef SYNTHESIS
  wr_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ));
  no_empty_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> wr_o.strb != '0);
`endif

endmodule
